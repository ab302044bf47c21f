LLR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
LLR_ROOT := $(abspath $(LLR_DIR)/../..)
LLR_BUILD := $(BUILD)/llr
RTL_DIR ?= rtl
LLR_RTL := $(abspath $(RTL_DIR))

# the run takes about a second, so the C++ is compiled without optimization
UNIT_TESTS += test-llr

.PHONY: test-llr
test-llr:
	mkdir -p $(LLR_BUILD)
	verilator --binary --timing --assert $(UNIT_VFLAGS) -Wno-fatal -Wno-lint -Wno-style --top-module tb_llr \
	  -Mdir $(LLR_BUILD)/obj -o Vtb_llr -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(LLR_RTL)/nsy_pkg.sv $(LLR_RTL)/nsy_ram_1r1w.sv \
	  $(addprefix $(LLR_RTL)/,$(shell cat $(LLR_RTL)/nsy_llr.f)) \
	  $(LLR_ROOT)/dv/checkers/nsy_llr_chk.sv $(LLR_ROOT)/dv/llr/tb_llr.sv > $(LLR_BUILD)/build.log
	$(LLR_BUILD)/obj/Vtb_llr $(RANDOM_INIT_ARGS) | tee $(LLR_BUILD)/run.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(LLR_BUILD)/run.log | tail -n 1 | grep -Eq ' 0 failed$$'
