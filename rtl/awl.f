rtl/awl_pkg.sv
rtl/awl_ingress_pkg.sv
rtl/awl_data_pkg.sv
rtl/awl_mshr_pkg.sv
rtl/prim/awl_fifo.sv
rtl/prim/awl_rr_arb.sv
rtl/prim/awl_secded_enc.sv
rtl/prim/awl_secded_dec.sv
rtl/prim/awl_ram_sp.sv
rtl/prim/awl_ram_2p.sv
rtl/awl_ingress_wdata.sv
rtl/awl_ingress_pick.sv
rtl/awl_ingress_entry.sv
rtl/awl_ingress_order.sv
rtl/awl_ingress_accept.sv
rtl/awl_ingress_resv.sv
rtl/awl_ingress_credit.sv
rtl/awl_ingress_answer.sv
rtl/awl_ingress_issue.sv
rtl/awl_ingress_entries.sv
rtl/awl_ingress.sv
rtl/awl_tagpipe_first.sv
rtl/awl_tagpipe_keys.sv
rtl/awl_tagpipe_pick.sv
rtl/awl_tagpipe_wbuf.sv
rtl/awl_tagpipe_resv.sv
rtl/awl_tagpipe_fwd.sv
rtl/awl_tagpipe_decide.sv
rtl/awl_tagpipe.sv
rtl/awl_mshr_pick.sv
rtl/awl_mshr_trk.sv
rtl/awl_mshr_wb.sv
rtl/awl_mshr.sv
rtl/awl_axi_skid.sv
rtl/awl_axi.sv
rtl/awl_data_ecc_enc.sv
rtl/awl_data_ecc_dec.sv
rtl/awl_data_bank.sv
rtl/awl_data_fill.sv
rtl/awl_data_store.sv
rtl/awl_data_rsp.sv
rtl/awl_data.sv
rtl/awl_part.sv
rtl/awl_stash.sv
rtl/awl_cfg_maint.sv
rtl/awl_cfg.sv
rtl/awl_top.sv
