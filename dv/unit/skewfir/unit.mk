BUILD ?= build
UNIT_SKEWFIR_DIR := $(BUILD)/unit/skewfir
UNIT_SKEWFIR_JOBS ?= 0
UNIT_SKEWFIR_SRC := rtl/bdl_pkg.sv rtl/bdl_skewfir_csa.sv rtl/bdl_skewfir_lane.sv rtl/bdl_skewfir.sv dv/checkers/bdl_skewfir_chk.sv

.PHONY: unit-skewfir
unit-skewfir: $(UNIT_SKEWFIR_DIR)/Vbdl_skewfir
	$(UNIT_SKEWFIR_DIR)/Vbdl_skewfir +verilator+rand+reset+2 +verilator+seed+7

$(UNIT_SKEWFIR_DIR)/Vbdl_skewfir: $(UNIT_SKEWFIR_SRC) dv/unit/skewfir/skewfir_test.cpp
	@mkdir -p $(UNIT_SKEWFIR_DIR)
	verilator --cc --exe --build -j $(UNIT_SKEWFIR_JOBS) --assert --top-module bdl_skewfir \
	  --x-assign unique --x-initial unique -O2 --Mdir $(UNIT_SKEWFIR_DIR) \
	  -CFLAGS -O1 $(UNIT_SKEWFIR_SRC) dv/unit/skewfir/skewfir_test.cpp
