UNIT_SOL_FRONT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
UNIT_SOL_FRONT_ROOT := $(abspath $(UNIT_SOL_FRONT_DIR)/../../..)
UNIT_SOL_FRONT_BUILD ?= $(UNIT_SOL_FRONT_ROOT)/build/unit-sol-front
UNIT_SOL_FRONT_SEEDS ?= 1 2 3
UNIT_SOL_FRONT_CYCLES ?= 60000
UNIT_SOL_FRONT_JOBS ?= 2

UNIT_SOL_FRONT_RTL := \
	$(UNIT_SOL_FRONT_ROOT)/rtl/bdl_pkg.sv \
	$(UNIT_SOL_FRONT_ROOT)/rtl/bdl_solver_pkg.sv \
	$(UNIT_SOL_FRONT_ROOT)/rtl/bdl_skewfir_csa.sv \
	$(UNIT_SOL_FRONT_ROOT)/rtl/bdl_stats_sol_correct.sv \
	$(UNIT_SOL_FRONT_ROOT)/rtl/bdl_stats_sol_diff_lane.sv \
	$(UNIT_SOL_FRONT_ROOT)/rtl/bdl_stats_sol_diff.sv \
	$(UNIT_SOL_FRONT_ROOT)/rtl/bdl_stats_sol_front.sv \
	$(UNIT_SOL_FRONT_ROOT)/dv/checkers/bdl_stats_sol_front_chk.sv
UNIT_SOL_FRONT_SRC := $(UNIT_SOL_FRONT_DIR)sol_front_test.cpp

UNIT_SOL_FRONT_BIN := $(UNIT_SOL_FRONT_BUILD)/corrector/Vtb_sol_front
UNIT_SOL_FRONT_TRIM_BIN := $(UNIT_SOL_FRONT_BUILD)/trim_only/Vtb_sol_front

# Arguments are the build folder and the TRIM_ONLY value. The checker reads
# rst_n through disable iff, which Verilator counts as a synchronous use of an
# asynchronous reset.
define unit_sol_front_build
	@mkdir -p $(1)
	verilator --cc --exe --build -j $(UNIT_SOL_FRONT_JOBS) --assert -O3 -Wno-SYNCASYNCNET \
		--x-initial unique --x-assign unique \
		--top-module bdl_stats_sol_front -GTRIM_ONLY=$(2) --Mdir $(1) -o Vtb_sol_front \
		-CFLAGS "-O2 -std=c++17 -DSOL_FRONT_TRIM_ONLY=$(2)" \
		$(UNIT_SOL_FRONT_RTL) $(abspath $(UNIT_SOL_FRONT_SRC))
endef

$(UNIT_SOL_FRONT_BIN): $(UNIT_SOL_FRONT_RTL) $(UNIT_SOL_FRONT_SRC) $(UNIT_SOL_FRONT_DIR)unit.mk
	$(call unit_sol_front_build,$(UNIT_SOL_FRONT_BUILD)/corrector,0)

$(UNIT_SOL_FRONT_TRIM_BIN): $(UNIT_SOL_FRONT_RTL) $(UNIT_SOL_FRONT_SRC) $(UNIT_SOL_FRONT_DIR)unit.mk
	$(call unit_sol_front_build,$(UNIT_SOL_FRONT_BUILD)/trim_only,1)

.PHONY: unit-sol-front

# Every seed must pass, and every fault planted in the reference must be
# reported as a mismatch: 1 truncates the skew rounding, 2 takes the trim
# coefficient a beat late, 3 moves the last differentiator tap, 4 takes held
# values a cycle early. The last runs break the protocol and must stop on the
# named assertion.
unit-sol-front: $(UNIT_SOL_FRONT_BIN) $(UNIT_SOL_FRONT_TRIM_BIN)
	@for bin in $(UNIT_SOL_FRONT_BIN) $(UNIT_SOL_FRONT_TRIM_BIN); do \
	  for seed in $(UNIT_SOL_FRONT_SEEDS); do \
	    $$bin +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	      +cycles=$(UNIT_SOL_FRONT_CYCLES) || exit 1; \
	  done; \
	done
	@for run in "$(UNIT_SOL_FRONT_BIN) 1" "$(UNIT_SOL_FRONT_BIN) 3" "$(UNIT_SOL_FRONT_BIN) 4" \
	    "$(UNIT_SOL_FRONT_TRIM_BIN) 1" "$(UNIT_SOL_FRONT_TRIM_BIN) 2" "$(UNIT_SOL_FRONT_TRIM_BIN) 3" \
	    "$(UNIT_SOL_FRONT_TRIM_BIN) 4"; do \
	  set -- $$run; \
	  if ! $$1 +verilator+rand+reset+2 +seed=1 +cycles=$(UNIT_SOL_FRONT_CYCLES) +fault=$$2 2>&1 | \
	      grep -q '^FAIL \(beat\|cycle\)'; then \
	    echo "FAIL: fault $$2 in the reference went unnoticed by $$1"; exit 1; \
	  fi; \
	  echo "fault $$2 caught by $$1"; \
	done
	@for run in "+start_gap=4 a_start_spacing" "+write_pending=1 a_write_while_pending"; do \
	  set -- $$run; \
	  if ! $(UNIT_SOL_FRONT_TRIM_BIN) +verilator+rand+reset+2 +seed=1 +cycles=$(UNIT_SOL_FRONT_CYCLES) $$1 \
	      2>&1 | grep -q "Assertion failed.*$$2"; then \
	    echo "FAIL: $$1 did not trip $$2"; exit 1; \
	  fi; \
	  echo "$$1 tripped $$2"; \
	done
