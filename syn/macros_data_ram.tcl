# Macro placement of data_ram laid out alone (make pnr-data_ram).
# Every macro pin is on one edge, so the macros face each other across two channels, one for
# each 256-bit column of the four macro rows, with the 64-bit macros above the channels. The read
# mux and the write fan-out of a column then sit beside the pins they serve.
set awl_columns {
  {g_row\[0\].g_column\[0\].g_256x256} 3.024 3.24 MY
  {g_row\[1\].g_column\[0\].g_256x256} 3.024 91.26 MY
  {g_row\[2\].g_column\[0\].g_256x256} 60.264 3.24 R0
  {g_row\[3\].g_column\[0\].g_256x256} 60.264 91.26 R0
  {g_row\[0\].g_column\[1\].g_256x256} 97.524 3.24 MY
  {g_row\[1\].g_column\[1\].g_256x256} 97.524 91.26 MY
  {g_row\[2\].g_column\[1\].g_256x256} 154.764 3.24 R0
  {g_row\[3\].g_column\[1\].g_256x256} 154.764 91.26 R0
  {g_row\[0\].g_256x64} 19.548 179.28 MY
  {g_row\[1\].g_256x64} 60.264 179.28 R0
  {g_row\[2\].g_256x64} 114.048 179.28 MY
  {g_row\[3\].g_256x64} 154.764 179.28 R0
}
foreach {macro x y orientation} $awl_columns {
  place_macro -macro_name "g_macros.$macro.u_macro" -location [list $x $y] \
    -orientation $orientation
}
