# MUTANTS
.PHONY: mutants mutants-check
mutants:
	dv/mutants/run.sh

mutants-check:
	dv/mutants/check.sh
