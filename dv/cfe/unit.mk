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
CFE_VFLAGS := --binary --assert $(UNIT_VFLAGS) -Wno-fatal -Wno-lint -Wno-style --top-module tb_nsy_cfe -I$(CFE_DIR) \
	-Mdir $(CFE_BUILD)/obj -o Vtb_nsy_cfe \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

UNIT_TESTS += test-cfe

.PHONY: test-cfe
test-cfe:
	mkdir -p $(CFE_BUILD)
	verilator $(CFE_VFLAGS) $(CFE_SOURCES) > $(CFE_BUILD)/build.log
	$(CFE_BUILD)/obj/Vtb_nsy_cfe +verilator+quiet $(RANDOM_INIT_ARGS) | tee $(CFE_BUILD)/run.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CFE_BUILD)/run.log | tail -n 1 \
	  | grep -Eq '^[0-9]+ passed, 0 failed$$'

# loop latency measured from the RTL, frequency and rate paths
CFE_LATENCY_SOURCES := \
	$(RTL_DIR)/nsy_pkg.sv \
	-F $(RTL_DIR)/nsy_common.f \
	-F $(RTL_DIR)/nsy_cfe.f \
	$(CFE_DIR)/../checkers/nsy_cfe_chk.sv \
	$(CFE_DIR)/tb_cfe_latency.sv

UNIT_TESTS += test-cfe-latency test-cfe-rate-latency
SHARED_BUILDS += cfe-latency-build=test-cfe-*latency

.PHONY: test-cfe-latency test-cfe-rate-latency cfe-latency-build
cfe-latency-build:
	mkdir -p $(CFE_BUILD)/latency
	verilator --binary --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_cfe_latency -I$(CFE_DIR) \
	  -Mdir $(CFE_BUILD)/latency/obj -o Vtb_cfe_latency \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(CFE_LATENCY_SOURCES) > $(CFE_BUILD)/latency/build.log

test-cfe-latency: CFE_LATENCY_PATH = freq
test-cfe-rate-latency: CFE_LATENCY_PATH = rate
test-cfe-latency test-cfe-rate-latency: cfe-latency-build
	$(CFE_BUILD)/latency/obj/Vtb_cfe_latency +verilator+quiet $(RANDOM_INIT_ARGS) \
	  +path=$(CFE_LATENCY_PATH) | tee $(CFE_BUILD)/latency/run-$(CFE_LATENCY_PATH).log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CFE_BUILD)/latency/run-$(CFE_LATENCY_PATH).log \
	  | tail -n 1 | grep -Eq '^[0-9]+ passed, 0 failed$$'
