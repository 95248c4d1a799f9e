# MUTANT EQUIVALENCE PROOFS OF THE TRANSMIT BEAMFORMER
# The rule and the verdicts are those of formal/mutants/mutants_proof.mk, with this table
# and this folder of proof scripts and miters.
MUTANT_PROOF_TABLE   := dv/mutants/txc_mutants.tsv
MUTANT_PROOF_SOURCES := formal/txc/mutants
MUTANT_PROOF_IDS     ?= m03 m06 m07 m20
MUTANT_PROOF_LIMIT   ?= 900

# Pairs of a row and the proof whose miter it checks. m07 is proved by eqy and has no miter.
MUTANT_PROOF_CHECKS  ?= m12:m03 m12:m06 m29:m20

include formal/mutants/mutants_proof.mk
