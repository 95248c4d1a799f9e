# MUTANTS OF THE TFM ENGINE
TFM_MUTANT_JOBS ?= 4

.PHONY: mutants mutants-check
mutants:
	MUTANT_BLOCK=tfm MUTANT_JOBS=$(TFM_MUTANT_JOBS) MUTANT_PROOF_IDS="$(MUTANT_PROOF_IDS)" dv/mutants/run.sh

mutants-check:
	MUTANT_BLOCK=tfm dv/mutants/check.sh
