UNIT_SOL_PARTS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
UNIT_SOL_PARTS_ROOT := $(abspath $(UNIT_SOL_PARTS_DIR)/../../..)
UNIT_SOL_PARTS_BUILD ?= $(UNIT_SOL_PARTS_ROOT)/build/unit-sol-parts
UNIT_SOL_PARTS_BEATS ?= 60000

UNIT_SOL_PARTS_RTL := \
	$(UNIT_SOL_PARTS_ROOT)/rtl/bdl_pkg.sv \
	$(UNIT_SOL_PARTS_ROOT)/rtl/bdl_solver_pkg.sv \
	$(UNIT_SOL_PARTS_ROOT)/rtl/bdl_solver_taps_pkg.sv \
	$(UNIT_SOL_PARTS_ROOT)/rtl/bdl_stats_sol_csa.sv \
	$(UNIT_SOL_PARTS_ROOT)/rtl/bdl_stats_sol_history.sv \
	$(UNIT_SOL_PARTS_ROOT)/rtl/bdl_stats_sol_class.sv \
	$(UNIT_SOL_PARTS_ROOT)/rtl/bdl_stats_sol_parts.sv \
	$(UNIT_SOL_PARTS_ROOT)/dv/checkers/bdl_stats_sol_parts_chk.sv

UNIT_SOL_PARTS_SRC := $(UNIT_SOL_PARTS_DIR)tb_sol_parts.cpp

UNIT_SOL_PARTS_VFLAGS := --cc --exe --build -j 2 --assert -Wno-SYNCASYNCNET \
	--x-initial unique --x-assign unique \
	--top-module bdl_stats_sol_parts --Mdir $(UNIT_SOL_PARTS_BUILD) -o Vtb_sol_parts \
	-CFLAGS "-O2 -std=c++17 -I$(UNIT_SOL_PARTS_ROOT)/dv/model"

UNIT_SOL_PARTS_RUN := $(UNIT_SOL_PARTS_BUILD)/Vtb_sol_parts +verilator+rand+reset+2

.PHONY: unit-sol-parts

$(UNIT_SOL_PARTS_BUILD)/Vtb_sol_parts: $(UNIT_SOL_PARTS_RTL) $(UNIT_SOL_PARTS_SRC) \
		$(UNIT_SOL_PARTS_ROOT)/dv/model/model_solver_taps.h
	verilator $(UNIT_SOL_PARTS_VFLAGS) $(UNIT_SOL_PARTS_RTL) $(abspath $(UNIT_SOL_PARTS_SRC))

# Seed 1 runs a continuous stream, seeds 2 and 3 drop the input valid at
# random. The last two runs give the reference a known fault and must fail.
unit-sol-parts: $(UNIT_SOL_PARTS_BUILD)/Vtb_sol_parts
	$(UNIT_SOL_PARTS_RUN) +verilator+seed+1 +seed=1 +beats=$(UNIT_SOL_PARTS_BEATS)
	$(UNIT_SOL_PARTS_RUN) +verilator+seed+2 +seed=2 +beats=$(UNIT_SOL_PARTS_BEATS) +gaps=10
	$(UNIT_SOL_PARTS_RUN) +verilator+seed+3 +seed=3 +beats=$(UNIT_SOL_PARTS_BEATS) +gaps=40
	$(UNIT_SOL_PARTS_RUN) +verilator+seed+4 +seed=4 +beats=4000 +fault=1 +expect_mismatch=1
	$(UNIT_SOL_PARTS_RUN) +verilator+seed+5 +seed=5 +beats=4000 +fault=2 +expect_mismatch=1
