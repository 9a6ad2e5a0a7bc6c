# Rotuma-OFA fixed-point model

# Unit fragments include this file as well, so it guards itself
ifndef RTM_MODEL_MK
RTM_MODEL_MK := 1

BUILD ?= build
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra

RTM_MODEL_DIR := dv/model
RTM_MODEL_DP_SRCS := $(RTM_MODEL_DIR)/rtm_dp.cpp $(RTM_MODEL_DIR)/rtm_layout.cpp
RTM_MODEL_SRCS := $(RTM_MODEL_DP_SRCS) $(RTM_MODEL_DIR)/rtm_engine.cpp $(RTM_MODEL_DIR)/rtm_dpi.cpp
RTM_MODEL_HDRS := $(RTM_MODEL_DIR)/rtm_model.h

# Verilator compiles in its own object folder, so the include path is absolute
RTM_MODEL_CFLAGS := -I$(abspath $(RTM_MODEL_DIR))

MODEL_OUT := $(BUILD)/model

UNIT_TESTS += model-test

.PHONY: model model-test

model: $(MODEL_OUT)/rtm_model_run

model-test: $(MODEL_OUT)/rtm_model_test $(MODEL_OUT)/rtm_model_run
	$(MODEL_OUT)/rtm_model_test $(MODEL_OUT) $(MODEL_OUT)/rtm_model_run

$(MODEL_OUT)/rtm_model_run: $(RTM_MODEL_DP_SRCS) $(RTM_MODEL_DIR)/rtm_engine.cpp $(RTM_MODEL_DIR)/rtm_model_run.cpp $(RTM_MODEL_HDRS)
	@mkdir -p $(MODEL_OUT)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(RTM_MODEL_DIR) -o $@ $(RTM_MODEL_DP_SRCS) $(RTM_MODEL_DIR)/rtm_engine.cpp $(RTM_MODEL_DIR)/rtm_model_run.cpp

$(MODEL_OUT)/rtm_model_test: $(RTM_MODEL_SRCS) $(RTM_MODEL_DIR)/rtm_model_test.cpp $(RTM_MODEL_HDRS)
	@mkdir -p $(MODEL_OUT)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(RTM_MODEL_DIR) -o $@ $(RTM_MODEL_SRCS) $(RTM_MODEL_DIR)/rtm_model_test.cpp

endif
