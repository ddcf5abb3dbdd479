+incdir+dv/tests
dv/tb/awl_core_bfm.sv
dv/tb/awl_stash_bfm.sv
dv/tb/awl_axi_mem.sv
dv/tb/awl_apb_bfm.sv
dv/tb/awl_ref_model.sv
dv/tb/awl_checker.sv
formal/awl_formal_check.sv
dv/tb/tb_top.sv
