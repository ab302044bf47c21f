BUILD ?= build
CXX ?= g++
PYTHON ?= python3

# acceptance runs outside CI, so accept is in neither UNIT_TESTS nor TOP_TESTS
ACCEPT_DIR := $(BUILD)/accept
ACCEPT_CHANNEL := $(ACCEPT_DIR)/nsy_accept_channel
ACCEPT_MODE ?= full
# all, sp-bpsk, dp-qpsk, fade or acquire (acceptance 3, the run of test-top-range-acquire)
ACCEPT_ONLY ?= all
# equalizer tracking of the RTL runs: dd (EQ reset value) or cma (EQ.DD_LMS clear)
ACCEPT_EQ ?= dd

$(ACCEPT_CHANNEL): dv/accept/nsy_accept_channel.cpp dv/env/nsy_tx.cpp dv/env/nsy_channel.cpp dv/env/nsy_tx.h dv/env/nsy_channel.h
	@mkdir -p $(dir $@)
	$(CXX) -std=c++17 -O2 -Wall -Idv/env $(filter %.cpp,$^) -o $@

.PHONY: accept
accept: $(ACCEPT_CHANNEL) $(BUILD)/top/Vnsy_top
	status=0; \
	if [ "$(ACCEPT_ONLY)" != acquire ]; then \
	  $(PYTHON) dv/accept/nsy_accept.py --rtl $(BUILD)/top/Vnsy_top --channel $(ACCEPT_CHANNEL) \
	    --work $(ACCEPT_DIR)/work --mode $(ACCEPT_MODE) --only $(ACCEPT_ONLY) --eq $(ACCEPT_EQ) || status=1; \
	fi; \
	if [ "$(ACCEPT_ONLY)" = all ] || [ "$(ACCEPT_ONLY)" = acquire ]; then \
	  echo "acceptance 3, cold acquisition at every rate point and offset corner, linewidth at the acceptance ratio"; \
	  $(BUILD)/top/Vnsy_top range-acquire 21 0 8 corners +verilator+rand+reset+2 +verilator+seed+7 || status=1; \
	  echo "cold acquisition at 2 x 300 kHz, signs alternating (test-top-range-acquire)"; \
	  $(BUILD)/top/Vnsy_top range-acquire 21 0 8 +verilator+rand+reset+2 +verilator+seed+7 || status=1; \
	fi; \
	exit $$status

# loss budget of acceptance 1, the model chain with one stage at a time in floating point
BUDGET_ONLY ?= all
BUDGET_STAGES ?= none,feedback,ddc,interpolator,equalizer,carrier,llr,late
BUDGET_JOBS ?= 2

.PHONY: accept-budget
accept-budget: $(BUILD)/top/Vnsy_top
	$(PYTHON) dv/accept/nsy_budget.py --rtl $(BUILD)/top/Vnsy_top --only $(BUDGET_ONLY) --stages $(BUDGET_STAGES) \
	  --eq $(ACCEPT_EQ) --jobs $(BUDGET_JOBS)
