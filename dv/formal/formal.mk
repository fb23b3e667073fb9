FORMAL_BUILD ?= build/formal
FORMAL_TASKS ?= prove_full prove_small cover_small prove_early_start
FORMAL_KNOWN ?= dv/known_failures.txt

.PHONY: formal

# A task listed in the known failures as "<task> formal <reason>" is excused
# when it fails. Any other failed, undecided or broken task fails the target.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@failed=0; \
	for task in $(FORMAL_TASKS); do \
	  (cd dv/formal && sby -f -d $(abspath $(FORMAL_BUILD))/$$task bdl_timebase_commit.sby $$task) \
	    > $(FORMAL_BUILD)/$$task.log 2>&1; \
	  status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$task/status 2>/dev/null || echo ERROR); \
	  seconds=$$(cut -d' ' -f3 $(FORMAL_BUILD)/$$task/status 2>/dev/null); \
	  reason=$$(awk -v task=$$task '$$1 == task && $$2 == "formal" { $$1 = ""; $$2 = ""; sub(/^ +/, ""); print }' \
	    $(FORMAL_KNOWN) 2>/dev/null); \
	  if [ "$$status" = PASS ]; then \
	    echo "PASS $$task ($$seconds s)"; \
	  elif [ -n "$$reason" ]; then \
	    echo "$$status $$task ($$seconds s)  [known failure: $$reason]"; \
	  else \
	    echo "$$status $$task, see $(FORMAL_BUILD)/$$task.log"; failed=1; \
	  fi; \
	done; \
	exit $$failed
