MUTANTS_JOBS ?= 4
MUTANTS_ARGS ?=

.PHONY: mutants mutants-baseline

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANTS_JOBS) $(MUTANTS_ARGS)

# Every test named in the table, on the unchanged RTL with the mutant build flags
mutants-baseline:
	python3 dv/mutants/run.py --baseline --jobs $(MUTANTS_JOBS)
