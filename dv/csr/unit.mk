RTL_DIR ?= rtl
CSR_BUILD = $(BUILD)/csr

UNIT_TESTS += test-csr

.PHONY: test-csr

test-csr:
	mkdir -p $(CSR_BUILD)
	$(PYTHON) sw/gen_regs_header.py --check sw/nsy_regs.yaml sw/nsy_regs.h
	$(CC) -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c sw/nsy_regs.h
	$(PYTHON) dv/csr/gen_csr_expect.py sw/nsy_regs.yaml $(RTL_DIR)/nsy_pkg.sv $(CSR_BUILD)/csr_expect.svh
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module csr_tb \
	  -Mdir $(CSR_BUILD)/obj -I$(CSR_BUILD) -CFLAGS -I$(CURDIR)/sw -CFLAGS -O0 \
	  $(RTL_DIR)/nsy_pkg.sv $(RTL_DIR)/nsy_ram_sp.sv -F $(RTL_DIR)/nsy_csr.f dv/checkers/nsy_csr_chk.sv dv/csr/csr_tb.sv dv/csr/csr_dpi.cpp \
	  > $(CSR_BUILD)/build.log 2>&1 || (cat $(CSR_BUILD)/build.log; exit 1)
	$(CSR_BUILD)/obj/Vcsr_tb
