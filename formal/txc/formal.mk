# FORMAL PROOFS OF THE TRANSMIT BEAMFORMER
# Each proof is one task of an .sby file in formal/txc, named <file>-<task>. A proof passes
# only when SymbiYosys exits with 0, so a failed property, a time-out, an error and an
# undecided induction all fail.
FORMAL_DIR    := $(BUILD_DIR)/formal
FORMAL_PROOFS := npa_txc_seq-nch8 npa_txc_seq-nch8_reach \
                 npa_txc_chan-dac8 npa_txc_chan-dac8_reach
FORMAL_LIMIT  ?= 1200
FORMAL_INPUTS := $(wildcard formal/txc/*.sv formal/txc/*.sby) \
                 $(wildcard $(shell grep -v '^+' $(RTL_F)))

FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))

.PHONY: formal

$(FORMAL_DIR):
	mkdir -p $@

# The kind of proof and its depth come from the configuration that SymbiYosys writes for
# the task. A failed result is dated back so that the next call runs that proof again.
$(FORMAL_DIR)/%.result: $(FORMAL_INPUTS) | $(FORMAL_DIR)
	@file=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	work=$(FORMAL_DIR)/$*; \
	if timeout $(FORMAL_LIMIT) sby -f -d $$work formal/txc/$$file.sby $$task > $(FORMAL_DIR)/$*.log 2>&1; then \
	  kind=$$(awk '$$1 == "mode" && $$2 == "prove" {print "full proof"} \
	    $$1 == "depth" {print "bounded to depth " $$2} \
	    $$1 == "expect" {print "counterexample expected and found"}' $$work/config.sby | paste -sd, | sed 's/,/, /g'); \
	  echo "PASS $* ($$kind, $$(awk '{print $$3}' $$work/status) s)" > $@; \
	else \
	  echo "FAIL $* ($$(cat $$work/status 2>/dev/null || echo no status), log $(FORMAL_DIR)/$*.log)" > $@; \
	  touch -d @0 $@; \
	fi

# A failing proof listed in dv/known_issues.tsv is reported but does not fail the target.
formal: $(FORMAL_RESULTS)
	@cat $(FORMAL_RESULTS)
	@passed=$$(cat $(FORMAL_RESULTS) | grep -c '^PASS'); \
	failed=0; known=0; \
	for proof in $$(cat $(FORMAL_RESULTS) | grep -v '^PASS' | awk '{print $$2}'); do \
	  if grep -qE "^formal:$$proof	(all|$(CONFIG))	" dv/known_issues.tsv; then known=$$((known + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "formal: $$known failing proofs are listed known issues"; \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
