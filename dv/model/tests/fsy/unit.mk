include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

FSY_CMP_ENV := $(abspath $(MODEL_DIR)/../env)
FSY_CMP_COMMON = $(filter-out $(call model_sources,fsy),$(addprefix $(MODEL_RTL_DIR)/,$(shell cat $(MODEL_RTL_DIR)/nsy_common.f 2>/dev/null)))

$(eval $(call nsy_model_cmp,fsy,$$(FSY_CMP_COMMON) -CFLAGS -I$(FSY_CMP_ENV) $(MODEL_DIR)/nsy_model_fsy.cpp $(FSY_CMP_ENV)/nsy_tx.cpp,$(MODEL_TEST_DIR)/fsy/nsy_fsy_cmp_wrap.sv $(MODEL_TEST_DIR)/fsy/nsy_fsy_tb.cpp))

# the PRBS trust rule with drops over pilots, a case of the same harness with its own target
.PHONY: cmp-fsy-slip-trust cmp-fsy-build
UNIT_TESTS += cmp-fsy-slip-trust
SHARED_BUILDS += cmp-fsy-build=cmp-fsy*

cmp-fsy-build:
	@mkdir -p $(BUILD)/cmp-fsy
	$(VERILATOR) $(MODEL_VFLAGS) $(UNIT_VFLAGS) --top-module nsy_fsy_cmp_wrap --Mdir $(abspath $(BUILD))/cmp-fsy \
	  -CFLAGS "$(MODEL_CFLAGS)" -o cmp_fsy $(call model_sources,fsy) $(FSY_CMP_COMMON) -CFLAGS -I$(FSY_CMP_ENV) \
	  $(MODEL_DIR)/nsy_model_fsy.cpp $(FSY_CMP_ENV)/nsy_tx.cpp $(MODEL_TEST_DIR)/fsy/nsy_fsy_cmp_wrap.sv \
	  $(MODEL_TEST_DIR)/fsy/nsy_fsy_tb.cpp > $(BUILD)/cmp-fsy/build.log 2>&1 || \
	  { tail -40 $(BUILD)/cmp-fsy/build.log; echo "FAIL nsy_fsy: build failed"; echo "0 passed, 1 failed"; exit 1; }

cmp-fsy-slip-trust: cmp-fsy-build
	NSY_CMP_CASE=pilot_slip_trust $(abspath $(BUILD))/cmp-fsy/cmp_fsy $(RANDOM_INIT_ARGS)
