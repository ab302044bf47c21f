RTL_DIR ?= rtl
BUILD ?= build
VERILATOR ?= verilator

include dv/model/Makefile.inc

TOP_OBJ := $(BUILD)/top
TOP_BIN := $(TOP_OBJ)/Vnsy_top
TOP_CHECKERS := $(sort $(wildcard dv/checkers/*.sv))
TOP_BENCH_SV := dv/top/nsy_tb_top_probe.sv dv/top/nsy_tb_csr_probe.sv
TOP_BENCH_CPP := dv/top/nsy_tb_top.cpp dv/top/nsy_tb_chain.cpp dv/top/nsy_tb_range.cpp \
	dv/top/nsy_tb_capture.cpp
# compiled inside nsy_tb_chain.cpp
TOP_BENCH_INC := dv/top/nsy_tb_accept.cpp dv/top/nsy_tb_stamp.cpp dv/top/nsy_tb_tunables.cpp dv/top/nsy_tb_capture_symbols.cpp \
	dv/top/nsy_tb_fade_end.cpp
TOP_MODEL_CPP := $(addprefix dv/model/nsy_model_,ain.cpp ddc.cpp pol.cpp tr.cpp eq.cpp cfe.cpp cpe.cpp fsy.cpp llr.cpp top.cpp csr.cpp sup.cpp)
TOP_ENV_CPP := dv/env/nsy_tx.cpp dv/env/nsy_channel.cpp
TOP_HEADERS := $(wildcard dv/top/*.h dv/model/*.h dv/env/*.h) $(wildcard dv/model/tests/common/nsy_*.h) sw/nsy_regs.h
TOP_BENCH_INC += dv/top/nsy_tb_outage.cpp dv/top/nsy_tb_return.cpp
# The build is split in JOBS parts. The code that runs once (the __Slow files)
# is compiled without optimization, which takes a third of the time of -O1.
TOP_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module nsy_top -O2 -I$(MODEL_GEN_DIR) \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	-CFLAGS "-std=c++17 -I$(CURDIR)/sw -I$(CURDIR)/dv/top -I$(CURDIR)/dv/model -I$(CURDIR)/dv/model/tests/common -I$(CURDIR)/dv/env -I$(MODEL_GEN_DIR)"

# test-top-fade-slow and test-top-fade-long run outside CI, see doc/verification.rst
TOP_TESTS += test-top-reset test-top-chain test-top-chain-cma \
	test-top-fade \
	test-top-fade-pilot \
	test-top-fade-doppler \
	test-top-fade-doppler-steep \
	test-top-jump-bpsk-pi \
	test-top-jump-qpsk-half-pi \
	test-top-jump-qpsk-pi \
	test-top-slip-in-fade test-top-slip-in-fade-clean \
	test-top-unlock-align \
	test-top-unlock-dwell \
	test-top-holdover-expiry \
	test-top-dp-qpsk \
	test-top-dp-bpsk \
	test-top-dp-bpsk-mixed \
	test-top-dp-swap \
	test-top-dp-swap-lead \
	test-top-dp-degenerate \
	test-top-dp-degenerate-pilots-off \
	test-top-dd-sp-bpsk \
	test-top-dd-sp-qpsk \
	test-top-dd-dp-bpsk \
	test-top-dd-dp-qpsk \
	test-top-dp-offset \
	test-top-doppler \
	test-top-nco-handover \
	test-top-sweep-alias \
	test-top-sweep-dropout \
	test-top-noisy-pilot \
	test-top-alpha-x \
	test-top-alpha-y \
	test-top-pilots-off \
	test-top-pilots-16 \
	test-top-pilots-4096 \
	test-top-registers \
	test-top-stall \
	test-top-taps \
	test-top-capture \
	test-top-capture-symbols

# make test builds the harness once, ahead of every top-level test
SHARED_BUILDS += top-build=test-top-*
.PHONY: top-build
top-build: $(TOP_BIN)

# a new top-level test takes one line, its name and then the harness arguments:
# $(eval $(call nsy_top_test,fade-pilot,fade-pilot 3))
TOP_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7
define nsy_top_test
TOP_TESTS += test-top-$(1)
.PHONY: test-top-$(1)
test-top-$(1): $$(TOP_BIN)
	$$(TOP_BIN) $(2) $$(TOP_RUN_ARGS)
endef

# the probe is bound into nsy_top for the testbench only, and the lock keeps a
# second make of a top-level test from building the shared binary at the same time
$(TOP_BIN): $(shell syn/expand_f.py $(RTL_DIR)/nsy_top.f 2>/dev/null) $(TOP_CHECKERS) $(TOP_BENCH_SV) $(TOP_BENCH_CPP) $(TOP_BENCH_INC) \
	$(TOP_MODEL_CPP) $(TOP_ENV_CPP) $(TOP_HEADERS) $(MODEL_REGS_H) dv/top/unit.mk
	mkdir -p $(TOP_OBJ)
	flock $(TOP_OBJ)/.build.lock $(VERILATOR) $(TOP_FLAGS) -Mdir $(TOP_OBJ) -F $(RTL_DIR)/nsy_top.f $(TOP_CHECKERS) $(TOP_BENCH_SV) \
	  $(addprefix $(CURDIR)/,$(TOP_BENCH_CPP) $(TOP_MODEL_CPP) $(TOP_ENV_CPP)) -o Vnsy_top

.PHONY: test-top-reset test-top-chain test-top-chain-cma test-top-fade test-top-fade-pilot test-top-fade-slow test-top-jump-bpsk-pi test-top-jump-qpsk-half-pi test-top-jump-qpsk-pi test-top-slip-in-fade test-top-slip-in-fade-clean test-top-dp-qpsk test-top-dp-bpsk test-top-dp-bpsk-mixed test-top-dp-swap test-top-dp-degenerate test-top-dp-degenerate-pilots-off test-top-dd-sp-bpsk test-top-dd-sp-qpsk test-top-dd-dp-bpsk test-top-dd-dp-qpsk test-top-dp-offset test-top-doppler test-top-nco-handover test-top-noisy-pilot test-top-fade-long test-top-alpha-x test-top-alpha-y test-top-pilots-off test-top-pilots-16 test-top-pilots-4096 test-top-registers test-top-stall test-top-taps test-top-fade-doppler test-top-sweep-alias test-top-capture test-top-capture-symbols test-top-fade-doppler-steep test-top-sweep-dropout test-top-unlock-align test-top-unlock-dwell test-top-holdover-expiry test-top-dp-swap-lead
test-top-reset: $(TOP_BIN)
	$(TOP_BIN) reset 1 +verilator+rand+reset+2 +verilator+seed+7

test-top-chain: $(TOP_BIN)
	$(TOP_BIN) chain 11 +verilator+rand+reset+2 +verilator+seed+7

# the same chain with CMA tracking, EQ.DD_LMS clear
test-top-chain-cma: $(TOP_BIN)
	$(TOP_BIN) chain-cma 11 +verilator+rand+reset+2 +verilator+seed+7


test-top-fade: $(TOP_BIN)
	$(TOP_BIN) fade 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-fade-pilot: $(TOP_BIN)
	$(TOP_BIN) fade-pilot 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-fade-doppler: $(TOP_BIN)
	$(TOP_BIN) fade-doppler 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-fade-doppler-steep: $(TOP_BIN)
	$(TOP_BIN) fade-doppler-steep 3 +verilator+rand+reset+2 +verilator+seed+7

# the path delay stepped by one symbol inside each fade, realigned by the pilot alignment check
$(eval $(call nsy_top_test,fade-shift,fade-shift 3))
$(eval $(call nsy_top_test,fade-shift-qpsk,fade-shift-qpsk 3))

test-top-fade-slow: $(TOP_BIN)
	$(TOP_BIN) fade-slow 5 +verilator+rand+reset+2 +verilator+seed+7

# fades that must end with the signal's return: six complete losses at 18 dB, 10 dB fades
# at 9.79 dB (acceptance 2), ten cold acquisitions on a clean link and a reacquisition after
# a holdover expiry inside a loss (acceptance 3)
$(eval $(call nsy_top_test,fade-end-loss,fade-end-loss 1))
$(eval $(call nsy_top_test,fade-end-accept,fade-end-accept 8))
$(eval $(call nsy_top_test,fade-end-hidden,fade-end-hidden 5))
$(eval $(call nsy_top_test,fade-end-acquire,fade-end-acquire 1))
$(eval $(call nsy_top_test,fade-end-restart,fade-end-restart 3))

# DP-QPSK from cold, every decision of SUP_TRACK, on a polarization whose equalizer converges slowly
$(eval $(call nsy_top_test,settle-dp-qpsk,settle-dp-qpsk 45))

# every status register at its reset value in the start-up flush
$(eval $(call nsy_top_test,reset-status,reset-status 3))

test-top-jump-bpsk-pi: $(TOP_BIN)
	$(TOP_BIN) jump-bpsk-pi 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-jump-qpsk-half-pi: $(TOP_BIN)
	$(TOP_BIN) jump-qpsk-half-pi 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-jump-qpsk-pi: $(TOP_BIN)
	$(TOP_BIN) jump-qpsk-pi 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-slip-in-fade: $(TOP_BIN)
	$(TOP_BIN) slip-in-fade 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-slip-in-fade-clean: $(TOP_BIN)
	$(TOP_BIN) slip-in-fade-clean 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-unlock-align: $(TOP_BIN)
	$(TOP_BIN) unlock-align 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-unlock-dwell: $(TOP_BIN)
	$(TOP_BIN) unlock-dwell 3 +verilator+rand+reset+2 +verilator+seed+7

# a complete loss longer than holdover_max, frame numbers continuous through the reacquisition
test-top-holdover-expiry: $(TOP_BIN)
	$(TOP_BIN) holdover-expiry 3 +verilator+rand+reset+2 +verilator+seed+7

# the same loss in DP-QPSK with the sink always ready, and at F = 7,168 with N_cw 192 and
# step timeouts of 407 ticks, whose catch-up skips cross frame ends
$(eval $(call nsy_top_test,outage-dp-qpsk,outage-dp-qpsk 3))
$(eval $(call nsy_top_test,outage-frame-end,outage-frame-end 3))

# DP-QPSK at the reset N_cw of 16,384 and F = 65,536 with the sink always ready, at 2.5 and
# 3.6 GBaud, where the catch-up after the restart waits for room in the nsy_llr FIFO
$(eval $(call nsy_top_test,outage-dp-qpsk-reset-ncw,outage-dp-qpsk-reset-ncw 3))
$(eval $(call nsy_top_test,outage-dp-qpsk-reset-ncw-fast,outage-dp-qpsk-reset-ncw-fast 3))

# the reset N_cw with frames of 4,599 to 4,969 symbols, carrier +5 MHz, four seeds in one run
$(eval $(call nsy_top_test,outage-dp-qpsk-short,outage-dp-qpsk-short 2))

# the reset N_cw and F = 65,536 behind a sink ready in 90 % of clocks, and behind one held low
# for 100 us from the restart, each at 3.6 and 2.5 GBaud in one run
$(eval $(call nsy_top_test,outage-slow-sink,outage-slow-sink 3))
$(eval $(call nsy_top_test,outage-stalled-sink,outage-stalled-sink 3))
# a complete loss of 50 us in which the holdover expires and the sequence restarts on noise:
# in DP-BPSK at 3.6 GBaud the rows of nsy_eq come back three or four symbols apart, and in
# DP-QPSK at 2.5 GBaud the sweep of the restart ends on noise
$(eval $(call nsy_top_test,return-dp-pair,return-dp-pair 41 44 60))
$(eval $(call nsy_top_test,return-false-lock,return-false-lock 1 3))

test-top-dp-qpsk: $(TOP_BIN)
	$(TOP_BIN) dp-qpsk 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-dp-bpsk: $(TOP_BIN)
	$(TOP_BIN) dp-bpsk 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-dp-bpsk-mixed: $(TOP_BIN)
	$(TOP_BIN) dp-bpsk-mixed 3 +verilator+rand+reset+2 +verilator+seed+7

# a fixed polarization state in which both rows of nsy_eq can end on Y, first good frame
# against the acquisition limit
$(eval $(call nsy_top_test,dp-bpsk-pair-y,dp-bpsk-pair-y 3))

# the same state on a seed where nsy_fsy reports the pair
$(eval $(call nsy_top_test,dp-bpsk-pair-y-fsy,dp-bpsk-pair-y-fsy 6))

test-top-dp-swap: $(TOP_BIN)
	$(TOP_BIN) dp-swap 3 +verilator+rand+reset+2 +verilator+seed+7

# FSY.MAP_LEAD written to 40, the exchange mark ends the correction in nsy_fsy
test-top-dp-swap-lead: $(TOP_BIN)
	$(TOP_BIN) dp-swap-lead 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-dp-degenerate: $(TOP_BIN)
	$(TOP_BIN) dp-degenerate 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-dp-degenerate-pilots-off: $(TOP_BIN)
	$(TOP_BIN) dp-degenerate-pilots-off 3 +verilator+rand+reset+2 +verilator+seed+7

# the X row loaded as a copy of the Y row, so both rows carry polarization Y
$(eval $(call nsy_top_test,dp-degenerate-pair-y,dp-degenerate-pair-y 3))

# every format from cold through the DD start
test-top-dd-sp-bpsk: $(TOP_BIN)
	$(TOP_BIN) dd-sp-bpsk 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-dd-sp-qpsk: $(TOP_BIN)
	$(TOP_BIN) dd-sp-qpsk 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-dd-dp-bpsk: $(TOP_BIN)
	$(TOP_BIN) dd-dp-bpsk 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-dd-dp-qpsk: $(TOP_BIN)
	$(TOP_BIN) dd-dp-qpsk 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-alpha-x: $(TOP_BIN)
	$(TOP_BIN) alpha-x 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-alpha-y: $(TOP_BIN)
	$(TOP_BIN) alpha-y 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-pilots-off: $(TOP_BIN)
	$(TOP_BIN) pilots-off 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-pilots-16: $(TOP_BIN)
	$(TOP_BIN) pilots-16 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-pilots-4096: $(TOP_BIN)
	$(TOP_BIN) pilots-4096 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-registers: $(TOP_BIN)
	$(TOP_BIN) registers 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-stall: $(TOP_BIN)
	$(TOP_BIN) stall 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-taps: $(TOP_BIN)
	$(TOP_BIN) taps 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-capture: $(TOP_BIN)
	$(TOP_BIN) capture 5 +verilator+rand+reset+2 +verilator+seed+7

test-top-capture-symbols: $(TOP_BIN)
	$(TOP_BIN) capture-symbols 5 +verilator+rand+reset+2 +verilator+seed+7

test-top-dp-offset: $(TOP_BIN)
	$(TOP_BIN) dp-offset 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-doppler: $(TOP_BIN)
	$(TOP_BIN) doppler 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-nco-handover: $(TOP_BIN)
	$(TOP_BIN) nco-handover 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-sweep-alias: $(TOP_BIN)
	$(TOP_BIN) sweep-alias 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-sweep-dropout: $(TOP_BIN)
	$(TOP_BIN) sweep-dropout 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-noisy-pilot: $(TOP_BIN)
	$(TOP_BIN) noisy-pilot 3 +verilator+rand+reset+2 +verilator+seed+7

test-top-fade-long: $(TOP_BIN)
	$(TOP_BIN) fade-long 3 +verilator+rand+reset+2 +verilator+seed+7

# run-time range: decimation bands, slip gate, retunes and NCO corners
TOP_TESTS += test-top-range-dec64 test-top-range-slip-fast test-top-range-slip-slow test-top-range-retune \
	test-top-range-retune-len test-top-range-wrap test-top-range-stamps-d1 test-top-range-stamps-d64
RANGE_LONG := test-top-range-dec2 test-top-range-dec4 test-top-range-dec8 test-top-range-dec16 test-top-range-dec32 \
	test-top-range-dec16-narrow test-top-range-dec32-narrow test-top-range-dec64-narrow \
	test-top-range-doppler test-top-range-acquire

.PHONY: test-top-range-dec64 test-top-range-slip-fast test-top-range-slip-slow test-top-range-retune \
	test-top-range-retune-len test-top-range-wrap test-top-range-stamps-d1 test-top-range-stamps-d64 range-long $(RANGE_LONG)
test-top-range-dec64: $(TOP_BIN)
	$(TOP_BIN) range-dec 6 3 300000 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-dec2: $(TOP_BIN)
	$(TOP_BIN) range-dec 1 3 400000 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-dec4: $(TOP_BIN)
	$(TOP_BIN) range-dec 2 3 400000 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-dec8: $(TOP_BIN)
	$(TOP_BIN) range-dec 3 3 400000 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-dec16: $(TOP_BIN)
	$(TOP_BIN) range-dec 4 3 400000 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-dec32: $(TOP_BIN)
	$(TOP_BIN) range-dec 5 3 400000 +verilator+rand+reset+2 +verilator+seed+7

# the decimated path with the linewidth at the ratio to the symbol rate of the acceptance conditions
test-top-range-dec16-narrow: $(TOP_BIN)
	$(TOP_BIN) range-dec 4 3 400000 24000 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-dec32-narrow: $(TOP_BIN)
	$(TOP_BIN) range-dec 5 3 400000 7200 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-dec64-narrow: $(TOP_BIN)
	$(TOP_BIN) range-dec 6 3 1200000 3375 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-slip-fast: $(TOP_BIN)
	$(TOP_BIN) range-slip 50 5 90000 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-slip-slow: $(TOP_BIN)
	$(TOP_BIN) range-slip -50 5 90000 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-retune: $(TOP_BIN)
	$(TOP_BIN) range-retune 9 +verilator+rand+reset+2 +verilator+seed+7

# frame length lengthened and shortened at flushes inside a frame's leftover, pilots off and at 64
test-top-range-retune-len: $(TOP_BIN)
	$(TOP_BIN) range-retune-len 9 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-stamps-d1: $(TOP_BIN)
	$(TOP_BIN) range-stamps 0 3 200000 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-stamps-d64: $(TOP_BIN)
	$(TOP_BIN) range-stamps 6 3 400000 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-wrap: $(TOP_BIN)
	$(TOP_BIN) range-wrap 13 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-doppler: $(TOP_BIN)
	$(TOP_BIN) range-doppler 17 600 900 +verilator+rand+reset+2 +verilator+seed+7

test-top-range-acquire: $(TOP_BIN)
	$(TOP_BIN) range-acquire 21 0 8 +verilator+rand+reset+2 +verilator+seed+7

# outside CI, listed in doc/verification.rst
range-long: $(TOP_BIN)
	status=0; for target in $(RANGE_LONG); do $(MAKE) --no-print-directory $$target || status=1; done; exit $$status

# frame-arrival stamps at D = 1 and D = 64
TOP_TESTS += test-top-stamp-d1 test-top-stamp-d64 test-top-stamp-d64-narrow
.PHONY: test-top-stamp-d1 test-top-stamp-d64 test-top-stamp-d64-narrow
test-top-stamp-d1: $(TOP_BIN)
	$(TOP_BIN) stamp 0 9 6 +verilator+rand+reset+2 +verilator+seed+7

test-top-stamp-d64: $(TOP_BIN)
	$(TOP_BIN) stamp 6 9 6 +verilator+rand+reset+2 +verilator+seed+7

# the linewidth at the ratio to the symbol rate of the acceptance conditions, as in the range -narrow targets
test-top-stamp-d64-narrow: $(TOP_BIN)
	$(TOP_BIN) stamp 6 9 6 3375 +verilator+rand+reset+2 +verilator+seed+7

# tunable shadows under frame lock against the frame starts
TOP_TESTS += test-top-tunables
.PHONY: test-top-tunables
test-top-tunables: $(TOP_BIN)
	$(TOP_BIN) tunables 3 +verilator+rand+reset+2 +verilator+seed+7

# outside CI: the nsy_eq input and output SNR of test-top-chain-cma and the NumPy receiver on
# the same converter codes. The test verdict is not the result here, so its exit status is
# ignored, and the script fails on a dump that did not reach the end of the first acquisition.
.PHONY: eq-stage-snr
eq-stage-snr: $(TOP_BIN)
	mkdir -p $(BUILD)/eq-stage
	rm -f $(BUILD)/eq-stage/chain-cma.*
	-NSY_CHAIN_DUMP=$(BUILD)/eq-stage/chain-cma $(TOP_BIN) chain-cma 11 $(TOP_RUN_ARGS) > $(BUILD)/eq-stage/chain-cma.log
	python3 dv/scripts/nsy_eq_stage_snr.py $(BUILD)/eq-stage/chain-cma --float
