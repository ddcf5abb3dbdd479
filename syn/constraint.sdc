current_design awl_top

# CLOCK
# 480 MHz, times in picoseconds.
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports i_clk]

# HOLD MARGINS
# Inputs launch from a flop whose fast-corner clock-to-output is at least
# 30 ps. Outputs feed flops with a hold requirement of 20 ps.
set input_min 30
set output_min -20

# RESET
# The synchronous reset comes from a synchronizer flop in this clock domain
# and is spread by a buffer tree, which gets half of the cycle.
set_input_delay -max 1040 -clock clk [get_ports i_rst_n]
set_input_delay -min $input_min -clock clk [get_ports i_rst_n]

# MESH PORTS
# Core, stash, hint and credit ports face the mesh stop beside the slice,
# which registers both directions. Its flop and the short wire get 600 ps.
set mesh_inputs [get_ports {i_creq_* i_cwd_* i_crsp_ready i_ccmp_ready i_sreq_* i_swd_*
  i_scmp_ready i_hint_ready}]
set mesh_outputs [get_ports {o_creq_ready o_cwd_ready o_crsp_* o_ccmp_* o_crd_* o_sreq_ready
  o_swd_ready o_scmp_* o_hint_*}]
set_input_delay -max 600 -clock clk $mesh_inputs
set_input_delay -min $input_min -clock clk $mesh_inputs
set_output_delay -max 600 -clock clk $mesh_outputs
set_output_delay -min $output_min -clock clk $mesh_outputs

# SLICE ID
# The slice ID is a strap, constant after reset. It is timed like a mesh
# input rather than excepted, so no false path is needed.
set_input_delay -max 600 -clock clk [get_ports i_slice_id*]
set_input_delay -min $input_min -clock clk [get_ports i_slice_id*]

# MEMORY PORT
# AXI runs to the memory controller across the chip interconnect, so the
# far side and the longer route get 800 ps.
set_input_delay -max 800 -clock clk [get_ports i_axi_*]
set_input_delay -min $input_min -clock clk [get_ports i_axi_*]
set_output_delay -max 800 -clock clk [get_ports o_axi_*]
set_output_delay -min $output_min -clock clk [get_ports o_axi_*]

# REGISTER PORT
# APB comes from a peripheral bridge placed away from the slice, which gets
# half of the cycle in each direction.
set_input_delay -max 1040 -clock clk [get_ports i_apb_*]
set_input_delay -min $input_min -clock clk [get_ports i_apb_*]
set_output_delay -max 1040 -clock clk [get_ports o_apb_*]
set_output_delay -min $output_min -clock clk [get_ports o_apb_*]

# INTERRUPT
# The interrupt controller registers o_irq far from the slice.
set_output_delay -max 1040 -clock clk [get_ports o_irq]
set_output_delay -min $output_min -clock clk [get_ports o_irq]

# DRIVE AND LOAD
# Data inputs are driven by a small buffer and outputs load a few gate
# inputs, so port slews are not ideal. The reset keeps an ideal drive
# because its buffer tree is only built at placement.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [get_ports {i_creq_* i_cwd_* i_crsp_ready i_ccmp_ready i_sreq_* i_swd_* i_scmp_ready
  i_hint_ready i_slice_id* i_axi_* i_apb_*}]
set_load 4 [all_outputs]
