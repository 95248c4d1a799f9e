# FORMAL PROOFS OF THE TFM ENGINE
# Each proof is one task of an .sby file in formal/tfm, named <file>-<task>. A proof passes
# only when SymbiYosys exits with 0, so a failed property, a time-out, an error and an
# undecided induction all fail.
FORMAL_DIR    := $(BUILD_DIR)/formal
FORMAL_PROOFS := npa_tfm_accum-pix16 npa_tfm_accum-pix32 npa_tfm_accum-pix16_reach \
                 npa_tfm_regs-axil npa_tfm_regs-axil_reach \
                 npa_tfm_out-beats1 npa_tfm_out-beats3 npa_tfm_out-beats3_reach npa_tfm_out-beats3_close \
                 npa_tfm_out-beats3_whole
FORMAL_LIMIT  ?= 1200
FORMAL_INPUTS := $(wildcard formal/tfm/*.sv formal/tfm/*.sby formal/*.sv) \
                 $(wildcard $(shell grep -v '^+' $(RTL_F))) rtl/npa_pkg.sv

FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))

.PHONY: formal

$(FORMAL_DIR):
	mkdir -p $@

# The kind of proof and its depth come from the configuration that SymbiYosys writes for
# the task. A failed result is dated back so that the next call runs that proof again.
$(FORMAL_DIR)/%.result: $(FORMAL_INPUTS) | $(FORMAL_DIR)
	@file=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	work=$(FORMAL_DIR)/$*; \
	if timeout $(FORMAL_LIMIT) sby -f -d $$work formal/tfm/$$file.sby $$task > $(FORMAL_DIR)/$*.log 2>&1; then \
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
