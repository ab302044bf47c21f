CPE_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR ?= rtl
BUILD ?= build
CPE_BUILD := $(BUILD)/cpe

CPE_SOURCES := \
	$(RTL_DIR)/nsy_pkg.sv \
	$(RTL_DIR)/nsy_ram_1r1w.sv \
	-F $(RTL_DIR)/nsy_common.f \
	-F $(RTL_DIR)/nsy_cpe.f \
	$(CPE_DIR)/../checkers/nsy_cpe_chk.sv \
	$(CPE_DIR)/tb_nsy_cpe.sv

# the testbench is short, so the C++ is compiled without optimization to save build time
CPE_VFLAGS := --binary --assert $(UNIT_VFLAGS) -Wno-fatal -Wno-lint -Wno-style --top-module tb_nsy_cpe \
	-Mdir $(CPE_BUILD)/obj -o Vtb_nsy_cpe \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

UNIT_TESTS += test-cpe

.PHONY: test-cpe
test-cpe:
	mkdir -p $(CPE_BUILD)
	verilator $(CPE_VFLAGS) $(CPE_SOURCES) > $(CPE_BUILD)/build.log
	$(CPE_BUILD)/obj/Vtb_nsy_cpe +verilator+quiet $(RANDOM_INIT_ARGS) | tee $(CPE_BUILD)/run.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CPE_BUILD)/run.log | tail -n 1 \
	  | grep -Eq '^[0-9]+ passed, 0 failed$$'

# cfe and cpe back to back
CARRIER_SOURCES := \
	$(RTL_DIR)/nsy_pkg.sv \
	$(RTL_DIR)/nsy_ram_1r1w.sv \
	-F $(RTL_DIR)/nsy_common.f \
	-F $(RTL_DIR)/nsy_cfe.f \
	-F $(RTL_DIR)/nsy_cpe.f \
	$(CPE_DIR)/../checkers/nsy_cfe_chk.sv \
	$(CPE_DIR)/../checkers/nsy_cpe_chk.sv \
	$(CPE_DIR)/tb_carrier_chain.sv

CARRIER_VFLAGS := --binary --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_carrier_chain \
	-Mdir $(BUILD)/carrier/obj -o Vtb_carrier_chain \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

UNIT_TESTS += test-carrier

.PHONY: test-carrier
test-carrier:
	mkdir -p $(BUILD)/carrier
	verilator $(CARRIER_VFLAGS) $(CARRIER_SOURCES) > $(BUILD)/carrier/build.log
	$(BUILD)/carrier/obj/Vtb_carrier_chain +verilator+quiet $(RANDOM_INIT_ARGS) | tee $(BUILD)/carrier/run.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/carrier/run.log | tail -n 1 \
	  | grep -Eq '^[0-9]+ passed, 0 failed$$'

# nsy_cpe and nsy_fsy back to back, a phase slip inside a fade before a preamble
CPE_FSY_SOURCES := \
	$(RTL_DIR)/nsy_pkg.sv \
	$(RTL_DIR)/nsy_ram_1r1w.sv \
	-F $(RTL_DIR)/nsy_common.f \
	-F $(RTL_DIR)/nsy_cpe.f \
	$(addprefix $(RTL_DIR)/,$(shell cat $(RTL_DIR)/nsy_fsy.f)) \
	$(CPE_DIR)/../checkers/nsy_cpe_chk.sv \
	$(CPE_DIR)/../checkers/nsy_fsy_chk.sv \
	$(CPE_DIR)/../checkers/nsy_fsy_chk_rep.sv \
	$(CPE_DIR)/tb_cpe_fsy.sv

UNIT_TESTS += test-cpe-fsy

.PHONY: test-cpe-fsy
test-cpe-fsy:
	mkdir -p $(BUILD)/cpe_fsy
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_cpe_fsy \
	  -Mdir $(BUILD)/cpe_fsy/obj -o Vtb_cpe_fsy -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(CPE_FSY_SOURCES) > $(BUILD)/cpe_fsy/build.log
	$(BUILD)/cpe_fsy/obj/Vtb_cpe_fsy $(RANDOM_INIT_ARGS) | tee $(BUILD)/cpe_fsy/run.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/cpe_fsy/run.log | tail -n 1 | grep -Eq ' 0 failed$$'
