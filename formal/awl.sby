[tasks]
trk_line
wb_lost
progress
reach

[options]
mode bmc
aigsmt none
trk_line: depth 22
wb_lost: depth 19
progress: depth 27
reach: depth 26
reach: expect fail

[engines]
abc bmc3

[script]
trk_line: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_TRK --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
wb_lost: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_WB --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
progress: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_PROGRESS --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
reach: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_REACH --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
prep -flatten -top awl_formal_top
async2sync
chformal -lower
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
opt_dff
setundef -anyseq
opt_clean
memory_map -formal
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
rtl
formal/awl_formal_check.sv
formal/awl_formal_top.sv
