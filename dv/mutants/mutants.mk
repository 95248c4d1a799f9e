# MUTANTS
.PHONY: mutants
mutants:
	dv/mutants/run.sh
