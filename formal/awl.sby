[tasks]
trk: induction smt trk_harness trk_property
trk_cover: covers smt trk_harness trk_property
wb: induction smt wb_harness
wb_cover: covers smt wb_harness
evict: bounded aig trk_harness
evict_reach: bounded aig trk_harness reach
progress: bounded aig slice_harness
progress_reach: bounded aig slice_harness reach
progress_meet: bounded aig slice_harness
progress_meet_merge: bounded aig slice_harness reach

[options]
induction: mode prove
covers: mode cover
bounded: mode bmc
aig: aigsmt none
reach: expect fail
trk: depth 5
trk_cover: depth 10
wb: depth 4
wb_cover: depth 14
evict: depth 10
evict_reach: depth 10
progress: depth 30
progress_reach: depth 30
progress_meet: depth 31
progress_meet_merge: depth 31
timeout 3600

[engines]
smt: smtbmc yices
aig: abc bmc3

[script]
trk_property: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_TRK --top awl_formal_trk -f rtl/awl.f awl_formal_check.sv awl_formal_trk.sv
evict: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_WB_EVICT -D AWL_FORMAL_EVICT_ENV --top awl_formal_trk -f rtl/awl.f awl_formal_check.sv awl_formal_trk.sv
evict_reach: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_ENV -D AWL_FORMAL_EVICT_REACH --top awl_formal_trk -f rtl/awl.f awl_formal_check.sv awl_formal_trk.sv
wb_harness: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_WB_ENTRY --top awl_formal_wb -f rtl/awl.f awl_formal_check.sv awl_formal_wb.sv
progress: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_PROGRESS --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
progress_reach: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_PROGRESS -D AWL_FORMAL_REACH --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
progress_meet: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_PROGRESS -D AWL_FORMAL_MEET -G MAX_OUT=2 -G WATCH_BY=12 -G ACCEPT_BY=12 -G RSP_BOUND=24 --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
progress_meet_merge: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_PROGRESS -D AWL_FORMAL_MEET -D AWL_FORMAL_MEET_REACH -G MAX_OUT=2 -G WATCH_BY=12 -G ACCEPT_BY=12 -G RSP_BOUND=64 -G WB_BOUND=64 --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
trk_harness: prep -flatten -top awl_formal_trk
wb_harness: prep -flatten -top awl_formal_wb
slice_harness: prep -flatten -top awl_formal_top
async2sync
aig: chformal -lower
aig: sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
aig: opt_dff
setundef -anyseq
opt_clean
aig: memory_map -formal
aig: techmap
aig: opt -fast
aig: setundef -anyseq
aig: opt_clean

[files]
rtl
formal/awl_formal_check.sv
formal/awl_formal_trk.sv
formal/awl_formal_wb.sv
formal/awl_formal_top.sv
