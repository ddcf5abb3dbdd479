`verilator_config

// The unit harnesses leave out the units that read these package parameters.
lint_off -rule UNUSEDPARAM -file "*rtl/awl_data_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/awl_mshr_pkg.sv"
