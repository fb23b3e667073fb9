UNIT_STATS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
UNIT_STATS_ROOT := $(abspath $(UNIT_STATS_DIR)/../../..)
UNIT_STATS_BUILD ?= $(UNIT_STATS_ROOT)/build/unit-stats
UNIT_STATS_SEEDS ?= 1 2 3

UNIT_STATS_RTL := \
	$(UNIT_STATS_ROOT)/rtl/bdl_pkg.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_solver_pkg.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_solver_taps_pkg.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_skewfir_csa.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_acc.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_lane.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_correct.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_diff_lane.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_diff.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_front.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_csa.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_history.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_class.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_parts.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_acc.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_lane.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_moment.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_sums.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats.sv \
	$(UNIT_STATS_ROOT)/dv/checkers/bdl_stats_chk.sv
UNIT_STATS_SRC := $(UNIT_STATS_DIR)tb_stats.cpp $(UNIT_STATS_DIR)stats_model.h \
	$(UNIT_STATS_DIR)sol_model.h $(UNIT_STATS_DIR)sol_chain.h

# The checker reads rst_n through disable iff, which Verilator counts as a
# synchronous use of an asynchronous reset.
UNIT_STATS_VFLAGS := --cc --exe --build -j 2 --assert -O3 \
	-Wno-SYNCASYNCNET \
	--x-initial unique --x-assign unique \
	--top-module bdl_stats --Mdir $(UNIT_STATS_BUILD) -o Vtb_stats \
	-CFLAGS "-O2 -std=c++17"

UNIT_STATS_TRIM_VFLAGS = $(subst $(UNIT_STATS_BUILD),$(UNIT_STATS_BUILD)/trim_only,$(UNIT_STATS_VFLAGS)) \
	-GTRIM_ONLY=1

# Solver sums driven with lane parts directly, so that full-scale parts
# saturate within a few hundred thousand beats
UNIT_STATS_SUMS_RTL := \
	$(UNIT_STATS_ROOT)/rtl/bdl_pkg.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_solver_pkg.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_acc.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_lane.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_moment.sv \
	$(UNIT_STATS_ROOT)/rtl/bdl_stats_sol_sums.sv

UNIT_STATS_SUMS_VFLAGS := --cc --exe --build -j 2 --assert -O3 \
	-Wno-SYNCASYNCNET \
	--x-initial unique --x-assign unique \
	--top-module bdl_stats_sol_sums --Mdir $(UNIT_STATS_BUILD)/sums -o Vtb_sol_sums \
	-CFLAGS "-O2 -std=c++17"

.PHONY: unit-stats unit-stats-sat unit-stats-sums

$(UNIT_STATS_BUILD)/sums/Vtb_sol_sums: $(UNIT_STATS_SUMS_RTL) $(UNIT_STATS_DIR)tb_sol_sums.cpp $(UNIT_STATS_DIR)sol_model.h
	verilator $(UNIT_STATS_SUMS_VFLAGS) $(UNIT_STATS_SUMS_RTL) $(abspath $(UNIT_STATS_DIR)tb_sol_sums.cpp)

unit-stats-sums: $(UNIT_STATS_BUILD)/sums/Vtb_sol_sums
	@for seed in $(UNIT_STATS_SEEDS); do \
	  $< +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done

$(UNIT_STATS_BUILD)/Vtb_stats: $(UNIT_STATS_RTL) $(UNIT_STATS_SRC)
	verilator $(UNIT_STATS_VFLAGS) $(UNIT_STATS_RTL) $(abspath $(UNIT_STATS_DIR)tb_stats.cpp)

$(UNIT_STATS_BUILD)/trim_only/Vtb_stats: $(UNIT_STATS_RTL) $(UNIT_STATS_SRC)
	verilator $(UNIT_STATS_TRIM_VFLAGS) $(UNIT_STATS_RTL) $(abspath $(UNIT_STATS_DIR)tb_stats.cpp)

unit-stats: $(UNIT_STATS_BUILD)/Vtb_stats $(UNIT_STATS_BUILD)/trim_only/Vtb_stats unit-stats-sums
	@for seed in $(UNIT_STATS_SEEDS); do \
	  $< +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
	$(UNIT_STATS_BUILD)/trim_only/Vtb_stats +verilator+rand+reset+2 +verilator+seed+1 +seed=1 +trim_only=1

# Two windows of about 2^23 beats at full scale, about 75 s
unit-stats-sat: $(UNIT_STATS_BUILD)/Vtb_stats
	$< +verilator+rand+reset+2 +verilator+seed+1 +seed=1 +windows=4 +sat=1
