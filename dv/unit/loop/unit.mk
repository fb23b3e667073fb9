UNIT_LOOP_DIR ?= build/unit/loop
UNIT_LOOP_PHASES ?= 12
VERILATOR ?= verilator

UNIT_LOOP_SOLVER_FILES ?= $(sort $(wildcard rtl/bdl_loop_solver*.sv)) \
	$(wildcard dv/checkers/bdl_loop_solver_chk.sv)
UNIT_LOOP_RTL := rtl/bdl_pkg.sv rtl/bdl_solver_pkg.sv rtl/bdl_loop_seq.sv rtl/bdl_loop_square.sv \
	rtl/bdl_loop_eval.sv rtl/bdl_loop_skew.sv rtl/bdl_loop_integrator.sv $(UNIT_LOOP_SOLVER_FILES) \
	rtl/bdl_loop.sv dv/checkers/bdl_loop_chk.sv
UNIT_LOOP_SRC := dv/unit/loop/loop_tb.cpp
UNIT_LOOP_BIN := $(UNIT_LOOP_DIR)/Vbdl_loop
UNIT_LOOP_TRIM_BIN := $(UNIT_LOOP_DIR)_trim_only/Vbdl_loop

# Arguments are the build folder and the TRIM_ONLY value. The testbench reads
# the solver's inputs inside the loop, so every signal stays visible. The
# solver's checker reads rst_n through disable iff, which Verilator counts as
# a synchronous use of an asynchronous reset.
define unit_loop_build
	@mkdir -p $(1)
	$(VERILATOR) --cc --exe --build -O2 --assert -Wno-SYNCASYNCNET --public-flat-rw --top-module bdl_loop -GTRIM_ONLY=$(2) \
		--x-assign unique --x-initial unique \
		--Mdir $(1) -CFLAGS "-O2 -std=c++17 -DUNIT_TRIM_ONLY=$(2)" \
		$(UNIT_LOOP_RTL) $(abspath $(UNIT_LOOP_SRC))
endef

$(UNIT_LOOP_BIN): $(UNIT_LOOP_RTL) $(UNIT_LOOP_SRC) dv/unit/loop/unit.mk
	$(call unit_loop_build,$(UNIT_LOOP_DIR),0)

$(UNIT_LOOP_TRIM_BIN): $(UNIT_LOOP_RTL) $(UNIT_LOOP_SRC) dv/unit/loop/unit.mk
	$(call unit_loop_build,$(UNIT_LOOP_DIR)_trim_only,1)

.PHONY: unit-loop

unit-loop: $(UNIT_LOOP_BIN) $(UNIT_LOOP_TRIM_BIN)
	$(UNIT_LOOP_BIN) $(UNIT_LOOP_PHASES) +verilator+rand+reset+2
	$(UNIT_LOOP_TRIM_BIN) $(UNIT_LOOP_PHASES) +verilator+rand+reset+2
