UNIT_TIMEBASE_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
UNIT_TIMEBASE_ROOT := $(abspath $(UNIT_TIMEBASE_DIR)/../../..)
UNIT_TIMEBASE_BUILD ?= $(UNIT_TIMEBASE_ROOT)/build/unit-timebase
UNIT_TIMEBASE_SEEDS ?= 1 2 3 4
UNIT_TIMEBASE_CYCLES ?= 400000

UNIT_TIMEBASE_RTL := \
	$(UNIT_TIMEBASE_ROOT)/rtl/bdl_pkg.sv \
	$(UNIT_TIMEBASE_ROOT)/rtl/bdl_timebase.sv \
	$(UNIT_TIMEBASE_ROOT)/dv/checkers/bdl_timebase_chk.sv

# The checker reads rst_n through disable iff, which Verilator counts as a
# synchronous use of an asynchronous reset.
UNIT_TIMEBASE_VFLAGS := --cc --exe --build -j 0 --assert -O3 \
	-Wno-fatal -Wno-SYNCASYNCNET \
	--x-initial unique --x-assign unique \
	--top-module bdl_timebase --Mdir $(UNIT_TIMEBASE_BUILD) -o Vtb_timebase \
	-CFLAGS "-O2 -std=c++17"

.PHONY: unit-timebase

$(UNIT_TIMEBASE_BUILD)/Vtb_timebase: $(UNIT_TIMEBASE_RTL) $(UNIT_TIMEBASE_DIR)timebase_test.cpp
	verilator $(UNIT_TIMEBASE_VFLAGS) $(UNIT_TIMEBASE_RTL) $(abspath $(UNIT_TIMEBASE_DIR)timebase_test.cpp)

# A second build narrows the low part of the split counters to 12 bits, so
# that carries and borrows between the parts happen within a short run.
$(UNIT_TIMEBASE_BUILD)/narrow/Vtb_timebase: $(UNIT_TIMEBASE_RTL) $(UNIT_TIMEBASE_DIR)timebase_test.cpp
	verilator $(UNIT_TIMEBASE_VFLAGS) -GLOW_W=12 --Mdir $(UNIT_TIMEBASE_BUILD)/narrow \
		$(UNIT_TIMEBASE_RTL) $(abspath $(UNIT_TIMEBASE_DIR)timebase_test.cpp)

unit-timebase: $(UNIT_TIMEBASE_BUILD)/Vtb_timebase $(UNIT_TIMEBASE_BUILD)/narrow/Vtb_timebase
	@for seed in $(UNIT_TIMEBASE_SEEDS); do \
	  for bench in $^; do \
	    $$bench +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +seed=$$seed +cycles=$(UNIT_TIMEBASE_CYCLES) || exit 1; \
	  done; \
	done
