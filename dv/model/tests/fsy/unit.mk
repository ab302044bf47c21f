include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

FSY_CMP_ENV := $(abspath $(MODEL_DIR)/../env)
FSY_CMP_COMMON = $(filter-out $(call model_sources,fsy),$(addprefix $(MODEL_RTL_DIR)/,$(shell cat $(MODEL_RTL_DIR)/nsy_common.f 2>/dev/null)))

$(eval $(call nsy_model_cmp,fsy,$$(FSY_CMP_COMMON) -CFLAGS -I$(FSY_CMP_ENV) $(MODEL_DIR)/nsy_model_fsy.cpp $(FSY_CMP_ENV)/nsy_tx.cpp,$(MODEL_TEST_DIR)/fsy/nsy_fsy_cmp_wrap.sv $(MODEL_TEST_DIR)/fsy/nsy_fsy_tb.cpp))
