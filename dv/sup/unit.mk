RTL_DIR ?= rtl
SUP_BUILD = $(BUILD)/sup

UNIT_TESTS += test-sup

.PHONY: test-sup

test-sup:
	mkdir -p $(SUP_BUILD)
	$(VERILATOR) --binary --timing --assert $(UNIT_VFLAGS) -Wno-fatal -Wno-lint -Wno-style --top-module sup_tb \
	  -Mdir $(SUP_BUILD)/obj -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(RTL_DIR)/nsy_pkg.sv $(RTL_DIR)/nsy_ram_1r1w.sv $(RTL_DIR)/nsy_cordic.sv -F $(RTL_DIR)/nsy_sup.f dv/checkers/nsy_sup_chk.sv dv/sup/sup_tb.sv \
	  > $(SUP_BUILD)/build.log 2>&1 || (cat $(SUP_BUILD)/build.log; exit 1)
	$(SUP_BUILD)/obj/Vsup_tb $(RANDOM_INIT_ARGS)
