UNIT_SOLVER_DIR ?= build/unit-solver
UNIT_SOLVER_SEEDS ?= 1 2 3
VERILATOR ?= verilator

UNIT_SOLVER_RTL := rtl/bdl_pkg.sv rtl/bdl_solver_pkg.sv $(sort $(wildcard rtl/bdl_loop_solver*.sv)) \
	dv/unit/solver/bdl_loop_solver_tb.sv
UNIT_SOLVER_SRC := dv/unit/solver/solver_tb.cpp
UNIT_SOLVER_HDR := dv/unit/solver/solver_ref.h dv/unit/solver/solver_scene.h
UNIT_SOLVER_BIN := $(UNIT_SOLVER_DIR)/corrector/Vbdl_loop_solver_tb
UNIT_SOLVER_TRIM_BIN := $(UNIT_SOLVER_DIR)/trim_only/Vbdl_loop_solver_tb
UNIT_SOLVER_DEPS := $(UNIT_SOLVER_RTL) $(UNIT_SOLVER_SRC) $(UNIT_SOLVER_HDR) dv/unit/solver/unit.mk

# Arguments are the build folder and the TRIM_ONLY value
define unit_solver_build
	@test -f rtl/bdl_loop_solver.sv || { echo "rtl/bdl_loop_solver.sv is missing"; exit 1; }
	@mkdir -p $(1)
	$(VERILATOR) --cc --exe --build -O2 --assert --top-module bdl_loop_solver_tb -GTRIM_ONLY=$(2) \
		--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j 2 \
		--Mdir $(1) -CFLAGS "-O2 -std=c++17 -DSOLVER_RTL -DUNIT_TRIM_ONLY=$(2)" \
		$(UNIT_SOLVER_RTL) $(abspath $(UNIT_SOLVER_SRC))
endef

$(UNIT_SOLVER_BIN): $(UNIT_SOLVER_DEPS)
	$(call unit_solver_build,$(UNIT_SOLVER_DIR)/corrector,0)

$(UNIT_SOLVER_TRIM_BIN): $(UNIT_SOLVER_DEPS)
	$(call unit_solver_build,$(UNIT_SOLVER_DIR)/trim_only,1)

# The scenarios on the reference alone, which checks the testbench itself
$(UNIT_SOLVER_DIR)/reference: $(UNIT_SOLVER_SRC) $(UNIT_SOLVER_HDR) dv/unit/solver/unit.mk
	@mkdir -p $(UNIT_SOLVER_DIR)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -o $@ $(UNIT_SOLVER_SRC)

.PHONY: unit-solver unit-solver-reference

unit-solver: $(UNIT_SOLVER_BIN) $(UNIT_SOLVER_TRIM_BIN)
	@for seed in $(UNIT_SOLVER_SEEDS); do \
	  $(UNIT_SOLVER_BIN) +seed=$$seed +verilator+rand+reset+2 || exit 1; \
	done
	$(UNIT_SOLVER_TRIM_BIN) +seed=1 +verilator+rand+reset+2

unit-solver-reference: $(UNIT_SOLVER_DIR)/reference
	$< +seed=1
