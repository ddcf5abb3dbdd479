`verilator_config

// Each waiver names its file and gives its reason. The design needs none at
// present. The two waivers in the sources (awl_rr_arb index range at N = 1,
// padding bits of the tiled awl_ram_sp) sit beside their lines.
