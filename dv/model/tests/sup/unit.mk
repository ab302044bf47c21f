include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

$(eval $(call nsy_model_cmp,sup,$(MODEL_DIR)/nsy_model_sup.cpp,$(MODEL_TEST_DIR)/sup/nsy_sup_cmp_wrap.sv $(MODEL_TEST_DIR)/sup/nsy_sup_tb.cpp))
