BUILD ?= build
CXX ?= g++

ENV_DIR := dv/env
ENV_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
ENV_LIB_SRCS := $(ENV_DIR)/nsy_tx.cpp $(ENV_DIR)/nsy_channel.cpp
ENV_SELFTEST := $(BUILD)/env/nsy_env_selftest

.PHONY: test-env
test-env: $(ENV_SELFTEST)
	$(ENV_SELFTEST)

$(ENV_SELFTEST): $(ENV_LIB_SRCS) $(ENV_DIR)/tests/nsy_env_selftest.cpp $(ENV_DIR)/nsy_tx.h $(ENV_DIR)/nsy_channel.h
	@mkdir -p $(dir $@)
	$(CXX) $(ENV_CXXFLAGS) -I$(ENV_DIR) $(filter %.cpp,$^) -o $@

UNIT_TESTS += test-env
