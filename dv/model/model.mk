# Self-test of the transaction model, run from the repository root

MODEL_DIR ?= build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra

MODEL_SRC := $(filter-out dv/model/model_test.cpp,$(wildcard dv/model/*.cpp))
MODEL_HDR := $(wildcard dv/model/*.h)
MODEL_TEST := $(MODEL_DIR)/model_test

$(MODEL_TEST): $(MODEL_SRC) $(MODEL_HDR) dv/model/model_test.cpp dv/model/model.mk
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -DBDL_MODEL_TEST -Idv/model -o $@ $(MODEL_SRC) dv/model/model_test.cpp

.PHONY: model-test
model-test: $(MODEL_TEST)
	$(MODEL_TEST)

# Acquisition runs of the model on the testbench's sub-ADC and DTC models,
# used to choose the reset gears: make model-acquire ACQUIRE_ARGS="trim_only seed=3"
MODEL_ACQUIRE := $(MODEL_DIR)/model_acquire
ACQUIRE_ARGS ?=

$(MODEL_ACQUIRE): $(MODEL_SRC) $(MODEL_HDR) dv/tb/adc.cpp dv/tb/adc.h dv/model/model.mk
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -DBDL_MODEL_ACQUIRE -Idv/model -Idv/tb -o $@ $(MODEL_SRC) dv/tb/adc.cpp

.PHONY: model-acquire
model-acquire: $(MODEL_ACQUIRE)
	$(MODEL_ACQUIRE) $(ACQUIRE_ARGS)

# Residual-skew runs of the model alone on band-limited noise (outside CI)
MODEL_STUDY := $(MODEL_DIR)/oob_study

$(MODEL_STUDY): $(MODEL_SRC) $(MODEL_HDR) dv/tb/adc.cpp dv/tb/adc.h dv/model/model.mk
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -DBDL_MODEL_STUDY -Idv/model -Idv/tb -o $@ $(MODEL_SRC) dv/tb/adc.cpp

.PHONY: model-study
model-study: $(MODEL_STUDY)
	$(MODEL_STUDY) $(MODEL_STUDY_ARGS)
