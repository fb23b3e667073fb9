# Self-test of the transaction model, run from the repository root

MODEL_DIR ?= build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra

MODEL_SRC := $(filter-out dv/model/model_test.cpp dv/model/oob_study.cpp,$(wildcard dv/model/*.cpp))
MODEL_HDR := $(wildcard dv/model/*.h)
MODEL_TEST := $(MODEL_DIR)/model_test

$(MODEL_TEST): $(MODEL_SRC) $(MODEL_HDR) dv/model/model_test.cpp dv/model/model.mk
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -DBDL_MODEL_TEST -Idv/model -o $@ $(MODEL_SRC) dv/model/model_test.cpp

.PHONY: model-test
model-test: $(MODEL_TEST)
	$(MODEL_TEST)

# Residual-skew runs of the model alone on band-limited noise (outside CI)
MODEL_STUDY := $(MODEL_DIR)/oob_study

$(MODEL_STUDY): $(MODEL_SRC) $(MODEL_HDR) dv/model/oob_study.cpp dv/tb/adc.cpp dv/tb/adc.h dv/model/model.mk
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -Idv/model -Idv/tb -o $@ $(MODEL_SRC) dv/model/oob_study.cpp dv/tb/adc.cpp

.PHONY: model-study
model-study: $(MODEL_STUDY)
	$(MODEL_STUDY) $(MODEL_STUDY_ARGS)
