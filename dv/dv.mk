# Verilator testbench, one binary per variant

RTL_CORRECTOR_F ?= rtl/bdl_corrector.f
RTL_TRIM_ONLY_F ?= rtl/bdl_trim_only.f

TB_DIR ?= build/tb
TB_JOBS ?= $(shell nproc)
# Extra runner options, for example --only passthrough
TB_RUN_ARGS ?=
VERILATOR ?= verilator
PYTHON ?= python3

TB_SRC := $(wildcard dv/tb/*.cpp) dv/coverage/coverage_write.cpp
TB_HDR := $(wildcard dv/tb/*.h)
DV_MODEL_SRC ?= $(filter-out dv/model/model_test.cpp,$(wildcard dv/model/*.cpp))
DV_MODEL_HDR := $(wildcard dv/model/*.h)
DV_CHECKERS := $(wildcard dv/checkers/*.sv)
TB_VLT := $(wildcard rtl/verilator.vlt)

tb_rtl_files = $(addprefix $(dir $(1)),$(filter %.sv %.v %.svh,$(shell cat $(1) 2>/dev/null)))

# A checker or cover module named after a unit binds only where that unit is built
tb_unit_of = $(patsubst %_cov.sv,%.sv,$(patsubst %_chk.sv,%.sv,$(notdir $(1))))
tb_checkers = $(foreach c,$(DV_CHECKERS),$(if $(filter $(call tb_unit_of,$(c)),\
	$(notdir $(call tb_rtl_files,$(1)))),$(c),$(if $(filter %_chk.sv %_cov.sv,$(c)),,$(c))))

# Line, branch and cover-statement coverage is on in the suite build, and every
# run writes coverage.dat into its own output folder. The mutant runs override
# TB_VFLAGS and so build without it.
TB_COVERAGE_VFLAGS := --coverage-line --coverage-user $(CURDIR)/dv/coverage/coverage.vlt

TB_VFLAGS := --cc --exe --build -O3 --assert $(TB_COVERAGE_VFLAGS) --output-split 4000 --output-split-cfuncs 4000 \
	--x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	--top-module bdl_top --prefix Vbdl_top \
	-j $(TB_JOBS) --build-jobs $(TB_JOBS) \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1"

TB_CFLAGS := -O2 -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model

TB_CORRECTOR := $(TB_DIR)/corrector/Vbdl_top
TB_TRIM_ONLY := $(TB_DIR)/trim_only/Vbdl_top

TB_COMMON_DEPS := $(TB_SRC) $(TB_HDR) $(DV_MODEL_SRC) $(DV_MODEL_HDR) $(DV_CHECKERS) dv/dv.mk \
	dv/coverage/coverage.vlt

$(TB_CORRECTOR): $(RTL_CORRECTOR_F) $(call tb_rtl_files,$(RTL_CORRECTOR_F)) $(TB_COMMON_DEPS)
	@mkdir -p $(TB_DIR)/corrector
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(TB_DIR)/corrector \
		-CFLAGS "$(TB_CFLAGS) -DTB_TRIM_ONLY=0" \
		$(TB_VLT) -F $(RTL_CORRECTOR_F) $(call tb_checkers,$(RTL_CORRECTOR_F)) \
		$(abspath $(TB_SRC) $(DV_MODEL_SRC))

$(TB_TRIM_ONLY): $(RTL_TRIM_ONLY_F) $(call tb_rtl_files,$(RTL_TRIM_ONLY_F)) $(TB_COMMON_DEPS)
	@mkdir -p $(TB_DIR)/trim_only
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(TB_DIR)/trim_only -GTRIM_ONLY=1 \
		-CFLAGS "$(TB_CFLAGS) -DTB_TRIM_ONLY=1" \
		$(TB_VLT) -F $(RTL_TRIM_ONLY_F) $(call tb_checkers,$(RTL_TRIM_ONLY_F)) \
		$(abspath $(TB_SRC) $(DV_MODEL_SRC))

TB_RUN := $(PYTHON) dv/scripts/run_tests.py --corrector $(TB_CORRECTOR) \
	--trim-only $(TB_TRIM_ONLY) --known dv/known_failures.txt \
	--out $(TB_DIR)/out --jobs $(TB_JOBS) $(TB_RUN_ARGS)

.PHONY: sim test test-long

# Both variants at once, each with its own compile jobs
sim:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j2 $(TB_CORRECTOR) $(TB_TRIM_ONLY)

test: sim
	$(TB_RUN) --suite ci dv/tb/suite.txt

test-long: sim
	$(TB_RUN) --suite long dv/tb/suite.txt

# COVERAGE
# Reports on the data that the last make test wrote, and fails when a run of
# the suite has no data or data older than its testbench.
COVERAGE_DIR ?= build/coverage

.PHONY: coverage

coverage:
	$(PYTHON) dv/scripts/coverage.py dv/tb/suite.txt --suite ci --out $(TB_DIR)/out \
		--corrector $(TB_CORRECTOR) --trim-only $(TB_TRIM_ONLY) \
		--variants $(RTL_CORRECTOR_F) $(RTL_TRIM_ONLY_F) \
		--exclusions dv/coverage/exclusions.txt --known dv/known_failures.txt \
		--report $(COVERAGE_DIR)
