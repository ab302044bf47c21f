include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

# shared modules of the common list, unless the rules already pass them
CPE_CMP_COMMON = $(filter-out $(call model_sources,cpe),$(addprefix $(MODEL_RTL_DIR)/,$(shell cat $(MODEL_RTL_DIR)/nsy_common.f 2>/dev/null)))

$(eval $(call nsy_model_cmp,cpe,$$(CPE_CMP_COMMON) $(MODEL_DIR)/nsy_model_cfe.cpp $(MODEL_DIR)/nsy_model_cpe.cpp,$(MODEL_TEST_DIR)/cpe/nsy_cpe_cmp_wrap.sv $(MODEL_TEST_DIR)/cpe/nsy_cpe_tb.cpp))
