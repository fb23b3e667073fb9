# Badalona-TIADC build, lint and test entry points.

RTL_CORRECTOR_F := rtl/bdl_corrector.f
RTL_TRIM_ONLY_F := rtl/bdl_trim_only.f
VARIANT_FILES := $(RTL_CORRECTOR_F) $(RTL_TRIM_ONLY_F)
BUILD := build
export TMPDIR := /tmp

.PHONY: all ci lint lint-verilator lint-slang elab unit

all: ci

ci: lint elab test coverage unit formal mutants-ci

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@for f in $(VARIANT_FILES); do \
	  echo "verilator -Wall $$f"; \
	  verilator --lint-only -Wall --top-module bdl_top rtl/verilator.vlt -F $$f || exit 1; \
	done

lint-slang:
	@for f in $(VARIANT_FILES); do \
	  echo "slang $$f"; \
	  slang --top bdl_top --error-limit 50 -Werror -F $$f || exit 1; \
	done

# ELABORATION
# Latches, logic loops, undriven and multiply driven nets fail the build, and
# so does any cell other than a flop driving the DTC port, the APB response or
# irq.
elab:
	@mkdir -p $(BUILD)/elab
	@for f in $(VARIANT_FILES); do \
	  name=$$(basename $$f .f); \
	  echo "yosys elab $$f"; \
	  yosys -q -l $(BUILD)/elab/$$name.log -p "read_slang --top bdl_top -F $$f; \
	    hierarchy -check -top bdl_top; proc; flatten; opt_clean; \
	    check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    opt_clean -purge; \
	    select -assert-none o:dtc_update o:dtc_code %u %ci1 t:* %i t:*dff* %d; \
	    select -assert-count 2 o:dtc_update o:dtc_code %u %ci1 t:*dff* %i; \
	    select -assert-none o:prdata o:pready %u o:pslverr %u o:irq %u %ci1 t:* %i t:*dff* %d; \
	    select -assert-count 4 o:prdata o:pready %u o:pslverr %u o:irq %u %ci1 t:*dff* %i" || exit 1; \
	done

-include dv/dv.mk
-include dv/model/model.mk
-include $(wildcard dv/unit/*/unit.mk)
-include syn/syn.mk
-include syn/gate.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk

# UNIT TESTBENCHES
unit: unit-stats unit-loop unit-timebase unit-skewfir unit-sol-front unit-sol-parts \
	unit-loop-solver unit-solver
