include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

LLR_CMP_COMMON = $(filter-out $(call model_sources,llr),$(addprefix $(MODEL_RTL_DIR)/,$(shell cat $(MODEL_RTL_DIR)/nsy_common.f 2>/dev/null)))

$(eval $(call nsy_model_cmp,llr,$$(LLR_CMP_COMMON) $(MODEL_DIR)/nsy_model_llr.cpp,$(MODEL_TEST_DIR)/llr/nsy_llr_cmp_wrap.sv $(MODEL_TEST_DIR)/llr/nsy_llr_tb.cpp))
