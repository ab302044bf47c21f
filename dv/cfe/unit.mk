CFE_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR ?= rtl
BUILD ?= build
CFE_BUILD := $(BUILD)/cfe

CFE_SOURCES := \
	$(RTL_DIR)/nsy_pkg.sv \
	-F $(RTL_DIR)/nsy_common.f \
	-F $(RTL_DIR)/nsy_cfe.f \
	$(CFE_DIR)/../checkers/nsy_cfe_chk.sv \
	$(CFE_DIR)/tb_nsy_cfe.sv

# the testbench is short, so the C++ is compiled without optimization to save build time
CFE_VFLAGS := --binary --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_nsy_cfe \
	-Mdir $(CFE_BUILD)/obj -o Vtb_nsy_cfe \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

UNIT_TESTS += test-cfe

.PHONY: test-cfe
test-cfe:
	mkdir -p $(CFE_BUILD)
	verilator $(CFE_VFLAGS) $(CFE_SOURCES) > $(CFE_BUILD)/build.log
	$(CFE_BUILD)/obj/Vtb_nsy_cfe +verilator+quiet | tee $(CFE_BUILD)/run.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CFE_BUILD)/run.log | tail -n 1 \
	  | grep -Eq '^[0-9]+ passed, 0 failed$$'
