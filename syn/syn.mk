# SETTINGS
FLOW_HOME ?= /opt/orfs/flow
SYN_DIR ?= build/syn
SYN_CORES ?= 3
SYN_UNIT ?= bdl_top
SYN_VARIANTS ?= corrector trim_only
SYN_FILELIST ?=

# bdl_front, bdl_skewfir and bdl_stats are laid out as one lane module each,
# which keeps every layout well below 40,000 cells. The solver statistics are
# laid out as their lane modules (front correction, differentiator lane, G
# class, history and sums lane) and the solver of bdl_loop as its engines,
# moments and vector modules. Their shared control is timed with the whole
# unit by make synth.
SYN_PNR_UNITS ?= bdl_reset_sync bdl_timebase bdl_front_lane bdl_skewfir_lane bdl_egress \
	bdl_stats_lane bdl_stats_sol_correct bdl_stats_sol_diff_lane bdl_stats_sol_class \
	bdl_stats_sol_history bdl_stats_sol_lane bdl_loop_solver_engines bdl_loop_solver_moments \
	bdl_loop_solver_vector bdl_trim bdl_regs bdl_snap

# Past 40,000 cells with no smaller layout unit yet, so make pnr fails on them
SYN_PNR_MISSING ?= bdl_stats_sol_moment bdl_loop_solver_steps bdl_loop

syn_filelist = $(abspath $(or $(SYN_FILELIST),rtl/bdl_$(1).f))

# FLOW STEPS
# Arguments are the work folder, unit, variant and flow target.
define syn_orfs
	rm -rf $(SYN_DIR)/$(1)
	mkdir -p $(SYN_DIR)/$(1)
	cd $(SYN_DIR)/$(1) && TMPDIR=/tmp $(MAKE) --no-print-directory \
		-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		NUM_CORES=$(SYN_CORES) BDL_UNIT=$(2) BDL_VARIANT=$(3) \
		BDL_FILELIST=$(call syn_filelist,$(3)) $(4) > flow.log 2>&1 \
		|| { tail -n 40 flow.log; echo "$(1): $(4) failed, see $(SYN_DIR)/$(1)/flow.log"; false; }

endef

# Arguments are the work folder, unit, variant and report (synth or route).
define syn_report
	cd $(SYN_DIR)/$(1) && $(MAKE) --no-print-directory \
		-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		NUM_CORES=$(SYN_CORES) BDL_UNIT=$(2) BDL_VARIANT=$(3) \
		BDL_FILELIST=$(call syn_filelist,$(3)) BDL_REPORT=$(4) \
		BDL_SUMMARY=$(abspath $(SYN_DIR))/$(1)/summary.txt \
		RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=bdl_$(4) run > report.log 2>&1 \
		|| { tail -n 20 report.log; echo "$(1): $(4) report failed"; false; }

endef

# TARGETS
.PHONY: synth pnr

synth:
	rm -f $(SYN_DIR)/summary.txt
	$(foreach variant,$(SYN_VARIANTS),\
		$(call syn_orfs,$(SYN_UNIT)_$(variant),$(SYN_UNIT),$(variant),synth)\
		$(call syn_report,$(SYN_UNIT)_$(variant),$(SYN_UNIT),$(variant),synth))
	for variant in $(SYN_VARIANTS); do \
		cat $(SYN_DIR)/$(SYN_UNIT)_$$variant/summary.txt; echo; \
	done > $(SYN_DIR)/summary.txt
	@cat $(SYN_DIR)/summary.txt

pnr:
	rm -f $(SYN_DIR)/pnr_summary.txt
	$(foreach unit,$(SYN_PNR_UNITS),\
		$(call syn_orfs,pnr_$(unit),$(unit),corrector,finish)\
		$(call syn_report,pnr_$(unit),$(unit),corrector,route))
	for unit in $(SYN_PNR_UNITS); do \
		cat $(SYN_DIR)/pnr_$$unit/summary.txt; echo; \
	done > $(SYN_DIR)/pnr_summary.txt
	@cat $(SYN_DIR)/pnr_summary.txt
	@if [ -n "$(strip $(SYN_PNR_MISSING))" ]; then \
		echo "not laid out: $(SYN_PNR_MISSING)"; false; \
	fi
