# FORMAL PROOFS
# Each proof is one task of an .sby file, named <file>-<task>. A proof passes only when
# SymbiYosys exits with 0, which covers a failed property, a time-out, an error and an
# undecided induction as failures.
FORMAL_DIR    := $(BUILD_DIR)/formal
FORMAL_PROOFS := npa_fifo-flop2 npa_fifo-flop3 npa_fifo-ram4 npa_fifo-ram5 \
                 npa_top-axil npa_top-stream npa_top-stream_reach npa_top-shot npa_top-shot_reach \
                 npa_post-beam1_frame npa_post-beam1_account npa_post-beam2_frame \
                 npa_post-beam2_account npa_post-beam1_reach npa_post-beam1_trunc npa_post-beam1_lost \
                 npa_gate-beam1 npa_gate-beam2 npa_gate-beam1_reach npa_gate-beam2_reach \
                 npa_gate-beam1_abort npa_post_commit-beam1 npa_post_commit-beam2 \
                 npa_post_commit-beam1_reach
FORMAL_LIMIT  ?= 1200
FORMAL_INPUTS := $(wildcard formal/*.sv formal/*.sby) $(shell cat $(RTL_F) | grep -v '^+') \
                 $(MACRO_MODELS)

FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))

.PHONY: formal

$(FORMAL_DIR):
	mkdir -p $@

# The kind of proof and its depth come from the configuration that SymbiYosys writes
# for the task, so the line states what was proved. A failed result is dated back so that
# the next call runs that proof again.
$(FORMAL_DIR)/%.result: $(FORMAL_INPUTS) | $(FORMAL_DIR)
	@file=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	work=$(FORMAL_DIR)/$*; \
	if timeout $(FORMAL_LIMIT) sby -f -d $$work formal/$$file.sby $$task > $(FORMAL_DIR)/$*.log 2>&1; then \
	  kind=$$(awk '$$1 == "mode" && $$2 == "prove" {print "full proof"} \
	    $$1 == "depth" {print "bounded to depth " $$2} \
	    $$1 == "expect" {print "counterexample expected and found"}' $$work/config.sby | paste -sd, | sed 's/,/, /g'); \
	  echo "PASS $* ($$kind, $$(awk '{print $$3}' $$work/status) s)" > $@; \
	else \
	  echo "FAIL $* ($$(cat $$work/status 2>/dev/null || echo no status), log $(FORMAL_DIR)/$*.log)" > $@; \
	  touch -d @0 $@; \
	fi

formal: $(FORMAL_RESULTS)
	@cat $(FORMAL_RESULTS)
	@passed=$$(grep -c '^PASS' $(FORMAL_RESULTS) | awk -F: '{sum += $$NF} END {print sum}'); \
	failed=$$(grep -vc '^PASS' $(FORMAL_RESULTS) | awk -F: '{sum += $$NF} END {print sum}'); \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
