# MUTANT EQUIVALENCE PROOFS OF THE TRANSMIT BEAMFORMER
# Each surviving row is compared with the original unit by the equivalence checker eqy, which
# splits both copies into matched partitions and proves each by induction. Only a proof of
# every partition passes; a difference, a time-out or a tool error fails the target.
TXC_PROOF_DIR     := $(BUILD_DIR)/mutant_proofs
TXC_PROOF_IDS     ?= m07
TXC_PROOF_LIMIT   ?= 900
TXC_PROOF_INPUTS  := $(wildcard formal/txc/mutants/*.eqy) formal/mutants/mutate.sh \
                     dv/mutants/txc_mutants.tsv $(shell grep -v '^+' $(RTL_F)) $(MACRO_MODELS)
TXC_PROOF_RESULTS := $(addprefix $(TXC_PROOF_DIR)/,$(addsuffix .result,$(TXC_PROOF_IDS)))

.PHONY: mutant-proofs

# The mutated copy is written into the proof folder, never into rtl/. A failed result is dated
# back so that the next call runs that proof again.
$(TXC_PROOF_DIR)/%.result: $(TXC_PROOF_INPUTS)
	@dir=$(TXC_PROOF_DIR)/$*; \
	rm -rf $$dir; \
	mkdir -p $$dir/mutant; \
	ln -s $(CURDIR)/rtl $$dir/rtl; \
	ln -s $(CURDIR)/syn/macros $$dir/macros; \
	start=$$(date +%s); \
	if ! MUTANT_TABLE=dv/mutants/txc_mutants.tsv formal/mutants/mutate.sh $* $$dir/mutant > $$dir/mutate.log 2>&1; then \
	  echo "UNDECIDED $* (mutant does not apply, $$dir/mutate.log)" > $@; \
	  touch -d @0 $@; \
	elif (cd $$dir && timeout $(TXC_PROOF_LIMIT) eqy -f -d run $(CURDIR)/formal/txc/mutants/$*.eqy > eqy.log 2>&1) \
	    && grep -q 'DONE (PASS' $$dir/eqy.log; then \
	  echo "PROVED $* (every partition, $$(( $$(date +%s) - start )) s)" > $@; \
	else \
	  echo "FAILED $* (difference, time-out or tool error, $$dir/eqy.log)" > $@; \
	  touch -d @0 $@; \
	fi

mutant-proofs: $(TXC_PROOF_RESULTS)
	@cat $(TXC_PROOF_RESULTS)
	@failed=$$(grep -vc '^PROVED' $(TXC_PROOF_RESULTS) | awk -F: '{sum += $$NF} END {print sum}'); \
	echo "mutant proofs: $$failed failed"; \
	test $$failed -eq 0
