BUILD ?= build
RTL_DIR ?= rtl
GATE_BUILD := $(BUILD)/tr-gate

UNIT_TESTS += test-tr-gate

.PHONY: test-tr-gate prove-mutants

# slip gate alone against its reference, with counts that put a drop point
# exactly on the end of a beat
test-tr-gate:
	@mkdir -p $(GATE_BUILD)
	verilator --cc --exe --build -j 2 --assert $(UNIT_VFLAGS) -O1 -Wall -Wno-fatal \
	  --x-assign unique --x-initial unique --top-module nsy_tr_gate --Mdir $(GATE_BUILD)/obj \
	  -CFLAGS -std=c++17 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  $(RTL_DIR)/nsy_tr_gate.sv $(abspath dv/tr/tb_gate.cpp) \
	  > $(GATE_BUILD)/verilate.log 2>&1 || (tail -40 $(GATE_BUILD)/verilate.log; exit 1)
	$(GATE_BUILD)/obj/Vnsy_tr_gate $(RANDOM_INIT_ARGS)

# equivalence proofs of the mutants in equivalent.txt, outside CI
prove-mutants:
	TMPDIR=/tmp $(PYTHON) dv/mutants/prove_equivalent.py --build $(BUILD)/prove
