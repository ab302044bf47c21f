include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

$(eval $(call nsy_model_cmp,eq,$(MODEL_DIR)/nsy_model_eq.cpp,$(MODEL_TEST_DIR)/eq/nsy_eq_cmp_wrap.sv $(MODEL_TEST_DIR)/eq/nsy_eq_cmp.cpp))
