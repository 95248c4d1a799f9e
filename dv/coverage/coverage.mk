# LINE, BRANCH AND COVER POINT COVERAGE
# The top-level testbench is built again with coverage counters and runs every
# test of TB_TESTS on its own seed. Only passing tests are merged. The counters
# make the model larger, so it is split into small C++ files that compile in
# parallel, which cuts the build by about a third.
COV_BUILD      := $(BUILD_DIR)/coverage
COV_VL_DIR     := $(COV_BUILD)/verilator
COV_VL_BIN     := $(COV_VL_DIR)/V$(TB_TOP)
COV_VL_FLAGS   := $(TB_VL_FLAGS) --coverage-line --coverage-user \
                  --output-split 3000 --output-split-cfuncs 500
COV_RUN        := $(COV_BUILD)/run
COV_RESULTS     = $(addprefix $(COV_RUN)/,$(addsuffix .result,$(COV_TESTS)))
COV_MERGED     := $(COV_BUILD)/merged.dat
COV_EXCLUSIONS ?= dv/coverage/exclusions.txt
COV_SUMMARIZE  := dv/coverage/summarize.py
COV_MINIMUM    := 90

# The TFM engine's make include sets these to its own testbench's names first.
COV_C_SOURCES   ?= $(TB_MODEL_SOURCES)
COV_C_HEADERS   ?= $(TB_MODEL_HEADERS)
COV_RTL_SOURCES ?= $(TB_RTL_SOURCES)
COV_CFLAGS      ?= -I$(CURDIR)/model -std=c++17
COV_JOBS        ?= $(NPROC)
COV_TESTS       ?= $(TB_TESTS)

.PHONY: coverage coverage-build coverage-always

coverage-always:

# A failed build stops the target, unlike the test build, because no figure can
# follow it. The stamp is taken before the sources are read, so that the summary
# can refuse sources that changed under a build.
$(COV_VL_BIN): $(TB_F) $(TB_SOURCES) $(TB_INCLUDES) $(COV_C_SOURCES) $(COV_C_HEADERS) \
               $(COV_RTL_SOURCES) dv/coverage/coverage.mk
	@mkdir -p $(COV_VL_DIR)
	@rm -f $@
	@touch $(COV_VL_DIR)/build.stamp
	@verilator $(COV_VL_FLAGS) --top-module $(TB_TOP) $(TOP_PARAMS) -f $(TB_F) $(COV_C_SOURCES) \
	  -CFLAGS "$(COV_CFLAGS)" -Mdir $(COV_VL_DIR) -j $(COV_JOBS) -o V$(TB_TOP) \
	  > $(COV_VL_DIR)/build.log 2>&1 || { tail -n 30 $(COV_VL_DIR)/build.log; rm -f $@; exit 1; }

coverage-build: $(COV_VL_BIN)

# A run that fails leaves no data behind, so that it cannot add to the figures. A failed
# assertion does not stop the run under the raised error limit, so an error line in the log
# fails it too.
$(COV_RUN)/%.result: $(COV_VL_BIN) coverage-always
	@mkdir -p $(@D)
	@rm -f $(@D)/$*.dat
	@if timeout $(TB_TIME_LIMIT) $(COV_VL_BIN) $(call TB_VL_RUN,$*) +verilator+coverage+file+$(@D)/$*.dat \
	    > $(@D)/$*.log 2>&1 && grep -q "PASS $* seed" $(@D)/$*.log && ! grep -q '%Error' $(@D)/$*.log \
	    && [ -s $(@D)/$*.dat ]; then \
	  echo "PASS $*" > $@; \
	else \
	  rm -f $(@D)/$*.dat; \
	  echo "FAIL $* (log $(@D)/$*.log)" > $@; \
	fi

# SHARED RUNS
# With TB_VL_COVERAGE=1 the Verilator tests of make test are these runs, so that a
# call of make test and make coverage builds and runs the testbench in Verilator
# once. The counters do not change what a test checks. Only the beamformer's
# testbench honours it, because the TFM engine's throughput test is too slow
# with the counters.
ifeq ($(BLOCK)$(TB_VL_COVERAGE),beamformer1)
$(TB_BUILD)/verilator/%.result: $(COV_RUN)/%.result
	@mkdir -p $(@D)
	@sed 's/^\(PASS\|FAIL\) /\1 verilator /' $< > $@
endif

coverage: $(COV_RESULTS)
	@cat $(COV_RESULTS)
	@data="$$(sed -n 's|^PASS \(.*\)$$|$(COV_RUN)/\1.dat|p' $(COV_RESULTS))"; \
	if [ -z "$$data" ]; then echo "coverage: no test passed" >&2; exit 1; fi; \
	rm -f $(COV_MERGED); \
	verilator_coverage --write $(COV_MERGED) $$data > $(COV_BUILD)/merge.log 2>&1 \
	  || { cat $(COV_BUILD)/merge.log; exit 1; }
	@rm -rf $(COV_BUILD)/annotated
	@verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-all --annotate-points \
	  --annotate-min 1 $(COV_MERGED) > $(COV_BUILD)/annotate.log 2>&1 \
	  || { cat $(COV_BUILD)/annotate.log; exit 1; }
	@python3 $(COV_SUMMARIZE) --data $(COV_MERGED) --exclusions $(COV_EXCLUSIONS) \
	  --files $(COV_RTL_SOURCES) --results $(COV_RESULTS) --minimum $(COV_MINIMUM) \
	  --built $(COV_VL_DIR)/build.stamp --output $(COV_BUILD)/summary.txt
	@echo "annotated sources in $(COV_BUILD)/annotated"
