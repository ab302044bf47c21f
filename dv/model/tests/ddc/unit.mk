include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

$(eval $(call nsy_model_cmp,ddc,$(MODEL_DIR)/nsy_model_ddc.cpp,$(MODEL_TEST_DIR)/ddc/nsy_ddc_cmp_wrap.sv $(MODEL_TEST_DIR)/ddc/nsy_ddc_cmp.cpp))
