RTL_DIR ?= rtl
CSR_BUILD = $(BUILD)/csr

UNIT_TESTS += test-csr

.PHONY: test-csr

test-csr:
	mkdir -p $(CSR_BUILD)
	$(PYTHON) sw/gen_regs_header.py --check sw/nsy_regs.yaml sw/nsy_regs.h
	$(CC) -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c sw/nsy_regs.h
	$(PYTHON) dv/csr/gen_csr_expect.py sw/nsy_regs.yaml $(RTL_DIR)/nsy_pkg.sv $(CSR_BUILD)/csr_expect.svh
	$(VERILATOR) --binary --timing --assert $(UNIT_VFLAGS) -Wno-fatal -Wno-lint -Wno-style --top-module csr_tb \
	  -Mdir $(CSR_BUILD)/obj -I$(CSR_BUILD) -CFLAGS -I$(CURDIR)/sw -CFLAGS -O0 \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  $(RTL_DIR)/nsy_pkg.sv $(RTL_DIR)/nsy_ram_sp.sv -F $(RTL_DIR)/nsy_csr.f dv/checkers/nsy_csr_chk.sv dv/csr/csr_tb.sv dv/csr/csr_dpi.cpp \
	  > $(CSR_BUILD)/build.log 2>&1 || (cat $(CSR_BUILD)/build.log; exit 1)
	$(CSR_BUILD)/obj/Vcsr_tb $(RANDOM_INIT_ARGS)

# the synthesized netlist of nsy_csr, outside CI: the csr testbench in Verilator on cell functions
# that yosys takes from the liberty files, with random flop values at start on each seed and the
# bound port checker, then the same testbench in Icarus on the platform's cell models from X
CSR_NETLIST ?= $(BUILD)/flow/nsy_csr/results/asap7/nsy_csr/base/1_2_yosys.v
CSR_NETLIST_BUILD = $(BUILD)/csr-netlist
CSR_NETLIST_SEEDS ?= 1 2 3
CSR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
CSR_CELL_LIBS = $(wildcard $(CSR_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
CSR_MACRO_LIBS = $(CSR_LIB_DIR)/fakeram7_2048x39.lib $(CSR_LIB_DIR)/fakeregfile_128x64.lib
CSR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: test-csr-netlist

test-csr-netlist:
	@test -f $(CSR_NETLIST) || { echo "FAIL: no netlist $(CSR_NETLIST), run make synth DESIGN=nsy_csr first"; exit 1; }
	@test -n "$(CSR_CELL_LIBS)" || { echo "FAIL: no ASAP7 liberty files in $(CSR_LIB_DIR)"; exit 1; }
	@test -n "$(filter %.v,$(filter-out %/empty.v,$(CSR_CELL_MODELS)))" || { echo "FAIL: no ASAP7 cell models"; exit 1; }
	mkdir -p $(CSR_NETLIST_BUILD)
	$(PYTHON) dv/csr/gen_csr_expect.py sw/nsy_regs.yaml $(RTL_DIR)/nsy_pkg.sv $(CSR_NETLIST_BUILD)/csr_expect.svh
	$(PYTHON) dv/csr/gen_csr_table.py sw/nsy_regs.h $(CSR_NETLIST_BUILD)/csr_table.svh
	CELL_LIBS="$(CSR_CELL_LIBS)" MACRO_LIBS="$(CSR_MACRO_LIBS)" NETLIST=$(CSR_NETLIST) \
	  MODEL=$(CSR_NETLIST_BUILD)/nsy_csr_cells.v TMPDIR=/tmp \
	  $(YOSYS) -q -l $(CSR_NETLIST_BUILD)/yosys.log -c dv/csr/netlist_model.tcl
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module csr_tb \
	  -DNSY_CSR_NETLIST --x-assign unique --x-initial unique \
	  -Mdir $(CSR_NETLIST_BUILD)/obj -I$(CSR_NETLIST_BUILD) -CFLAGS -I$(CURDIR)/sw -CFLAGS -O0 \
	  $(RTL_DIR)/nsy_pkg.sv $(CSR_NETLIST_BUILD)/nsy_csr_cells.v dv/csr/fakeram7_2048x39_sim.sv \
	  dv/checkers/nsy_csr_chk.sv dv/csr/csr_tb.sv dv/csr/csr_dpi.cpp \
	  > $(CSR_NETLIST_BUILD)/build.log 2>&1 || (tail -40 $(CSR_NETLIST_BUILD)/build.log; exit 1)
	for seed in $(CSR_NETLIST_SEEDS); do \
	  echo "seed $$seed"; \
	  $(CSR_NETLIST_BUILD)/obj/Vcsr_tb +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
	$(IVERILOG) -g2012 -DNSY_CSR_NETLIST -DNSY_CSR_ICARUS -o $(CSR_NETLIST_BUILD)/csr_tb.vvp \
	  -I$(CSR_NETLIST_BUILD) -s csr_tb $(CSR_CELL_MODELS) $(CSR_NETLIST) dv/csr/fakeram7_2048x39_sim.sv \
	  $(RTL_DIR)/nsy_pkg.sv dv/csr/csr_tb.sv \
	  > $(CSR_NETLIST_BUILD)/iverilog.log 2>&1 || (tail -40 $(CSR_NETLIST_BUILD)/iverilog.log; exit 1)
	$(VVP) -n $(CSR_NETLIST_BUILD)/csr_tb.vvp > $(CSR_NETLIST_BUILD)/icarus.log 2>&1; \
	  status=$$?; tail -20 $(CSR_NETLIST_BUILD)/icarus.log; \
	  test $$status -eq 0 && grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(CSR_NETLIST_BUILD)/icarus.log
