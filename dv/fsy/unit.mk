FSY_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
FSY_ROOT := $(abspath $(FSY_DIR)/../..)
FSY_BUILD := $(BUILD)/fsy
RTL_DIR ?= rtl
FSY_RTL := $(abspath $(RTL_DIR))

# the runs take about a second, so the C++ is compiled without optimization
UNIT_TESTS += test-fsy test-fsy-half-turn
SHARED_BUILDS += fsy-build=test-fsy*

.PHONY: test-fsy test-fsy-half-turn fsy-build
fsy-build:
	mkdir -p $(FSY_BUILD)
	verilator --binary --timing --assert $(UNIT_VFLAGS) -Wno-fatal -Wno-lint -Wno-style --top-module tb_fsy \
	  -Mdir $(FSY_BUILD)/obj -o Vtb_fsy -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(FSY_RTL)/nsy_pkg.sv \
	  $(addprefix $(FSY_RTL)/,$(shell cat $(FSY_RTL)/nsy_fsy.f)) \
	  $(FSY_ROOT)/dv/checkers/nsy_fsy_chk.sv $(FSY_ROOT)/dv/checkers/nsy_fsy_chk_rep.sv \
	  $(FSY_ROOT)/dv/fsy/tb_fsy.sv > $(FSY_BUILD)/build.log

test-fsy: fsy-build
	$(FSY_BUILD)/obj/Vtb_fsy $(RANDOM_INIT_ARGS) | tee $(FSY_BUILD)/run.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(FSY_BUILD)/run.log | tail -n 1 | grep -Eq ' 0 failed$$'

# the pilot alignment check after a fade with a turn of its input after the second pilot, and
# on noise alone
test-fsy-half-turn: fsy-build
	mkdir -p $(FSY_BUILD)/half-turn
	$(FSY_BUILD)/obj/Vtb_fsy +half_turn $(RANDOM_INIT_ARGS) | tee $(FSY_BUILD)/half-turn/run.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(FSY_BUILD)/half-turn/run.log | tail -n 1 | grep -Eq ' 0 failed$$'

# slip gate of nsy_tr with the preamble zone from nsy_fsy
UNIT_TESTS += test-gate-defer

.PHONY: test-gate-defer
test-gate-defer:
	mkdir -p $(FSY_BUILD)/gate
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_gate_defer \
	  -Mdir $(FSY_BUILD)/gate/obj -o Vtb_gate_defer -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(FSY_RTL)/nsy_pkg.sv $(FSY_RTL)/nsy_tr_gate.sv $(FSY_RTL)/nsy_tr_repack.sv \
	  $(FSY_ROOT)/dv/fsy/tb_gate_defer.sv > $(FSY_BUILD)/gate/build.log
	$(FSY_BUILD)/gate/obj/Vtb_gate_defer $(RANDOM_INIT_ARGS) | tee $(FSY_BUILD)/gate/run.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(FSY_BUILD)/gate/run.log | tail -n 1 | grep -Eq ' 0 failed$$'

# exact odds of the pilot alignment check, the table of the nsy_fsy chapter
.PHONY: fsy-pil-odds
fsy-pil-odds:
	python3 $(FSY_ROOT)/dv/scripts/fsy_pil_check_odds.py
