include $(dir $(lastword $(MAKEFILE_LIST)))../../Makefile.inc

BEATS_DIR := $(MODEL_TEST_DIR)/beats

.PHONY: cmp-beats
UNIT_TESTS += cmp-beats

cmp-beats:
	@mkdir -p $(BUILD)/cmp-beats
	$(VERILATOR) $(MODEL_VFLAGS) --top-module nsy_beats_probe --Mdir $(abspath $(BUILD))/cmp-beats \
	  -CFLAGS "$(MODEL_CFLAGS)" -o cmp_beats \
	  $(MODEL_RTL_DIR)/nsy_pkg.sv $(BEATS_DIR)/nsy_beats_probe.sv $(BEATS_DIR)/nsy_beats_tb.cpp \
	  > $(BUILD)/cmp-beats/build.log 2>&1 || \
	  { tail -40 $(BUILD)/cmp-beats/build.log; echo "FAIL beats: build failed"; echo "0 passed, 1 failed"; exit 1; }
	$(abspath $(BUILD))/cmp-beats/cmp_beats $(RANDOM_INIT_ARGS)
