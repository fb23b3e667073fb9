# SETTINGS
FLOW_HOME ?= /opt/orfs/flow
SYN_DIR ?= build/syn
SYN_CORES ?= 3
SYN_UNIT ?= bdl_top
SYN_VARIANTS ?= corrector trim_only
SYN_FILELIST ?=

# Top-level parameters of each variant, for make synth and every layout of
# that variant. Units without the parameter ignore it.
SYN_PARAMS_corrector ?= TRIM_ONLY 0
SYN_PARAMS_trim_only ?= TRIM_ONLY 1

# LAYOUT UNITS
# bdl_front, bdl_skewfir and bdl_stats are laid out as one lane module each,
# the solver statistics as their lane modules and the solver of bdl_loop as
# its engines, moments and vector modules. Their shared control is timed with
# the whole unit by make synth. Units of the same RTL and parameters in both
# variants are laid out once, as variant both. A layout named unit.form is
# that unit with the parameters SYN_PARAMS_unit.form.
SYN_PNR_VARIANTS ?= both corrector trim_only
SYN_PNR_UNITS_both ?= bdl_reset_sync bdl_egress bdl_front_lane bdl_timebase \
	bdl_stats_lane bdl_stats_sol_correct bdl_stats_sol_diff_lane.33 \
	bdl_stats_sol_class.y bdl_stats_sol_class.d bdl_stats_sol_history.y \
	bdl_stats_sol_history.d bdl_stats_sol_lane bdl_loop_solver_engines \
	bdl_loop_solver_moments bdl_loop_solver_vector
SYN_PNR_UNITS_corrector ?= bdl_skewfir_lane bdl_snap bdl_regs
SYN_PNR_UNITS_trim_only ?= bdl_stats_sol_diff_lane.15 bdl_snap bdl_regs

# The 33-tap regressor of the statistics path in both variants, and the
# 15-tap differentiator of the skew filter, which trim-only forms in its
# statistics front. Class sums and histories are laid out for
# residue 0 (13 taps, the largest class) of y and of d.
SYN_PARAMS_bdl_stats_sol_diff_lane.33 ?= HALF 16 TAP bdl_solver_taps_pkg::SOL_DIFF_TAP
SYN_PARAMS_bdl_stats_sol_diff_lane.15 ?= HALF 7
SYN_PARAMS_bdl_stats_sol_class.y ?= RESIDUE 0 TAPS 13 OPERAND_W 15 SUM_W 22
SYN_PARAMS_bdl_stats_sol_class.d ?= RESIDUE 0 TAPS 13 OPERAND_W 17 SUM_W 24
SYN_PARAMS_bdl_stats_sol_history.y ?= WIDTH 15 SPAN 201 ARRIVAL_BASE 176
SYN_PARAMS_bdl_stats_sol_history.d ?= WIDTH 17 SPAN 201 ARRIVAL_BASE 176
SYN_PARAMS_bdl_loop_solver_engines ?= TRANSFORM_AT 100 TEST_AT 3

# Past 40,000 cells with no smaller layout unit yet, so make pnr fails on them
SYN_PNR_MISSING ?= corrector/bdl_trim trim_only/bdl_trim both/bdl_stats_sol_moment \
	both/bdl_loop_solver_steps corrector/bdl_loop trim_only/bdl_loop

syn_filelist = $(abspath $(or $(SYN_FILELIST),rtl/bdl_$(if $(filter both,$(1)),corrector,$(1)).f))

# FLOW STEPS
# Arguments are the work folder, unit, variant, flow target and parameters.
define syn_orfs
	rm -rf $(SYN_DIR)/$(1)
	mkdir -p $(SYN_DIR)/$(1)
	cd $(SYN_DIR)/$(1) && TMPDIR=/tmp $(MAKE) --no-print-directory \
		-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		NUM_CORES=$(SYN_CORES) BDL_UNIT=$(2) BDL_VARIANT=$(3) \
		BDL_FILELIST=$(call syn_filelist,$(3)) BDL_PARAMS="$(strip $(5))" $(4) > flow.log 2>&1 \
		|| { tail -n 40 flow.log; echo "$(1): $(4) failed, see $(SYN_DIR)/$(1)/flow.log"; false; }

endef

# Arguments are the work folder, unit, variant, report (synth or route) and
# parameters.
define syn_report
	cd $(SYN_DIR)/$(1) && $(MAKE) --no-print-directory \
		-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		NUM_CORES=$(SYN_CORES) BDL_UNIT=$(2) BDL_VARIANT=$(3) \
		BDL_FILELIST=$(call syn_filelist,$(3)) BDL_PARAMS="$(strip $(5))" BDL_REPORT=$(4) \
		BDL_SUMMARY=$(abspath $(SYN_DIR))/$(1)/summary.txt \
		RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=bdl_$(4) run > report.log 2>&1 \
		|| { tail -n 20 report.log; echo "$(1): $(4) report failed"; false; }

endef

# TARGETS
.PHONY: synth pnr

synth:
	rm -f $(SYN_DIR)/summary.txt
	$(foreach variant,$(SYN_VARIANTS),\
		$(call syn_orfs,$(SYN_UNIT)_$(variant),$(SYN_UNIT),$(variant),synth,$(SYN_PARAMS_$(variant)))\
		$(call syn_report,$(SYN_UNIT)_$(variant),$(SYN_UNIT),$(variant),synth,$(SYN_PARAMS_$(variant))))
	for variant in $(SYN_VARIANTS); do \
		cat $(SYN_DIR)/$(SYN_UNIT)_$$variant/summary.txt; echo; \
	done > $(SYN_DIR)/summary.txt
	@cat $(SYN_DIR)/summary.txt

# A layout is variant/unit or variant/unit.form.
syn_layouts = $(foreach variant,$(SYN_PNR_VARIANTS),$(addprefix $(variant)/,$(SYN_PNR_UNITS_$(variant))))
syn_dir = pnr_$(subst /,_,$(1))
syn_variant = $(firstword $(subst /, ,$(1)))
syn_unit = $(firstword $(subst ., ,$(lastword $(subst /, ,$(1)))))
syn_params = $(SYN_PARAMS_$(call syn_variant,$(1))) $(SYN_PARAMS_$(lastword $(subst /, ,$(1))))

pnr:
	rm -f $(SYN_DIR)/pnr_summary.txt
	$(foreach layout,$(syn_layouts),\
		$(call syn_orfs,$(call syn_dir,$(layout)),$(call syn_unit,$(layout)),$(call syn_variant,$(layout)),finish,$(call syn_params,$(layout)))\
		$(call syn_report,$(call syn_dir,$(layout)),$(call syn_unit,$(layout)),$(call syn_variant,$(layout)),route,$(call syn_params,$(layout))))
	for layout in $(subst /,_,$(syn_layouts)); do \
		cat $(SYN_DIR)/pnr_$$layout/summary.txt; echo; \
	done > $(SYN_DIR)/pnr_summary.txt
	@cat $(SYN_DIR)/pnr_summary.txt
	@if [ -n "$(strip $(SYN_PNR_MISSING))" ]; then \
		echo "not laid out: $(SYN_PNR_MISSING)"; false; \
	fi
