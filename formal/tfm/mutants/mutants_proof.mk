# MUTANT EQUIVALENCE PROOFS OF THE TFM ENGINE
# The rule and the verdicts are those of formal/mutants/mutants_proof.mk, with this table
# and this folder of proof scripts and miters.
MUTANT_PROOF_TABLE   := dv/mutants/tfm_mutants.tsv
MUTANT_PROOF_SOURCES := formal/tfm/mutants
MUTANT_PROOF_IDS     ?= m06 m18 m19 m20 m21 m24 m26 m28 m29

# Pairs of a row and the proof whose miter it checks
MUTANT_PROOF_CHECKS  ?= m08:m06 m25:m18 m25:m19 m27:m20 m30:m21 m30:m24 m30:m26 c04:m28 m30:m29

include formal/mutants/mutants_proof.mk
