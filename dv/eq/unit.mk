EQ_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR ?= rtl
BUILD ?= build
EQ_BUILD := $(BUILD)/eq

EQ_SOURCES := \
	$(RTL_DIR)/nsy_pkg.sv \
	-F $(RTL_DIR)/nsy_common.f \
	-F $(RTL_DIR)/nsy_eq.f \
	$(EQ_DIR)/../checkers/nsy_eq_chk.sv

EQ_VFLAGS := --cc --exe --build --assert $(UNIT_VFLAGS) -Wall -Wno-UNUSEDPARAM \
	--top-module nsy_eq -Mdir $(EQ_BUILD)/obj \
	-CFLAGS "-std=c++17 -I$(EQ_DIR) -I$(EQ_DIR)/../model/tests/common" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

UNIT_TESTS += test-eq

.PHONY: test-eq
test-eq:
	mkdir -p $(EQ_BUILD)
	verilator $(EQ_VFLAGS) $(EQ_SOURCES) $(EQ_DIR)/tb_eq.cpp
	$(EQ_BUILD)/obj/Vnsy_eq $(RANDOM_INIT_ARGS)
