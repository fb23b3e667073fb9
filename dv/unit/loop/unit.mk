UNIT_LOOP_DIR ?= build/unit/loop
UNIT_LOOP_PHASES ?= 12
VERILATOR ?= verilator

UNIT_LOOP_RTL := rtl/bdl_pkg.sv rtl/bdl_loop_seq.sv rtl/bdl_loop_square.sv \
	rtl/bdl_loop_eval.sv rtl/bdl_loop_skew.sv rtl/bdl_loop_integrator.sv rtl/bdl_loop.sv dv/checkers/bdl_loop_chk.sv
UNIT_LOOP_SRC := dv/unit/loop/loop_tb.cpp
UNIT_LOOP_BIN := $(UNIT_LOOP_DIR)/Vbdl_loop

$(UNIT_LOOP_BIN): $(UNIT_LOOP_RTL) $(UNIT_LOOP_SRC) dv/unit/loop/unit.mk
	@mkdir -p $(UNIT_LOOP_DIR)
	$(VERILATOR) --cc --exe --build -O2 --assert --top-module bdl_loop \
		--x-assign unique --x-initial unique \
		--Mdir $(UNIT_LOOP_DIR) -CFLAGS "-O2 -std=c++17" \
		$(UNIT_LOOP_RTL) $(abspath $(UNIT_LOOP_SRC))

.PHONY: unit-loop

unit-loop: $(UNIT_LOOP_BIN)
	$(UNIT_LOOP_BIN) $(UNIT_LOOP_PHASES) +verilator+rand+reset+2
