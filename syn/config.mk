export PLATFORM = asap7
AWL_TOP ?= awl_top
export DESIGN_NAME = $(AWL_TOP)
export DESIGN_NICKNAME = awl

AWL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
AWL_SETS ?= 2048

# Units without a SETS parameter
AWL_FIXED_UNITS := awl_axi awl_stash

# SOURCES
# The synthesis file list starts with the package. The macro models at its
# end are for simulation only and are left out here.
AWL_SOURCES := $(shell grep -E '^[^/#+-].*\.s?v$$' $(AWL_ROOT)/syn/awl_syn.f)
export VERILOG_FILES := $(addprefix $(AWL_ROOT)/, \
	$(filter-out syn/ram/fake% syn/ram/awl_fake%_model.sv,$(AWL_SOURCES)))
export VERILOG_TOP_PARAMS = $(if $(filter $(AWL_TOP),$(AWL_FIXED_UNITS)),,SETS $(AWL_SETS))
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
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
