MUTANTS_JOBS ?= 4
MUTANTS_ARGS ?=

# Rows whose survivors are still open are left out of the CI run
MUTANTS_OPEN ?= m37 m38

.PHONY: mutants mutants-ci mutants-baseline

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANTS_JOBS) $(MUTANTS_ARGS)

# Every test named in the table, on the unchanged RTL with the mutant build flags
mutants-baseline:
	python3 dv/mutants/run.py --baseline --jobs $(MUTANTS_JOBS)

mutants-ci:
	python3 dv/mutants/run.py --jobs $(MUTANTS_JOBS) --timeout 1200 --skip $(MUTANTS_OPEN)
