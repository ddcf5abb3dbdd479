# Pin placement of a macro layout laid out alone (data_ram, awl_tagpipe_bank).
# The macros stand a few microns from the left, right and bottom edges, where the port buffers
# would find no site, so every pin is on the top edge.
set awl_pins {}
foreach port [all_inputs] {
  lappend awl_pins [get_full_name $port]
}
foreach port [all_outputs] {
  lappend awl_pins [get_full_name $port]
}
set_io_pin_constraint -pin_names $awl_pins -region top:*
