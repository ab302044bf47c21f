DDC_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
DDC_ROOT := $(abspath $(DDC_DIR)/../..)
BUILD ?= build
RTL_DIR ?= rtl
DDC_BUILD := $(abspath $(BUILD))/ddc

DDC_SOURCES := \
	$(RTL_DIR)/nsy_pkg.sv \
	$(RTL_DIR)/nsy_sine_pkg.sv \
	-F $(RTL_DIR)/nsy_ddc.f \
	$(DDC_ROOT)/dv/checkers/nsy_ddc_chk.sv \
	$(DDC_ROOT)/dv/checkers/nsy_ddc_gear_chk.sv

DDC_VFLAGS := --cc --exe --build --assert $(UNIT_VFLAGS) -Wall -Wno-UNUSEDPARAM \
	--top-module nsy_ddc -Mdir $(DDC_BUILD)/obj \
	-CFLAGS "-O0 -std=c++17 -I$(DDC_DIR) -I$(DDC_ROOT)/dv/model/tests/common" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

UNIT_TESTS += test-ddc

.PHONY: test-ddc test-ddc-tables ddc-level-bound
test-ddc: test-ddc-tables
	mkdir -p $(DDC_BUILD)
	verilator $(DDC_VFLAGS) $(DDC_SOURCES) $(DDC_DIR)/tb_ddc.cpp
	$(DDC_BUILD)/obj/Vnsy_ddc $(RANDOM_INIT_ARGS)

# the committed tables must match their generator
test-ddc-tables:
	mkdir -p $(DDC_BUILD)/tables
	python3 $(DDC_ROOT)/dv/scripts/gen_front_tables.py --out $(DDC_BUILD)/tables
	diff -q $(DDC_BUILD)/tables/nsy_ddc_coef_pkg.sv $(RTL_DIR)/nsy_ddc_coef_pkg.sv \
		&& diff -q $(DDC_BUILD)/tables/nsy_sine_pkg.sv $(RTL_DIR)/nsy_sine_pkg.sv \
		&& diff -q $(DDC_BUILD)/tables/nsy_pol_lut_pkg.sv $(RTL_DIR)/nsy_pol_lut_pkg.sv \
		&& echo "1 passed, 0 failed" || (echo "0 passed, 1 failed"; exit 1)

# B_L stays below T_L at the lowest levels, so the attack from the floor is never taken
ddc-level-bound:
	python3 $(DDC_ROOT)/dv/ddc/level_bound.py
