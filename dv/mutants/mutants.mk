# MUTANTS
.PHONY: mutants mutants-check
mutants:
	MUTANT_PROOF_IDS="$(MUTANT_PROOF_IDS)" dv/mutants/run.sh

mutants-check:
	dv/mutants/check.sh
