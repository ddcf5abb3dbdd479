# CLOCK
# 480 MHz, times in picoseconds. The flow takes the ABC delay target from a
# variable named clk_period, so the name must stay.
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports i_clk]

# HOLD MARGINS
# Inputs launch from a flop whose fast-corner clock-to-output is at least
# 30 ps. Outputs feed flops with a hold requirement of 20 ps.
set input_min 30
set output_min -20

# CLOCK REFERENCE
# Port delays are taken from the clock at a flop of the current top rather
# than at i_clk. The flops beyond every port hang on the same balanced tree,
# so once the tree is built they see our insertion delay at each corner, and
# the hold margin at the ports is not lost to our own tree. The clock is
# ideal before clock tree synthesis, and the reference then adds nothing.
set reference_pin [lindex [all_registers -clock_pins] 0]

# Constraints are written on all ports first and then narrowed by name, so
# that the same file fits the slice and any unit laid out alone. A name
# pattern that matches no port of the current top is skipped.
proc awl_input_delay { max ports } {
  if { [llength $ports] > 0 } {
    set_input_delay -max $max -clock clk -reference_pin $::reference_pin $ports
    set_input_delay -min $::input_min -clock clk -reference_pin $::reference_pin $ports
  }
}

proc awl_output_delay { max ports } {
  if { [llength $ports] > 0 } {
    set_output_delay -max $max -clock clk -reference_pin $::reference_pin $ports
    set_output_delay -min $::output_min -clock clk -reference_pin $::reference_pin $ports
  }
}

# MESH AND UNIT PORTS
# Core, stash, hint and credit ports face the mesh stop beside the slice,
# which registers both directions. Its flop and the short wire get 600 ps.
# A unit laid out alone gets the same budget at the ports it shares with
# its neighbours, which leaves 883 ps for logic that passes straight
# through the unit. The slice ID strap is timed like a mesh input rather
# than excepted.
awl_input_delay 600 [all_inputs -no_clocks]
awl_output_delay 600 [all_outputs]

# RESET
# The synchronous reset comes from a synchronizer flop in this clock domain,
# placed beside the slice like the mesh stop, so it keeps the 600 ps of the
# mesh inputs. Its buffer tree is part of the netlist and is timed there.
# The tree also drives the gates that hold every port handshake low in the
# first reset cycle, and those paths end at the output ports within the same
# cycle.

# MEMORY PORT
# AXI runs to the memory controller across the chip interconnect, so the
# far side and the longer route get 800 ps.
awl_input_delay 800 [get_ports -quiet i_axi_*]
awl_output_delay 800 [get_ports -quiet o_axi_*]

# REGISTER PORT
# APB comes from a peripheral bridge placed away from the slice, which gets
# half of the cycle in each direction.
awl_input_delay 1040 [get_ports -quiet i_apb_*]
awl_output_delay 1040 [get_ports -quiet o_apb_*]

# INTERRUPT
# The interrupt controller registers o_irq far from the slice.
awl_output_delay 1040 [get_ports -quiet o_irq]

# DRIVE AND LOAD
# Data inputs are driven by a small buffer and outputs load a few gate
# inputs, so port slews are not ideal. The reset keeps an ideal drive
# because its buffer tree is only built at placement.
set driven_inputs [list]
foreach port [all_inputs -no_clocks] {
  if { [get_name $port] ne "i_rst_n" } {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
set_load 4 [all_outputs]
