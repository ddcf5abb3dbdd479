[tasks]
trk: induction smt trk_harness trk_property
trk_cover: covers smt trk_harness trk_property
wb: induction smt wb_harness
wb_cover: covers smt wb_harness
evict: induction smtb evict_harness evict_proof
evict_history: induction smtb evict_harness evict_proof
evict_stored: induction smtb evict_harness evict_proof
evict_p1: induction smtb evict_harness evict_proof
evict_p2: induction smtb evict_harness evict_proof
evict_p3: induction smtb evict_harness evict_proof
evict_p4: induction smtb evict_harness evict_proof
evict_p56: induction smtb evict_harness evict_proof
evict_match: induction smtb evict_harness evict_proof
evict_kill: induction smtb evict_harness evict_proof
evict_trk_way: induction smtb evict_harness evict_proof
evict_trk_seen: induction smtb evict_harness evict_proof
evict_reach: bounded aig evict_harness reach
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
evict_proof: depth 2
evict_reach: depth 10
progress: depth 30
progress_reach: depth 30
progress_meet: depth 31
progress_meet_merge: depth 31
timeout 3600

[engines]
smt: smtbmc yices
smtb: smtbmc bitwuzla
aig: abc bmc3

[script]
trk_property: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_TRK --top awl_formal_trk -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_trk.sv
evict: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_WB_EVICT -D AWL_FORMAL_EVICT_PROOF -G GROUP=-1 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_history: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=1 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_stored: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=2 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_p1: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=3 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_p2: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=4 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_p3: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=5 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_p4: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=6 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_p56: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=7 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_match: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=8 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_kill: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=9 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_trk_way: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=10 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_trk_seen: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_PROOF -G GROUP=11 --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
evict_reach: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_EVICT_REACH --top awl_formal_evict -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_evict.sv
wb_harness: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_WB_ENTRY --top awl_formal_wb -f rtl/awl.f awl_formal_check.sv awl_formal_env.sv awl_formal_wb.sv
progress: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_PROGRESS --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
progress_reach: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_PROGRESS -D AWL_FORMAL_REACH --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
progress_meet: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_PROGRESS -D AWL_FORMAL_MEET -G MAX_OUT=2 -G WATCH_BY=12 -G ACCEPT_BY=12 -G RSP_BOUND=24 --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
progress_meet_merge: read_slang -D SYNTHESIS -D FORMAL -D AWL_FORMAL_PROGRESS -D AWL_FORMAL_MEET -D AWL_FORMAL_MEET_REACH -G MAX_OUT=2 -G WATCH_BY=12 -G ACCEPT_BY=12 -G RSP_BOUND=64 -G WB_BOUND=64 --top awl_formal_top -f rtl/awl.f awl_formal_check.sv awl_formal_top.sv
trk_harness: prep -flatten -top awl_formal_trk
evict_harness: prep -flatten -top awl_formal_evict
wb_harness: prep -flatten -top awl_formal_wb
slice_harness: prep -flatten -top awl_formal_top
async2sync
evict_proof: memory_map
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
formal/awl_formal_env.sv
formal/awl_formal_evict.sv
formal/awl_formal_trk.sv
formal/awl_formal_wb.sv
formal/awl_formal_top.sv
