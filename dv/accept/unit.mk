BUILD ?= build
CXX ?= g++
PYTHON ?= python3

# acceptance runs outside CI, so accept is in neither UNIT_TESTS nor TOP_TESTS
ACCEPT_DIR := $(BUILD)/accept
ACCEPT_CHANNEL := $(ACCEPT_DIR)/nsy_accept_channel
ACCEPT_MODE ?= full
# all, sp-bpsk, dp-qpsk or fade
ACCEPT_ONLY ?= all
# equalizer tracking of the RTL runs: cma (EQ reset value) or dd (EQ.DD_LMS set)
ACCEPT_EQ ?= cma

$(ACCEPT_CHANNEL): dv/accept/nsy_accept_channel.cpp dv/env/nsy_tx.cpp dv/env/nsy_channel.cpp dv/env/nsy_tx.h dv/env/nsy_channel.h
	@mkdir -p $(dir $@)
	$(CXX) -std=c++17 -O2 -Wall -Idv/env $(filter %.cpp,$^) -o $@

.PHONY: accept
accept: $(ACCEPT_CHANNEL) $(BUILD)/top/Vnsy_top
	$(PYTHON) dv/accept/nsy_accept.py --rtl $(BUILD)/top/Vnsy_top --channel $(ACCEPT_CHANNEL) \
	  --work $(ACCEPT_DIR)/work --mode $(ACCEPT_MODE) --only $(ACCEPT_ONLY) --eq $(ACCEPT_EQ)
