UNIT_LOOP_SOLVER_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
UNIT_LOOP_SOLVER_ROOT := $(abspath $(UNIT_LOOP_SOLVER_DIR)/../../..)
UNIT_LOOP_SOLVER_BUILD ?= $(UNIT_LOOP_SOLVER_ROOT)/build/unit-loop-solver
UNIT_LOOP_SOLVER_SEEDS ?= 1 2 3
UNIT_LOOP_SOLVER_WINDOWS ?= 2000

UNIT_LOOP_SOLVER_RTL := \
	$(UNIT_LOOP_SOLVER_ROOT)/rtl/bdl_pkg.sv \
	$(UNIT_LOOP_SOLVER_ROOT)/rtl/bdl_solver_pkg.sv \
	$(UNIT_LOOP_SOLVER_ROOT)/rtl/bdl_loop_solver_mac.sv \
	$(UNIT_LOOP_SOLVER_ROOT)/rtl/bdl_loop_solver_vector.sv \
	$(UNIT_LOOP_SOLVER_ROOT)/rtl/bdl_loop_solver_moments.sv \
	$(UNIT_LOOP_SOLVER_ROOT)/rtl/bdl_loop_solver_engines.sv \
	$(UNIT_LOOP_SOLVER_ROOT)/rtl/bdl_loop_solver_steps.sv \
	$(UNIT_LOOP_SOLVER_ROOT)/rtl/bdl_loop_solver.sv \
	$(UNIT_LOOP_SOLVER_ROOT)/dv/checkers/bdl_loop_solver_chk.sv \
	$(UNIT_LOOP_SOLVER_ROOT)/dv/unit/loop_solver/tb_loop_solver.sv
UNIT_LOOP_SOLVER_SRC := \
	$(UNIT_LOOP_SOLVER_ROOT)/dv/unit/loop_solver/tb_loop_solver.cpp \
	$(UNIT_LOOP_SOLVER_ROOT)/dv/unit/loop_solver/solver_ref.h

# The checker reads rst_n through disable iff, which Verilator counts as a
# synchronous use of an asynchronous reset.
define unit_loop_solver_build
	@mkdir -p $(1)
	verilator --cc --exe --build -j 2 --assert -O3 -Wno-SYNCASYNCNET \
		--x-initial unique --x-assign unique \
		--top-module tb_loop_solver -GTRIM_ONLY=$(2) --Mdir $(1) -o Vtb_loop_solver \
		-CFLAGS "-O2 -std=c++17 -DUNIT_TRIM_ONLY=$(2) -I$(UNIT_LOOP_SOLVER_ROOT)/dv/unit/loop_solver" \
		$(UNIT_LOOP_SOLVER_RTL) $(firstword $(UNIT_LOOP_SOLVER_SRC))
endef

$(UNIT_LOOP_SOLVER_BUILD)/corrector/Vtb_loop_solver: $(UNIT_LOOP_SOLVER_RTL) $(UNIT_LOOP_SOLVER_SRC)
	$(call unit_loop_solver_build,$(UNIT_LOOP_SOLVER_BUILD)/corrector,0)

$(UNIT_LOOP_SOLVER_BUILD)/trim_only/Vtb_loop_solver: $(UNIT_LOOP_SOLVER_RTL) $(UNIT_LOOP_SOLVER_SRC)
	$(call unit_loop_solver_build,$(UNIT_LOOP_SOLVER_BUILD)/trim_only,1)

.PHONY: unit-loop-solver

unit-loop-solver: $(UNIT_LOOP_SOLVER_BUILD)/corrector/Vtb_loop_solver $(UNIT_LOOP_SOLVER_BUILD)/trim_only/Vtb_loop_solver
	@for seed in $(UNIT_LOOP_SOLVER_SEEDS); do \
	  $(UNIT_LOOP_SOLVER_BUILD)/corrector/Vtb_loop_solver --seed=$$seed \
	    --windows=$(UNIT_LOOP_SOLVER_WINDOWS) +verilator+rand+reset+2 || exit 1; \
	done
	$(UNIT_LOOP_SOLVER_BUILD)/trim_only/Vtb_loop_solver --seed=7 \
	  --windows=$(UNIT_LOOP_SOLVER_WINDOWS) +verilator+rand+reset+2
