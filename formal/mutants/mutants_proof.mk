# MUTANT EQUIVALENCE PROOFS
# Each surviving mutant is compared with the original unit at every output from a common
# reset. SymbiYosys builds the miter model, ABC proves it by signal correspondence, induction
# and PDR (a miter left without registers goes to a combinational check, where UNSATISFIABLE
# means equal), and a counterexample is replayed by SymbiYosys as a readable trace. A proof with
# an .eqy script in place of the .sby is run by eqy, which splits both copies into matched
# partitions and passes only when every partition is proved. Only a proof passes; a
# counterexample, a time-out or an undecided run fails the target.
# Every miter script reads the design with prep -memx, which drops an array write past the end
# and reads X past it, as the language does. Without it, wreduce narrows the address and such a
# write lands on a real element.
MUTANT_PROOF_DIR         := $(BUILD_DIR)/mutant_proofs
# A proof named like m19_lane3 is a part of the proof of m19 and applies the same row. It runs
# m19_lane.sby with the lane index set to 3. The m19 proof is cut at the lane ports and needs
# one lane proof for each lane index at its NCH of 16.
# The proof of m01 has three parts: m01 for the shadow registers, m01_tcg for the control of the
# TCG stage by k-induction (MUTANT_PROOF_INDUCTION, the induction task of its .sby), and
# m01_gain for the gain path, whose miter assumes the register equalities that m01_tcg proves.
# Its constraints are used by the signal correspondence (MUTANT_PROOF_CONSTRAINED).
# The adder tree is built twice in the summing unit, so m20 is proved at the widths of the beam
# sum and m20_weight at those of the weight sum (11 bits in, 15 out at NCH 16).
M19_LANES                := 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
MUTANT_PROOF_IDS         ?= m01 m01_tcg m01_gain m06 m07 m08 m13 m14 m19 \
                            $(addprefix m19_lane,$(M19_LANES)) m20 m20_weight m25 m27
MUTANT_PROOF_INDUCTION   := m01_tcg
MUTANT_PROOF_CONSTRAINED := m01_gain
MUTANT_PROOF_LIMIT       ?= 300
# The TFM engine's make include points these at its own table and proof folder first.
MUTANT_PROOF_TABLE       ?= dv/mutants/mutants.tsv
MUTANT_PROOF_SOURCES     ?= formal/mutants
MUTANT_PROOF_INPUTS      := $(wildcard $(MUTANT_PROOF_SOURCES)/*) formal/mutants/mutate.sh \
                            formal/mutants/npa_miter_aiger.ys $(MUTANT_PROOF_TABLE) \
                            $(shell grep -v '^+' $(RTL_F)) $(MACRO_MODELS)

MUTANT_PROOF_RESULTS     := $(addprefix $(MUTANT_PROOF_DIR)/,$(addsuffix .result,$(MUTANT_PROOF_IDS)))

.PHONY: mutant-proofs

# The mutated copy is written into the proof folder, never into rtl/. A result other than
# PROVED is dated back so that the next call runs that proof again.
$(MUTANT_PROOF_DIR)/%.result: $(MUTANT_PROOF_INPUTS)
	@dir=$(MUTANT_PROOF_DIR)/$*; \
	rm -rf $$dir; \
	mkdir -p $$dir/mutant; \
	ln -s $(CURDIR)/rtl $$dir/rtl; \
	ln -s $(CURDIR)/syn/macros $$dir/macros; \
	ln -s $(CURDIR)/$(MUTANT_PROOF_SOURCES) $$dir/miter; \
	{ grep '^+' $(RTL_F); grep -v '^+' $(RTL_F); ls syn/macros/*.v | sed 's|^syn/||'; } > $$dir/design.f; \
	case $* in \
	  *_lane[0-9]*) \
	    lane=$(lastword $(subst _lane, ,$*)); \
	    sed "s/-GLANE=0 /-GLANE=$$lane /" \
	        $(MUTANT_PROOF_SOURCES)/$(firstword $(subst _lane, _lane ,$*))_lane.sby > $$dir/$*.sby; \
	    if ! grep -q -- "-GLANE=$$lane " $$dir/$*.sby; then \
	      echo "UNDECIDED $* (no lane index in the proof script)" > $@; \
	      touch -d @0 $@; \
	      exit 0; \
	    fi ;; \
	  *) if [ -f $(MUTANT_PROOF_SOURCES)/$*.sby ]; then cp $(MUTANT_PROOF_SOURCES)/$*.sby $$dir/$*.sby; fi ;; \
	esac; \
	start=$$(date +%s); \
	if ! MUTANT_TABLE=$(MUTANT_PROOF_TABLE) formal/mutants/mutate.sh $(firstword $(subst _, ,$*)) $$dir/mutant > $$dir/mutate.log 2>&1; then \
	  echo "UNDECIDED $* (mutant does not apply, $$dir/mutate.log)" > $@; \
	elif [ -f $(MUTANT_PROOF_SOURCES)/$*.eqy ]; then \
	  if (cd $$dir && timeout $(MUTANT_PROOF_LIMIT) eqy -f -d run $(CURDIR)/$(MUTANT_PROOF_SOURCES)/$*.eqy > eqy.log 2>&1) \
	      && grep -q 'DONE (PASS' $$dir/eqy.log; then \
	    echo "PROVED $* (every partition, $$(( $$(date +%s) - start )) s)" > $@; \
	  else \
	    echo "UNDECIDED $* (a partition unproved in $(MUTANT_PROOF_LIMIT) s, a difference or a tool error, $$dir/eqy.log)" > $@; \
	  fi; \
	elif [ -n "$(filter $*,$(MUTANT_PROOF_INDUCTION))" ]; then \
	  (cd $$dir && timeout $(MUTANT_PROOF_LIMIT) sby -f -d induction $*.sby induction > induction.log 2>&1); \
	  if grep -q 'DONE (PASS' $$dir/induction.log; then \
	    echo "PROVED $* (k-induction, $$(( $$(date +%s) - start )) s)" > $@; \
	  elif grep -q 'DONE (FAIL' $$dir/induction.log; then \
	    echo "DIFFERS $* (trace $$dir/induction/engine_0/trace.vcd)" > $@; \
	  else \
	    echo "UNDECIDED $* (no answer in $(MUTANT_PROOF_LIMIT) s, induction failed or a tool error, $$dir)" > $@; \
	  fi; \
	elif ! (cd $$dir && timeout $(MUTANT_PROOF_LIMIT) sh -c \
	    'sby -f -d model $*.sby model > model.log 2>&1 && \
	     yosys -q -s $(CURDIR)/formal/mutants/npa_miter_aiger.ys > aiger.log 2>&1 && \
	     yosys-abc -c "read_aiger miter.aig; $(if $(filter $*,$(MUTANT_PROOF_CONSTRAINED)),scorr -c -m; )fold; strash; print_stats; dprove -v -T 200" > prove.log 2>&1'); then \
	  echo "UNDECIDED $* (no answer in $(MUTANT_PROOF_LIMIT) s or a tool error, $$dir)" > $@; \
	elif grep -qE '^(Networks are equivalent|UNSATISFIABLE)' $$dir/prove.log; then \
	  echo "PROVED $* (full proof, $$(( $$(date +%s) - start )) s)" > $@; \
	elif grep -qi 'not equivalent' $$dir/prove.log; then \
	  (cd $$dir && timeout $(MUTANT_PROOF_LIMIT) sby -f -d trace $*.sby trace > trace.log 2>&1); \
	  if [ -f $$dir/trace/engine_0/trace.vcd ]; then \
	    echo "DIFFERS $* (trace $$dir/trace/engine_0/trace.vcd)" > $@; \
	  else \
	    echo "DIFFERS $* (no trace within the trace depth, $$dir/prove.log)" > $@; \
	  fi; \
	else \
	  echo "UNDECIDED $* (no verdict, $$dir/prove.log)" > $@; \
	fi; \
	grep -q '^PROVED' $@ || touch -d @0 $@

# MITER CHECKS
# A check shows that a miter tells a faulty copy from the original. Each pair row:proof of
# MUTANT_PROOF_CHECKS applies the row on top of the proof's own row, to a copy that keeps the
# proof's module and file name, and runs the proof's script and miter unchanged. Two miters
# compare two copies of a unit that the proof's row leaves alone (m01_tcg and m01_gain, m19_lane).
# Their second copy is the module named by NPA_MUTANT, which the check adds to the script with a
# copy that carries the row alone. Rows come from the block's table, or else from
# MUTANT_CHECK_TABLE, our own test bugs for units where no row of the table is killed. A check
# passes only on a counterexample, and a miter script of MUTANT_PROOF_IDS that no check runs
# fails the target.
MUTANT_CHECK_TABLE   ?= dv/mutants/miter_checks.tsv
MUTANT_PROOF_CHECKS  ?= c01:m01 c05:m01_tcg c02:m01_gain c06:m06 c01:m07 c01:m08 m12:m13 m12:m14 m22:m19 \
                        m30:m19_lane0 c03:m20 c03:m20_weight m17:m25 m24:m27
mutant_proof_script   = $(if $(findstring _lane,$(1)),$(firstword $(subst _lane, ,$(1)))_lane,$(1))
mutant_check_script   = $(call mutant_proof_script,$(lastword $(subst :, ,$(1))))
MUTANT_MITER_SCRIPTS := $(sort $(foreach id,$(MUTANT_PROOF_IDS),\
                          $(if $(wildcard $(MUTANT_PROOF_SOURCES)/$(id).eqy),,$(call mutant_proof_script,$(id)))))
MUTANT_CHECK_RUNS    := $(strip $(foreach pair,$(MUTANT_PROOF_CHECKS),\
                          $(if $(filter $(call mutant_check_script,$(pair)),$(MUTANT_MITER_SCRIPTS)),$(pair))))
MUTANT_CHECK_RESULTS := $(patsubst %,$(MUTANT_PROOF_DIR)/check_%.result,$(subst :,_,$(MUTANT_CHECK_RUNS)))
MUTANT_UNCHECKED     := $(filter-out $(foreach pair,$(MUTANT_CHECK_RUNS),$(call mutant_check_script,$(pair))),\
                          $(MUTANT_MITER_SCRIPTS))

$(MUTANT_PROOF_DIR)/check_%.result: $(MUTANT_PROOF_INPUTS) $(MUTANT_CHECK_TABLE)
	@stem=$*; row=$${stem%%_*}; proof=$${stem#*_}; base=$${proof%%_*}; \
	script=$(call mutant_proof_script,$(patsubst $(firstword $(subst _, ,$*))_%,%,$*)); \
	dir=$(MUTANT_PROOF_DIR)/check_$*; \
	missed() { echo "MISSED $$row by $$proof ($$1)" > $@; touch -d @0 $@; exit 0; }; \
	rm -rf $$dir; \
	mkdir -p $$dir/mutant; \
	ln -s $(CURDIR)/rtl $$dir/rtl; \
	ln -s $(CURDIR)/syn/macros $$dir/macros; \
	ln -s $(CURDIR)/$(MUTANT_PROOF_SOURCES) $$dir/miter; \
	{ grep '^+' $(RTL_F); grep -v '^+' $(RTL_F); ls syn/macros/*.v | sed 's|^syn/||'; } > $$dir/design.f; \
	[ -f $(MUTANT_PROOF_SOURCES)/$$script.sby ] || missed "no miter script $$script.sby"; \
	case $$proof in \
	  *_lane[0-9]*) \
	    sed "s/-GLANE=0 /-GLANE=$${proof##*_lane} /" $(MUTANT_PROOF_SOURCES)/$$script.sby > $$dir/$$proof.sby; \
	    grep -q -- "-GLANE=$${proof##*_lane} " $$dir/$$proof.sby || missed "no lane index in the proof script" ;; \
	  *) cp $(MUTANT_PROOF_SOURCES)/$$script.sby $$dir/$$proof.sby ;; \
	esac; \
	table=$(MUTANT_CHECK_TABLE); \
	if cut -f1 $(MUTANT_PROOF_TABLE) | grep -qx $$row; then table=$(MUTANT_PROOF_TABLE); fi; \
	file=$$(awk -F'\t' -v id=$$row '$$1 == id {print $$3}' $$table); \
	[ -n "$$file" ] || missed "no row $$row in $(MUTANT_PROOF_TABLE) or $(MUTANT_CHECK_TABLE)"; \
	unit=$$(basename $$file .sv); \
	if grep -qF " mutant/$${unit}_$$base.sv" $$dir/$$proof.sby; then \
	  MUTANT_TABLE=$(MUTANT_PROOF_TABLE) MUTANT_EXTRA_TABLE=$$table \
	    formal/mutants/mutate.sh $$base $$dir/mutant $$row > $$dir/mutate.log 2>&1 \
	    || missed "the row does not apply on top of $$base, $$dir/mutate.log"; \
	elif grep -qF " $$file " $$dir/$$proof.sby && ! grep -q -- '-DNPA_MUTANT=' $$dir/$$proof.sby; then \
	  MUTANT_TABLE=$$table formal/mutants/mutate.sh $$row $$dir/mutant > $$dir/mutate.log 2>&1 \
	    || missed "the row does not apply, $$dir/mutate.log"; \
	  sed -i "s|^read_slang |read_slang -DNPA_MUTANT=$${unit}_$$row |; s| $$file | $$file mutant/$${unit}_$$row.sv |" \
	    $$dir/$$proof.sby; \
	  grep -qF " mutant/$${unit}_$$row.sv " $$dir/$$proof.sby || missed "the copy is not in the proof script"; \
	else \
	  missed "the proof script reads no copy of $$unit"; \
	fi; \
	if echo " $(MUTANT_PROOF_INDUCTION) " | grep -qF " $$proof "; then \
	  (cd $$dir && timeout $(MUTANT_PROOF_LIMIT) sby -f -d induction $$proof.sby induction > induction.log 2>&1); \
	  grep -q 'DONE (PASS' $$dir/induction.log && missed "proved equal, $$dir/induction.log"; \
	  grep -q 'DONE (FAIL' $$dir/induction.log \
	    || missed "no answer in $(MUTANT_PROOF_LIMIT) s, induction failed or a tool error, $$dir/induction.log"; \
	  log=$$dir/induction.log; \
	else \
	  constrain=; \
	  if echo " $(MUTANT_PROOF_CONSTRAINED) " | grep -qF " $$proof "; then constrain='scorr -c -m; '; fi; \
	  (cd $$dir && timeout $(MUTANT_PROOF_LIMIT) sh -c \
	    "sby -f -d model $$proof.sby model > model.log 2>&1 && \
	     yosys -q -s $(CURDIR)/formal/mutants/npa_miter_aiger.ys > aiger.log 2>&1 && \
	     yosys-abc -c 'read_aiger miter.aig; $${constrain}fold; strash; print_stats; dprove -v -T 200' > prove.log 2>&1") \
	    || missed "no answer in $(MUTANT_PROOF_LIMIT) s or a tool error, $$dir"; \
	  grep -qE '^(Networks are equivalent|UNSATISFIABLE)' $$dir/prove.log && missed "proved equal, $$dir/prove.log"; \
	  grep -qi 'not equivalent' $$dir/prove.log || missed "no verdict, $$dir/prove.log"; \
	  (cd $$dir && timeout $(MUTANT_PROOF_LIMIT) sby -f -d trace $$proof.sby trace > trace.log 2>&1); \
	  log=$$dir/trace.log; \
	fi; \
	cycle=$$(sed -n 's/.*summary: *failed assertion .* step \([0-9][0-9]*\)$$/\1/p' $$log | head -n 1); \
	if [ -z "$$cycle" ] && [ -f $$dir/prove.log ]; then \
	  cycle=$$(sed -n 's/.*was asserted in frame \([0-9][0-9]*\).*/\1/p' $$dir/prove.log | head -n 1); \
	fi; \
	[ -n "$$cycle" ] || missed "a difference without a counterexample cycle, $$dir"; \
	echo "CAUGHT $$row by $$proof (cycle $$cycle)" > $@

mutant-proofs: $(MUTANT_PROOF_RESULTS) $(MUTANT_CHECK_RESULTS)
	@cat $(MUTANT_PROOF_RESULTS) $(MUTANT_CHECK_RESULTS)
	@for script in $(MUTANT_UNCHECKED); do echo "MISSED $$script.sby (no check runs this miter script)"; done
	@passed=$$(cat $(MUTANT_PROOF_RESULTS) | grep -c '^PROVED'); \
	failed=$$(cat $(MUTANT_PROOF_RESULTS) | grep -vc '^PROVED'); \
	caught=$$(for result in $(MUTANT_CHECK_RESULTS); do cat $$result; done | grep -c '^CAUGHT'); \
	missed=$$(for result in $(MUTANT_CHECK_RESULTS); do cat $$result; done | grep -vc '^CAUGHT'); \
	missed=$$(( missed + $(words $(MUTANT_UNCHECKED)) )); \
	echo "mutant proofs: $$passed passed, $$failed failed"; \
	echo "miter checks: $$caught caught, $$missed missed"; \
	test $$failed -eq 0 && test $$missed -eq 0
