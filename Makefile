SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

TOP := awl_top
RTL_F := rtl/awl.f
SYN_F := syn/awl_syn.f
VLT := scripts/verilator.vlt
BUILD_DIR ?= build
SETS ?= 2048

# Shipped parameter sets: full size, layout size and formal size
LINT_SIZES := full pnr formal
PARAMS_full :=
PARAMS_pnr := SETS=256
PARAMS_formal := SETS=4 WAYS=4 TRACKERS=4

SV_SOURCES = $(shell find rtl dv syn formal -name '*.sv' -o -name '*.svh' | sort)

export TMPDIR := /tmp

.PHONY: all lint lint-filelist lint-format lint-formal test test-prim coverage elab mutants formal model synth pnr netlist-check \
	clean

all: lint test elab

# LINT
lint: lint-filelist lint-format $(addprefix lint-verilator-,$(LINT_SIZES) syn) \
	$(addprefix lint-slang-,$(LINT_SIZES) syn) lint-formal

lint-verilator-%: $(RTL_F)
	verilator --lint-only -Wall --quiet --top-module $(TOP) $(VLT) -f $(RTL_F) \
		$(addprefix -G,$(PARAMS_$*))

lint-verilator-syn: $(SYN_F)
	verilator --lint-only -Wall --quiet --top-module $(TOP) $(VLT) -f $(SYN_F)

lint-slang-%: $(RTL_F)
	slang -q -Werror --top $(TOP) -f $(RTL_F) $(addprefix -G ,$(PARAMS_$*))

lint-slang-syn: $(SYN_F)
	slang -q -Werror --top $(TOP) -f $(SYN_F)

# The formal harnesses, as simulation sees them and as the proofs read them
FORMAL_SV := formal/awl_formal_check.sv formal/awl_formal_env.sv formal/awl_formal_evict.sv \
	formal/awl_formal_top.sv formal/awl_formal_trk.sv formal/awl_formal_wb.sv
FORMAL_TOPS := awl_formal_evict awl_formal_top awl_formal_trk awl_formal_wb

lint-formal: $(RTL_F)
	for top in $(FORMAL_TOPS); do \
		verilator --lint-only -Wall --quiet --top-module $$top $(VLT) formal/verilator.vlt -f $(RTL_F) \
			$(FORMAL_SV); \
		slang -q -Werror --top $$top -D FORMAL -f $(RTL_F) $(FORMAL_SV); \
	done

# The synthesis list is the simulation list with the macro-tiled RAM wrappers,
# followed by the macro models.
lint-filelist: $(RTL_F) $(SYN_F)
	diff <(sed 's#^rtl/prim/\(awl_ram_sp\|awl_ram_2p\)\.sv$$#syn/ram/\1.sv#' $(RTL_F)) \
		<(grep -v '^syn/ram/\(fakeram\|fakeregfile\|awl_fakeram_model\|awl_fakeregfile_model\)' \
		$(SYN_F))

lint-format:
	@status=0; for file in $(SV_SOURCES); do \
		verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "$$file needs formatting"; status=1; }; \
	done; exit $$status

# TEST
# JOBS jobs at a time, or without JOBS on the jobserver of this make where it has one.
test:
	mkdir -p $(BUILD_DIR)
	+bash dv/run_tests.sh | tee $(BUILD_DIR)/test.log
	tail -n 1 $(BUILD_DIR)/test.log | grep -Eq '^[1-9][0-9]* passed, 0 failed$$'

test-prim:
	bash dv/unit/prim/run.sh $(BUILD_DIR)/prim

# COVERAGE
# Merges the coverage files of the last make test.
coverage:
	mkdir -p $(BUILD_DIR)
	bash dv/coverage.sh | tee $(BUILD_DIR)/coverage.log

# ELABORATION
elab: $(RTL_F)
	mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/elab.log -s scripts/elab.ys \
		|| { tail -n 40 $(BUILD_DIR)/elab/elab.log; exit 1; }

# MUTANTS
# The rows share JOBS jobs (default: one per core), or without JOBS the jobserver of this make.
# MUTANT_ARGS=--skip-baseline is for use after a passing make test.
MUTANT_ARGS ?=

mutants:
	+python3 scripts/mutants.py run $(MUTANT_ARGS)

# FORMAL
# Proofs at 4 sets, 4 ways and 4 trackers. sby fails on a counterexample, an undecided proof,
# an unreached cover or a time-out, and the reach tasks must fail, as the sby file says.
FORMAL_EVICT := evict evict_history evict_stored evict_p1 evict_p2 evict_p3 evict_p4 evict_p56 \
	evict_match evict_kill evict_trk_way evict_trk_seen evict_reach
FORMAL_TASKS ?= trk trk_cover wb wb_cover $(FORMAL_EVICT) progress progress_reach progress_meet \
	progress_meet_merge
FORMAL_JOBS ?= $(shell nproc)

formal:
	@for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2; do \
		command -v $$tool >/dev/null || { echo "formal: $$tool not found"; exit 1; }; \
	done
	mkdir -p $(BUILD_DIR)/formal
	sby -f -j $(FORMAL_JOBS) --prefix $(BUILD_DIR)/formal/awl formal/awl.sby $(FORMAL_TASKS)

# PROTOCOL MODELS
model:
	$(MAKE) -C model

# SYNTHESIS AND LAYOUT
FLOW_HOME ?= $(error FLOW_HOME must point at the OpenROAD flow)
FLOW_ARGS = DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(BUILD_DIR)/$@) \
	AWL_SETS=$(SETS)
FLOW_REPORTS = $(BUILD_DIR)/$@/reports/asap7/awl/base
FLOW_LOGS = $(BUILD_DIR)/$@/logs/asap7/awl/base

synth:
	mkdir -p $(BUILD_DIR)/synth
	$(MAKE) -C $(FLOW_HOME) $(FLOW_ARGS) synth
	$(MAKE) -C $(FLOW_HOME) $(FLOW_ARGS) run RUN_SCRIPT=$(abspath scripts/synth_timing.tcl) \
		RUN_LOG_NAME_STEM=awl_timing
	bash scripts/synth_report.sh $(FLOW_LOGS)/awl_timing.log $(FLOW_REPORTS)/synth_stat.txt \
		| tee $(BUILD_DIR)/synth/summary.txt

# The 256-set slice is past 40,000 cells, so each unit is laid out alone. A unit must still fit one
# layout on a 24 GB machine, about 60,000 cells, and the memory of detailed routing grows with the
# die, so a unit whose RAM macros make its die wider than about 150 um is laid out by its
# sub-modules, with its macros apart from its logic. A layout past 60,000 cells stops after
# synthesis, and so does one whose cell count cannot be read. make pnr-synth-<layout> runs only the
# synthesis and the size check. A layout is named after its top module (syn/config.mk), and
# data_ram is the RAM of one data bank alone. One bank stands for the four in awl_tagpipe and in
# awl_data.
PNR_TAGPIPE_MODULES := awl_tagpipe_core awl_tagpipe_bank
PNR_DATA_MODULES := awl_data_bank data_ram awl_data_fill awl_data_store awl_data_rsp
PNR_UNITS ?= awl_cfg awl_axi awl_stash awl_part $(PNR_TAGPIPE_MODULES) awl_mshr awl_ingress \
	$(PNR_DATA_MODULES)
PNR_CORES ?= $(shell nproc)
PNR_MAX_CELLS := 60000
PNR_ARGS = DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(BUILD_DIR)/pnr/$*) \
	AWL_SETS=256 AWL_LAYOUT=$*

# No unit has been routed with more than four threads, and awl_mshr peaked at 17.8 GB with four, so
# detailed routing takes at most four threads. A unit can set a lower cap.
PNR_ROUTE_CORES_MAX = 4
pnr_route_cores = $(shell n=$(PNR_CORES); m=$(or $(PNR_ROUTE_CORES_$*),$(PNR_ROUTE_CORES_MAX)); \
	echo $$(( n < m ? n : m )))

# Every unit is laid out even after one fails, and the target fails at the end if any did.
# Each unit writes its log to $(BUILD_DIR)/pnr/<unit>.log.
pnr:
	mkdir -p $(BUILD_DIR)/pnr
	failed=""; \
	for unit in $(PNR_UNITS); do \
		if $(MAKE) pnr-$$unit > $(BUILD_DIR)/pnr/$$unit.log 2>&1; then \
			echo "pnr: $$unit passed"; \
		else \
			echo "pnr: $$unit FAILED, see $(BUILD_DIR)/pnr/$$unit.log"; failed="$$failed $$unit"; \
		fi; \
		grep -E '^(cells|unrouted nets|router drc|corner|layout) ' $(BUILD_DIR)/pnr/$$unit.log \
			| sed "s/^/pnr: $$unit: /" || true; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

pnr-synth-%:
	mkdir -p $(BUILD_DIR)/pnr/$*
	$(MAKE) -C $(FLOW_HOME) $(PNR_ARGS) NUM_CORES=$(PNR_CORES) synth
	awk -v limit=$(PNR_MAX_CELLS) '/ cells$$/ { found = 1; print "$*: " $$1 " cells"; \
		if ($$1 > limit) { print "$*: over " limit " cells, lay it out by its sub-modules"; exit 1 } \
		exit } END { if (!found) { print "$*: no cell count"; exit 1 } }' \
		$(BUILD_DIR)/pnr/$*/reports/asap7/awl/base/synth_stat.txt

pnr-%:
	$(MAKE) pnr-synth-$*
	$(MAKE) -C $(FLOW_HOME) $(PNR_ARGS) NUM_CORES=$(PNR_CORES) grt
	$(MAKE) -C $(FLOW_HOME) $(PNR_ARGS) NUM_CORES=$(pnr_route_cores) finish
	$(MAKE) -C $(FLOW_HOME) $(PNR_ARGS) NUM_CORES=$(PNR_CORES) run \
		RUN_SCRIPT=$(abspath syn/pnr_report.tcl) RUN_LOG_NAME_STEM=awl_pnr

# NETLIST CHECKS
# The 256-set slice is synthesized with its unit boundaries kept, because the testbench reads the
# commit record and the free lists at unit ports (AWL_NETLIST), and flat synthesis leaves those nets
# without names. Outside CI for its run time.
NETLIST_DIR = $(BUILD_DIR)/netlist
NETLIST_ARGS = DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(NETLIST_DIR)) \
	AWL_SETS=256 SYNTH_HIERARCHICAL=1

netlist-check:
	mkdir -p $(NETLIST_DIR)
	$(MAKE) -C $(FLOW_HOME) $(NETLIST_ARGS) synth
	bash dv/netlist/run.sh $(NETLIST_DIR)/results/asap7/awl/base/1_2_yosys.v $(NETLIST_DIR)/sim 256 \
		| tee $(NETLIST_DIR)/summary.txt

clean:
	rm -rf $(BUILD_DIR)
