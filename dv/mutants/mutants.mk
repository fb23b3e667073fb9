MUTANTS_JOBS ?= 4
MUTANTS_ARGS ?=

.PHONY: mutants mutants-ci mutants-baseline

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANTS_JOBS) $(MUTANTS_ARGS)

# Every test named in the table, on the unchanged RTL with the mutant build flags
mutants-baseline:
	python3 dv/mutants/run.py --baseline --jobs $(MUTANTS_JOBS)

# Every row, equivalence proofs included, with a longer time-out for a busy machine
mutants-ci:
	python3 dv/mutants/run.py --jobs $(MUTANTS_JOBS) --timeout 1200
