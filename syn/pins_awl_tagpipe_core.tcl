# Pin placement of awl_tagpipe_core laid out alone (make pnr-awl_tagpipe_core).
# The late free and sealed vectors of the trackers and write-back entries decide in P4 whether
# the commit is a replay, and that decision reaches the commit output in the same cycle. Their
# ports and the commit output are kept on one edge, where in the slice they face awl_mshr.
set awl_commit_pins {}
foreach port [get_ports {o_commit* i_trk_free* i_trk_sealed* i_wb_free*}] {
  lappend awl_commit_pins [get_full_name $port]
}
set_io_pin_constraint -pin_names $awl_commit_pins -region bottom:*
