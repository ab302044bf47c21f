POL_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
POL_ROOT := $(abspath $(POL_DIR)/../..)
BUILD ?= build
RTL_DIR ?= rtl
POL_BUILD := $(abspath $(BUILD))/pol

POL_SOURCES := \
	$(RTL_DIR)/nsy_pkg.sv \
	-F $(RTL_DIR)/nsy_pol.f \
	$(POL_ROOT)/dv/checkers/nsy_pol_chk.sv

POL_VFLAGS := --cc --exe --build --assert $(UNIT_VFLAGS) -Wall -Wno-UNUSEDPARAM \
	--top-module nsy_pol -Mdir $(POL_BUILD)/obj \
	-CFLAGS "-O0 -std=c++17 -I$(POL_DIR) -I$(POL_ROOT)/dv/model/tests/common" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

UNIT_TESTS += test-pol

.PHONY: test-pol
test-pol:
	mkdir -p $(POL_BUILD)
	verilator $(POL_VFLAGS) $(POL_SOURCES) $(POL_DIR)/tb_pol.cpp
	$(POL_BUILD)/obj/Vnsy_pol $(RANDOM_INIT_ARGS)
