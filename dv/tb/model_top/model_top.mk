# Testbench on the transaction model alone, with no RTL behind the ports.
# Runs need +compare=0. Build with: make -f Makefile -f dv/tb/model_top/model_top.mk tb-model

TB_MODEL_DIR ?= build/tb-model
TB_MODEL_SRC := $(filter-out dv/tb/model_top/%,$(wildcard dv/tb/*.cpp)) dv/tb/model_top/model_top.cpp \
	$(filter-out dv/model/model_test.cpp,$(wildcard dv/model/*.cpp))
TB_MODEL_HDR := $(wildcard dv/tb/*.h dv/tb/model_top/*.h dv/model/*.h)
TB_MODEL_FLAGS := -O2 -std=c++17 -Idv/tb/model_top -Idv/tb -Idv/model

$(TB_MODEL_DIR)/%/Vbdl_top: $(TB_MODEL_SRC) $(TB_MODEL_HDR) dv/tb/model_top/model_top.mk
	@mkdir -p $(dir $@)
	$(CXX) $(TB_MODEL_FLAGS) -DTB_TRIM_ONLY=$(if $(filter trim_only,$*),1,0) -o $@ $(TB_MODEL_SRC)

.PHONY: tb-model
tb-model: $(TB_MODEL_DIR)/corrector/Vbdl_top $(TB_MODEL_DIR)/trim_only/Vbdl_top
