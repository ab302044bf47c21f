include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

$(eval $(call nsy_model_cmp,csr,$(MODEL_DIR)/nsy_model_csr.cpp,$(MODEL_TEST_DIR)/csr/nsy_csr_cmp_wrap.sv $(MODEL_TEST_DIR)/csr/nsy_csr_tb.cpp))

cmp-csr: $(MODEL_REGS_H)

