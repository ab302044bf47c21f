include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

$(eval $(call nsy_model_cmp,tr,$(MODEL_DIR)/nsy_model_tr.cpp,$(MODEL_TEST_DIR)/tr/nsy_tr_cmp_wrap.sv $(MODEL_TEST_DIR)/tr/nsy_tr_cmp.cpp))
