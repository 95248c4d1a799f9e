# MUTANTS OF THE TFM ENGINE
# Only the rows of the units listed here run, so a unit's rows join once its own tests pass.
TFM_MUTANT_UNITS ?= npa_axil_slave npa_tfm_regs npa_tfm_seq npa_tfm_capture npa_tfm_dgen npa_tfm_sum \
                    npa_tfm_accum npa_tfm_out
TFM_MUTANT_JOBS  ?= 4

.PHONY: mutants mutants-check
mutants:
	MUTANT_BLOCK=tfm MUTANT_UNITS="$(TFM_MUTANT_UNITS)" MUTANT_JOBS=$(TFM_MUTANT_JOBS) dv/mutants/run.sh

mutants-check:
	MUTANT_BLOCK=tfm dv/mutants/check.sh
