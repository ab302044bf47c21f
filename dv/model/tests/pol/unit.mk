include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

$(eval $(call nsy_model_cmp,pol,$(MODEL_DIR)/nsy_model_pol.cpp,$(MODEL_TEST_DIR)/pol/nsy_pol_cmp_wrap.sv $(MODEL_TEST_DIR)/pol/nsy_pol_cmp.cpp))
