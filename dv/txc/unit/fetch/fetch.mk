# TRANSMIT LAW FETCH AND LAW MEMORY
# Both simulators run the build's NCH, NWAVE and NLAW and the two ends of their ranges.
# A configuration lists NCH, NWAVE, NLAW and the seed.
TXC_FETCH_DIR     := dv/txc/unit/fetch
TXC_FETCH_F       := $(TXC_FETCH_DIR)/fetch.f
TXC_FETCH_TOP     := tb_txc_fetch
TXC_FETCH_DEPS    := $(TXC_FETCH_F) $(filter-out +%,$(shell cat $(TXC_FETCH_F)))
TXC_FETCH_BUILD   := $(BUILD_DIR)/unit/txc_fetch
TXC_FETCH_CONFIGS := build small large
TXC_FETCH_build   := $(NCH) $(NWAVE) $(NLAW) 1
TXC_FETCH_small   := 16 2 32 2
TXC_FETCH_large   := 128 16 256 3
TXC_FETCH_SIMS    ?= sim verilator
TXC_FETCH_TIME    ?= 600

# $(call TXC_FETCH_PARAMS,config) and $(call TXC_FETCH_SEED,config)
TXC_FETCH_PARAMS = NCH=$(word 1,$(TXC_FETCH_$(1))) NWAVE=$(word 2,$(TXC_FETCH_$(1))) \
  NLAW=$(word 3,$(TXC_FETCH_$(1)))
TXC_FETCH_SEED = $(word 4,$(TXC_FETCH_$(1)))

TXC_FETCH_SIM = $(call SIM_RUN,$(TXC_FETCH_F),,$(TXC_FETCH_TOP),$(call TXC_FETCH_SEED,$(1)),\
  $(foreach param,$(call TXC_FETCH_PARAMS,$(1)),$(call SIM_PARAM,$(param))) \
  $(call SIM_RANDOM_INIT,npa_txc_fetch,$(call TXC_FETCH_SEED,$(1))) +seed=$(call TXC_FETCH_SEED,$(1)))

TXC_FETCH_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                      --x-initial unique --x-assign unique
TXC_FETCH_VL_RUN = +seed=$(call TXC_FETCH_SEED,$(1)) +verilator+seed+$(call TXC_FETCH_SEED,$(1)) \
  +verilator+rand+reset+2 +verilator+error+limit+100

TXC_FETCH_RESULTS := $(foreach config,$(TXC_FETCH_CONFIGS),\
  $(addprefix $(TXC_FETCH_BUILD)/$(config)/,$(addsuffix .result,$(TXC_FETCH_SIMS))))

TEST_TARGETS += unit-txc-fetch

.PHONY: unit-txc-fetch txc-fetch-always

txc-fetch-always:

.PRECIOUS: $(TXC_FETCH_BUILD)/%/verilator/V$(TXC_FETCH_TOP)

# A failed build leaves no binary, so the run of that configuration reports FAIL.
$(TXC_FETCH_BUILD)/%/verilator/V$(TXC_FETCH_TOP): $(TXC_FETCH_DEPS)
	@mkdir -p $(@D)
	@rm -f $@
	@verilator $(TXC_FETCH_VL_FLAGS) --top-module $(TXC_FETCH_TOP) \
	  $(addprefix -G,$(call TXC_FETCH_PARAMS,$*)) -f $(TXC_FETCH_F) \
	  -CFLAGS "-std=c++17 -O1" -Mdir $(@D) -j 4 -o V$(TXC_FETCH_TOP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; rm -f $@; }

# A run passes only when it exits with 0 and prints its PASSED line.
$(TXC_FETCH_BUILD)/%/sim.result: $(TXC_FETCH_DEPS) txc-fetch-always
	@mkdir -p $(@D)
	@if timeout $(TXC_FETCH_TIME) $(call TXC_FETCH_SIM,$*) \
	    > $(@D)/sim.log 2>&1 && grep -q "txc fetch: PASSED" $(@D)/sim.log; then \
	  echo "PASS txc fetch simulator $* $(call TXC_FETCH_PARAMS,$*)" > $@; \
	else \
	  echo "FAIL txc fetch simulator $* $(call TXC_FETCH_PARAMS,$*) (log $(@D)/sim.log)" > $@; \
	fi

# Under the raised error limit Verilator goes on past a failed assertion and still exits
# with 0, so a run also fails on any error line in its log.
$(TXC_FETCH_BUILD)/%/verilator.result: $(TXC_FETCH_BUILD)/%/verilator/V$(TXC_FETCH_TOP) txc-fetch-always
	@if [ -x $< ] && timeout $(TXC_FETCH_TIME) $< $(call TXC_FETCH_VL_RUN,$*) \
	    > $(@D)/verilator.log 2>&1 && grep -q "txc fetch: PASSED" $(@D)/verilator.log \
	    && ! grep -q '%Error' $(@D)/verilator.log; then \
	  echo "PASS txc fetch verilator $* $(call TXC_FETCH_PARAMS,$*)" > $@; \
	else \
	  echo "FAIL txc fetch verilator $* $(call TXC_FETCH_PARAMS,$*) (log $(@D)/verilator.log)" > $@; \
	fi

unit-txc-fetch: $(TXC_FETCH_RESULTS)
	@cat $(TXC_FETCH_RESULTS)
	@failed=$$(cat $(TXC_FETCH_RESULTS) | grep -vc '^PASS'); test $$failed -eq 0
