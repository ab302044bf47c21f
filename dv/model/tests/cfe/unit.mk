include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

# shared modules of the common list, unless the rules already pass them
CFE_CMP_COMMON = $(filter-out $(call model_sources,cfe),$(addprefix $(MODEL_RTL_DIR)/,$(shell cat $(MODEL_RTL_DIR)/nsy_common.f 2>/dev/null)))

$(eval $(call nsy_model_cmp,cfe,$$(CFE_CMP_COMMON) $(MODEL_DIR)/nsy_model_cfe.cpp,$(MODEL_TEST_DIR)/cfe/nsy_cfe_cmp_wrap.sv $(MODEL_TEST_DIR)/cfe/nsy_cfe_tb.cpp))
