BUILD ?= build
RTL_DIR ?= rtl
TR_BUILD := $(BUILD)/tr
TR_RTL := $(RTL_DIR)/nsy_pkg.sv $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_DIR)/nsy_tr.f))
TR_TB := dv/tr/tb_tr_top.sv dv/checkers/nsy_tr_chk.sv
TR_BIN := $(TR_BUILD)/obj/Vtb_tr_top

# the two runs share one build, which also holds back test-tr-gate of dv/mutants
UNIT_TESTS += test-tr test-tr-random-state
SHARED_BUILDS += tr-build=test-tr*

.PHONY: tr-build test-tr test-tr-random-state formal-tr lint-tr

# the checker samples rst_n in disable iff as well as in its own async resets
$(TR_BIN): $(TR_RTL) $(TR_TB) dv/tr/tb_tr.cpp
	@mkdir -p $(TR_BUILD)
	verilator --cc --exe --build -j 4 --assert $(UNIT_VFLAGS) -O2 -Wall -Wno-fatal -Wno-SYNCASYNCNET \
	  --x-assign unique --x-initial unique dv/tr/lint.vlt \
	  --top-module tb_tr_top --Mdir $(TR_BUILD)/obj \
	  -CFLAGS -std=c++17 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  $(TR_RTL) $(TR_TB) $(abspath dv/tr/tb_tr.cpp) \
	  > $(TR_BUILD)/verilate.log 2>&1 || (tail -40 $(TR_BUILD)/verilate.log; exit 1)

tr-build: $(TR_BIN)

test-tr: $(TR_BIN)
	$(TR_BIN) all

# every case again from random initial state, with the bound checker on
test-tr-random-state: $(TR_BIN)
	$(TR_BIN) all +verilator+rand+reset+2 +verilator+seed+1
	$(TR_BIN) all +verilator+rand+reset+2 +verilator+seed+3
	$(TR_BIN) all +verilator+rand+reset+2 +verilator+seed+5

lint-tr:
	verilator --lint-only -Wall dv/tr/lint.vlt $(TR_RTL) --top-module nsy_tr
	slang $(TR_RTL) --top nsy_tr

formal-tr:
	@mkdir -p $(TR_BUILD)
	sed 's|^rtl/|$(RTL_DIR)/|' dv/tr/repack.sby > $(TR_BUILD)/repack.sby
	sed 's|^rtl/|$(RTL_DIR)/|' dv/tr/gate.sby > $(TR_BUILD)/gate.sby
	TMPDIR=/tmp sby -f -d $(TR_BUILD)/repack $(TR_BUILD)/repack.sby
	TMPDIR=/tmp sby -f -d $(TR_BUILD)/gate $(TR_BUILD)/gate.sby
