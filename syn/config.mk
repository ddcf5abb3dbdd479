export PLATFORM = asap7

# LAYOUT NAME
# A layout is named after its top module, or after one of the RAM layouts
# below, which take a RAM wrapper alone at the geometry its unit uses.
AWL_LAYOUT ?= awl_top
AWL_LAYOUT_TOP_data_ram = awl_ram_sp
AWL_TOP := $(or $(AWL_LAYOUT_TOP_$(AWL_LAYOUT)),$(AWL_LAYOUT))
export DESIGN_NAME = $(AWL_TOP)
export DESIGN_NICKNAME = awl

AWL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
AWL_SETS ?= 2048

# SOURCES
# The synthesis file list starts with the package. The macro models at its
# end are for simulation only and are left out here.
AWL_SOURCES := $(shell grep -E '^[^/#+-].*\.s?v$$' $(AWL_ROOT)/syn/awl_syn.f)
export VERILOG_FILES := $(addprefix $(AWL_ROOT)/, \
	$(filter-out syn/ram/fake% syn/ram/awl_fake%_model.sv,$(AWL_SOURCES)))

# TOP PARAMETERS
# SETS goes to any top that declares it. A sub-module laid out alone that
# takes a width derived from the set count gets it from the table below,
# as its parent would pass it at AWL_SETS.
AWL_TOP_FILE := $(shell grep -lE '^module $(AWL_TOP)\b' $(VERILOG_FILES))
ifneq ($(words $(AWL_TOP_FILE)),1)
  $(error layout $(AWL_LAYOUT): $(AWL_TOP) is not a module of syn/awl_syn.f)
endif
AWL_TOP_HAS_SETS := $(shell grep -cE '^\s*parameter\s+int\s+SETS\b' $(AWL_TOP_FILE))
AWL_SET_W := $(shell awk 'BEGIN { print int(log($(AWL_SETS)) / log(2) + 0.5) }')

# Tag pipeline widths: a 42-bit line address less the set index, plus 11
# state bits per way, 16 ways per row, rows spread over 4 banks
AWL_TAG_ROW_W := $(shell echo $$((16 * (42 - $(AWL_SET_W) + 11))))
AWL_TAG_ROW_AW := $(shell echo $$(($(AWL_SET_W) - 2)))
AWL_PARAMS_awl_tagpipe_wbuf = ROW_W $(AWL_TAG_ROW_W) ADDR_W $(AWL_TAG_ROW_AW)
AWL_PARAMS_awl_tagpipe_decide = SET_W $(AWL_SET_W)
AWL_PARAMS_awl_tagpipe_keys = SET_W $(AWL_SET_W)

# Data bank RAM: the lines of the slice spread over 4 banks, each line eight
# 64-bit words with 8 check bits each. Its read register is in awl_data_bank.
AWL_DATA_RAM_DEPTH := $(shell echo $$(($(AWL_SETS) * 16 / 4)))
AWL_PARAMS_data_ram = DEPTH $(AWL_DATA_RAM_DEPTH) WIDTH 576 OUTPUT_REG 0

export VERILOG_TOP_PARAMS = $(if $(filter 1,$(AWL_TOP_HAS_SETS)),SETS $(AWL_SETS)) \
	$(AWL_PARAMS_$(AWL_LAYOUT))
export SDC_FILE := $(AWL_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# MACROS
AWL_MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeram7_64x256 \
	fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(AWL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AWL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# Channels between macros must take a clock buffer. With a 2 um halo the macro placer packed
# the banks of awl_data_bank along one edge with gaps too narrow for any cell.
# The 28 register files of awl_ingress are 6 x 17 um, so a 7 um halo would triple their area.
AWL_MACRO_HALO_awl_ingress = 2 2
# data_ram is its macros and a read mux, so its channels need no cells.
AWL_MACRO_HALO_data_ram = 2 2
export MACRO_PLACE_HALO = $(or $(AWL_MACRO_HALO_$(AWL_LAYOUT)),7 7)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# Hold is repaired to 20 ps. Repaired to 0 ps, awl_data_store ended at -1 ps at BC after routing,
# on an input port to a RAM write data pin, since the extracted wires differ from the estimate.
export HOLD_SLACK_MARGIN = 20
# Setup is repaired with a margin where detailed routing took more than the repairs had left.
# Before its hint stage, awl_stash went from +0.55 ps after global routing to negative slack at WC
# after routing. The pipeline logic of the tag pipeline had +1.2 ps after the repair of global
# routing, and awl_ingress -84 ps before its first repair.
AWL_SETUP_MARGIN_awl_stash = 50
AWL_SETUP_MARGIN_awl_tagpipe_core = 30
AWL_SETUP_MARGIN_awl_ingress = 30
export SETUP_SLACK_MARGIN = $(or $(AWL_SETUP_MARGIN_$(AWL_LAYOUT)),0)

# FLOORPLAN AND PLACEMENT
# Pin constraints of a unit laid out alone, sourced after the floorplan.
AWL_IO_CONSTRAINTS_awl_tagpipe_core = $(AWL_ROOT)/syn/pins_awl_tagpipe_core.tcl
AWL_IO_CONSTRAINTS_awl_tagpipe_bank = $(AWL_ROOT)/syn/pins_top_edge.tcl
AWL_IO_CONSTRAINTS_data_ram = $(AWL_ROOT)/syn/pins_top_edge.tcl
export IO_CONSTRAINTS = $(AWL_IO_CONSTRAINTS_$(AWL_LAYOUT))
# awl_data_rsp has about one port per cell, so its die is sized for its pins.
AWL_UTILIZATION_awl_data_rsp = 8
# The line buffer RAMs of awl_data_fill (24) and awl_data_store (14) with their 7 um halos take
# more area than a die sized at 40% holds (MPL-0065 and MPL-0040), so these dies are sized for the
# halos.
AWL_UTILIZATION_awl_data_fill = 18
AWL_UTILIZATION_awl_data_store = 18
# Detailed routing takes about 0.9 GB per 1,000 um2 of die, so awl_ingress, whose 28 register files
# had needed a die at 25% with 7 um halos, has 2 um halos and a die at 50%. At 45% the power grid
# could not repair the channels between them (PDN-0179).
AWL_UTILIZATION_awl_ingress = 50
# At 40% the router left awl_mshr with 3,141 violations after three passes, so its die is sized
# at 30% to give the router more room.
AWL_UTILIZATION_awl_mshr = 30
# At 40% awl_part left 3,199 violations at 80% of its second detailed routing pass, so it gets
# the die of awl_mshr.
AWL_UTILIZATION_awl_part = 30
# awl_tagpipe_core has about 4,400 ports, most of them the rows of the four tag banks, so its die
# is sized for its pins, which are placed one track apart.
AWL_UTILIZATION_awl_tagpipe_core = 30
AWL_PLACE_PINS_ARGS_awl_tagpipe_core = -min_distance 1 -min_distance_in_tracks
# awl_data_bank has about 3,600 ports, most of them the write and read rows of its RAM, which did
# not fit on a die at 40% with pins two tracks apart (PPL-0024).
AWL_UTILIZATION_awl_data_bank = 35
AWL_PLACE_PINS_ARGS_awl_data_bank = -min_distance 1 -min_distance_in_tracks
export PLACE_PINS_ARGS = $(AWL_PLACE_PINS_ARGS_$(AWL_LAYOUT))
# The macros of data_ram take nearly all of its area. They are placed by hand around two
# channels, because the macro placer packed them so closely that a buffer inserted over a macro
# after global routing found no site (DPL-0036), and its die is kept small for detailed routing.
# The three macros of awl_tagpipe_bank are placed by hand too. Both have their pins one track
# apart, on the top edge.
AWL_DIE_AREA_data_ram = 0 0 192 226
AWL_CORE_AREA_data_ram = 1.026 1.08 190.974 224.91
AWL_MACRO_PLACEMENT_data_ram = $(AWL_ROOT)/syn/macros_data_ram.tcl
AWL_PLACE_PINS_ARGS_data_ram = -min_distance 1 -min_distance_in_tracks
AWL_DIE_AREA_awl_tagpipe_bank = 0 0 120 120
AWL_CORE_AREA_awl_tagpipe_bank = 1.026 1.08 118.974 118.8
AWL_MACRO_PLACEMENT_awl_tagpipe_bank = $(AWL_ROOT)/syn/macros_awl_tagpipe_bank.tcl
AWL_PLACE_PINS_ARGS_awl_tagpipe_bank = -min_distance 1 -min_distance_in_tracks
export DIE_AREA = $(AWL_DIE_AREA_$(AWL_LAYOUT))
export CORE_AREA = $(AWL_CORE_AREA_$(AWL_LAYOUT))
export MACRO_PLACEMENT_TCL = $(AWL_MACRO_PLACEMENT_$(AWL_LAYOUT))
export CORE_UTILIZATION = $(if $(DIE_AREA),,$(or $(AWL_UTILIZATION_$(AWL_LAYOUT)),40))
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
