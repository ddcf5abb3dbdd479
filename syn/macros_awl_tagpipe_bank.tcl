# Macro placement of awl_tagpipe_bank laid out alone (make pnr-awl_tagpipe_bank).
# The macro pins are on one edge, so two macros on the left face the third across a channel that
# holds the row write buffer. The macro placer found no tiling for the three with their halos
# (MPL-0003).
set awl_columns {
  {g_column\[0\].g_64x256} 3.024 3.24 MY
  {g_column\[1\].g_64x256} 3.024 54.0 MY
  {g_column\[2\].g_64x256} 83.0 3.24 R0
}
foreach {macro x y orientation} $awl_columns {
  place_macro -macro_name "u_ram.g_macros.g_row\\\[0\\\].$macro.u_macro" -location [list $x $y] \
    -orientation $orientation
}
