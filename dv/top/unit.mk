RTL_DIR ?= rtl
BUILD ?= build
VERILATOR ?= verilator

TOP_OBJ := $(BUILD)/top
TOP_BIN := $(TOP_OBJ)/Vnsy_top
TOP_CHECKERS := $(sort $(wildcard dv/checkers/*.sv))
TOP_FLAGS := --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module nsy_top -O2 \
	-CFLAGS "-O1 -std=c++17 -I$(CURDIR)/sw -I$(CURDIR)/dv/top"

TOP_TESTS += test-top-reset

$(TOP_BIN): $(shell syn/expand_f.py $(RTL_DIR)/nsy_top.f 2>/dev/null) $(TOP_CHECKERS) dv/top/nsy_tb_top.cpp dv/top/nsy_tb_apb.h sw/nsy_regs.h
	mkdir -p $(TOP_OBJ)
	$(VERILATOR) $(TOP_FLAGS) -Mdir $(TOP_OBJ) -F $(RTL_DIR)/nsy_top.f $(TOP_CHECKERS) $(CURDIR)/dv/top/nsy_tb_top.cpp -o Vnsy_top

.PHONY: test-top-reset
test-top-reset: $(TOP_BIN)
	$(TOP_BIN) reset 1 +verilator+rand+reset+2 +verilator+seed+7
