BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS ?= yosys
PYTHON ?= python3
SHELL := /bin/bash
RTL_DIR := rtl
TOP_F := $(RTL_DIR)/nsy_top.f
JOBS ?= $(shell nproc)

# Verilator's DFG optimizer numbers the temporaries that it declares in the class
# header, so a one-line change of the RTL alters the header and every file of the
# build misses the compiler cache. The unit builds that make mutants repeats turn it off.
UNIT_VFLAGS := -fno-dfg

# every Verilator run starts from random initial values on a fixed seed
RANDOM_INIT_ARGS := +verilator+rand+reset+2 +verilator+seed+7

# each unit test fragment appends its phony target to UNIT_TESTS, and a build
# that several targets share goes in SHARED_BUILDS as build-target=target-pattern
UNIT_TESTS :=
TOP_TESTS :=
SHARED_BUILDS :=

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-list mutants mutants-draw

all: lint elab test

include $(sort $(wildcard dv/*/unit.mk dv/model/tests/*/unit.mk))

lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module nsy_top -F $(TOP_F)
	$(VERILATOR) --lint-only -Wall --top-module nsy_top -DNSY_ASAP7_MACROS -F $(RTL_DIR)/nsy_top_asap7.f

# slang's default warning set, with warnings as errors
lint-slang:
	$(SLANG) --top nsy_top --error-limit=50 -Werror -F $(TOP_F)
	$(SLANG) --top nsy_top --error-limit=50 -Werror -DNSY_ASAP7_MACROS -F $(RTL_DIR)/nsy_top_asap7.f

# every RTL file is kept as verible-verilog-format writes it
lint-format:
	$(VERIBLE_FORMAT) --version > /dev/null
	@status=0; for file in $(sort $(wildcard $(RTL_DIR)/*.sv)); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp ELAB_DIR=$(BUILD)/elab $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

test-list:
	@echo $(UNIT_TESTS) $(TOP_TESTS)

# The shared builds start first and their targets follow them. The other targets
# start heaviest first by their processor time in dv/scripts/test_times.txt,
# which is a copy of the build/test_times.txt that every run writes. A target
# without a recorded time starts early.
test:
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --build $(BUILD) --known dv/known_failing.txt \
	  --times dv/scripts/test_times.txt --write-times $(BUILD)/test_times.txt \
	  $(foreach build,$(SHARED_BUILDS),--shared-build '$(build)') $(UNIT_TESTS) $(TOP_TESTS)

# the mutants start longest first by dv/mutants/mutant_times.txt, a copy of the
# $(BUILD)/mutant_times.txt that every run writes
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --table dv/mutants/mutants.tsv --jobs $(JOBS) \
	  --write-times $(BUILD)/mutant_times.txt --logs $(BUILD)/logs

# layout, outside CI: make synth DESIGN=nsy_tr, make pnr DESIGN=nsy_tr
DESIGN ?= nsy_top
FLOW_HOME ?= /opt/orfs/flow
FLOW_ARGS = -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk NSY_ROOT=$(CURDIR) \
	DESIGN_NAME=$(DESIGN) WORK_HOME=$(CURDIR)/$(BUILD)/flow/$(DESIGN) NUM_CORES=$(JOBS)

.PHONY: synth pnr pnr-report
SYNTH_RESULTS = $(CURDIR)/$(BUILD)/flow/$(DESIGN)/results/asap7/$(DESIGN)/base

# flow synthesis, then cells and the worst setup paths before placement; a failed
# timing run fails the target through pipefail
synth:
	$(MAKE) $(FLOW_ARGS) synth
	set -o pipefail; LIB_FILES="$$($(MAKE) -s $(FLOW_ARGS) print-LIB_FILES | sed 's/^LIB_FILES: //')" \
	  RESULTS_DIR=$(SYNTH_RESULTS) DESIGN_NAME=$(DESIGN) \
	  sta -no_splash -exit syn/synth_timing.tcl 2>&1 | grep -v -i "^\\[\?warning" | tee $(BUILD)/flow/$(DESIGN)/synth_timing.txt
	grep -A3 "Chip area for module '.$(DESIGN)'" $(BUILD)/flow/$(DESIGN)/reports/asap7/$(DESIGN)/base/synth_stat.txt

# flow to a routed unit, then the slack per corner and the layout figures
pnr:
	$(MAKE) $(FLOW_ARGS)
	$(MAKE) pnr-report DESIGN=$(DESIGN) BUILD=$(BUILD) JOBS=$(JOBS)

# openroad's run target pipes through tee, so a stale corner report is removed first
pnr-report:
	rm -f $(BUILD)/flow/$(DESIGN)/reports/asap7/$(DESIGN)/base/pnr_corners.txt
	$(MAKE) $(FLOW_ARGS) run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=pnr_corners
	$(PYTHON) syn/pnr_table.py --flow $(BUILD)/flow $(DESIGN) > $(BUILD)/flow/$(DESIGN)/pnr_table.txt; \
	  status=$$?; cat $(BUILD)/flow/$(DESIGN)/pnr_table.txt; exit $$status
