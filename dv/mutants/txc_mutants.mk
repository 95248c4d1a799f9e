# MUTANTS OF THE TRANSMIT BEAMFORMER
# Each row runs at NCH 16, NLAW 32, WAVE_DEPTH 256, NWAVE 2 and CLK_PER_SAMPLE 2 in the
# simulator. TXC_MUTANT_TESTS names the tests of a row in place of the drawn one, several
# joined by +, or unit-txc-chan for the channel unit testbench.
TXC_MUTANT_JOBS  ?= 4
TXC_MUTANT_TESTS := m01=t_txc_errors m02=t_txc_errors m03=t_txc_regs \
                    m04=t_txc_random m05=t_txc_law_readback m06=t_txc_regs \
                    m07=t_txc_single m08=t_txc_law_readback m09=t_txc_regs+t_txc_abort_quiet \
                    m10=t_txc_overrun m11=t_txc_bank_skip m12=t_txc_random \
                    m13=t_txc_regs m14=t_txc_errors m15=t_txc_random \
                    m16=t_txc_overshoot m17=t_txc_random m18=t_txc_law_in_use \
                    m19=t_txc_random m20=t_txc_random m21=t_txc_abort_play \
                    m22=t_txc_random m23=t_txc_abort_play m24=unit-txc-chan \
                    m25=t_txc_random m26=t_txc_random m27=t_txc_law_readback \
                    m28=t_txc_random m29=t_txc_random m30=t_txc_random

.PHONY: mutants mutants-check sim-elab

mutants:
	MUTANT_BLOCK=txc MUTANT_JOBS=$(TXC_MUTANT_JOBS) MUTANT_TESTS="$(TXC_MUTANT_TESTS)" \
	  MUTANT_PROOF_IDS="$(MUTANT_PROOF_IDS)" dv/mutants/run.sh

mutants-check:
	MUTANT_BLOCK=txc dv/mutants/check.sh

# Compile only, for the mutant runs: a mutant that does not compile is no kill.
sim-elab: $(TB_F)
	$(call SIM_ELAB,$(TB_F),$(TB_TOP),$(foreach name,$(TOP_PARAM_NAMES),$(call SIM_PARAM,$(name)=$($(name)))))
