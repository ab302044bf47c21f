include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

$(eval $(call nsy_model_cmp,csr,$(MODEL_DIR)/nsy_model_csr.cpp,$(MODEL_TEST_DIR)/csr/nsy_csr_cmp_wrap.sv $(MODEL_TEST_DIR)/csr/nsy_csr_tb.cpp))

cmp-csr: $(MODEL_REGS_H)

# the capture SRAM case alone, outside the main comparison
.PHONY: cmp-csr-capture
UNIT_TESTS += cmp-csr-capture

cmp-csr-capture: cmp-csr
	NSY_CMP_CASE=capture $(abspath $(BUILD))/cmp-csr/cmp_csr
