AIN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
AIN_ROOT := $(abspath $(AIN_DIR)/../..)
BUILD ?= build
RTL_DIR ?= rtl
AIN_BUILD := $(abspath $(BUILD))/ain

AIN_SOURCES := \
	$(RTL_DIR)/nsy_pkg.sv \
	$(RTL_DIR)/nsy_ram_1r1w.sv \
	-F $(RTL_DIR)/nsy_ain.f \
	$(AIN_ROOT)/dv/checkers/nsy_ain_chk.sv \
	$(AIN_ROOT)/dv/checkers/nsy_ain_chk_agc.sv

AIN_VFLAGS := --cc --exe --build --assert $(UNIT_VFLAGS) -Wall -Wno-UNUSEDPARAM \
	--top-module nsy_ain -Mdir $(AIN_BUILD)/obj \
	-CFLAGS "-O0 -std=c++17 -I$(AIN_DIR) -I$(AIN_ROOT)/dv/model/tests/common" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

UNIT_TESTS += test-ain

.PHONY: test-ain
test-ain:
	mkdir -p $(AIN_BUILD)
	verilator $(AIN_VFLAGS) $(AIN_SOURCES) $(AIN_DIR)/tb_ain.cpp
	$(AIN_BUILD)/obj/Vnsy_ain $(RANDOM_INIT_ARGS)
