include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

$(eval $(call nsy_model_cmp,ain,$(MODEL_DIR)/nsy_model_ain.cpp,$(MODEL_TEST_DIR)/ain/nsy_ain_cmp_wrap.sv $(MODEL_TEST_DIR)/ain/nsy_ain_cmp.cpp))
