include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

FRONT_UNITS := ain ddc pol tr eq
FRONT_DIR := $(MODEL_TEST_DIR)/front
FRONT_ENV := $(abspath $(MODEL_DIR)/../env)

front_sources = $(MODEL_RTL_DIR)/nsy_pkg.sv $(MODEL_WRAPPERS) \
  $(foreach unit,$(FRONT_UNITS),$(call model_unit_files,$(unit))) \
  $(foreach unit,$(FRONT_UNITS),$(wildcard $(MODEL_CHECKER_DIR)/nsy_$(unit)_chk*.sv)) \
  $(foreach unit,$(FRONT_UNITS),$(MODEL_TEST_DIR)/$(unit)/nsy_$(unit)_cmp_wrap.sv) \
  $(FRONT_DIR)/nsy_front_cmp_wrap.sv

.PHONY: cmp-front
UNIT_TESTS += cmp-front

cmp-front:
	@for unit in $(FRONT_UNITS); do \
	  if [ ! -f $(MODEL_RTL_DIR)/nsy_$$unit.f ]; then \
	    echo "FAIL front: $(RTL_DIR)/nsy_$$unit.f not found"; echo "0 passed, 1 failed"; exit 1; \
	  fi; \
	done
	@mkdir -p $(BUILD)/cmp-front
	$(VERILATOR) $(MODEL_VFLAGS) --top-module nsy_front_cmp_wrap --Mdir $(abspath $(BUILD))/cmp-front \
	  -CFLAGS "$(MODEL_CFLAGS) -O0 -I$(FRONT_ENV)" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -o cmp_front \
	  $(front_sources) \
	  $(foreach unit,$(FRONT_UNITS),$(MODEL_DIR)/nsy_model_$(unit).cpp) \
	  $(FRONT_ENV)/nsy_tx.cpp $(FRONT_ENV)/nsy_channel.cpp $(FRONT_DIR)/nsy_front_cmp.cpp \
	  > $(BUILD)/cmp-front/build.log 2>&1 || \
	  { tail -40 $(BUILD)/cmp-front/build.log; echo "FAIL front: build failed"; echo "0 passed, 1 failed"; exit 1; }
	$(abspath $(BUILD))/cmp-front/cmp_front $(RANDOM_INIT_ARGS)
