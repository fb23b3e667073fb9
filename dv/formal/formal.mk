FORMAL_BUILD ?= build/formal
FORMAL_JOBS ?= 2

# One entry per task as <sby file>:<task>, longest first so that the two jobs
# finish together. Task names are unique across files.
FORMAL_TASKS ?= \
	bdl_trim_handover:prove_handover \
	bdl_timebase_commit:prove_full \
	bdl_timebase_commit:prove_small \
	bdl_timebase_commit:cover_small \
	bdl_snap_trigger:snap_prove_corrector \
	bdl_snap_trigger:snap_prove_trim_only \
	bdl_snap_trigger:snap_cover \
	bdl_window_progress:window_prove \
	bdl_window_progress:window_cover

formal_task_names := $(foreach entry,$(FORMAL_TASKS),$(lastword $(subst :, ,$(entry))))
formal_file_of = $(firstword $(subst :, ,$(filter %:$(1),$(FORMAL_TASKS))))

.PHONY: formal formal-run $(addprefix formal-task-,$(formal_task_names))

# Any failed, undecided or broken task fails the target.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) formal-run
	@failed=0; \
	for task in $(formal_task_names); do \
	  status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$task/status 2>/dev/null || echo ERROR); \
	  seconds=$$(cut -d' ' -f3 $(FORMAL_BUILD)/$$task/status 2>/dev/null); \
	  if [ "$$status" = PASS ]; then \
	    echo "PASS $$task ($$seconds s)"; \
	  else \
	    echo "$$status $$task, see $(FORMAL_BUILD)/$$task.log"; failed=1; \
	  fi; \
	done; \
	exit $$failed

formal-run: $(addprefix formal-task-,$(formal_task_names))

# A failing run leaves its status for the summary above
$(addprefix formal-task-,$(formal_task_names)): formal-task-%:
	@rm -f $(FORMAL_BUILD)/$*/status
	@(cd dv/formal && sby -f -d $(abspath $(FORMAL_BUILD))/$* $(call formal_file_of,$*).sby $*) \
	  > $(FORMAL_BUILD)/$*.log 2>&1 || true
