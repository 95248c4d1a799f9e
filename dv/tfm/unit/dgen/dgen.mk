# TFM DELAY GENERATOR
# A configuration lists NCH, ASCAN_DEPTH, the suite and the seed.
TFM_DGEN_DIR     := dv/tfm/unit/dgen
TFM_DGEN_F       := $(TFM_DGEN_DIR)/dgen.f
TFM_DGEN_TOP     := tb_tfm_dgen
TFM_DGEN_SOURCES := $(TFM_DGEN_DIR)/tfm_dgen_ref.cpp
TFM_DGEN_DEPS    := $(TFM_DGEN_F) $(filter-out +%,$(shell cat $(TFM_DGEN_F))) $(TFM_DGEN_SOURCES)
TFM_DGEN_BUILD   := $(BUILD_DIR)/unit/tfm_dgen
TFM_DGEN_CONFIGS := small default
TFM_DGEN_small   := 16 512 small 3
TFM_DGEN_default := $(NCH) $(ASCAN_DEPTH) default 5
TFM_DGEN_SIMS    ?= sim verilator
TFM_DGEN_TIME    ?= 900

# $(call TFM_DGEN_PARAMS,config), $(call TFM_DGEN_SUITE,config), $(call TFM_DGEN_SEED,config)
TFM_DGEN_PARAMS = NCH=$(word 1,$(TFM_DGEN_$(1))) ASCAN_DEPTH=$(word 2,$(TFM_DGEN_$(1)))
TFM_DGEN_SUITE = $(word 3,$(TFM_DGEN_$(1)))
TFM_DGEN_SEED = $(word 4,$(TFM_DGEN_$(1)))

# Binaries are kept by their parameters, so that builds with the same ones share them.
# $(call TFM_DGEN_VL_BIN,config) and $(call TFM_DGEN_KEY_PARAMS,key of the binary's folder)
TFM_DGEN_SHARED     := build/unit-shared/tfm_dgen
TFM_DGEN_VL_BIN      = $(TFM_DGEN_SHARED)/$(word 1,$(TFM_DGEN_$(1)))_$(word 2,$(TFM_DGEN_$(1)))/V$(TFM_DGEN_TOP)
TFM_DGEN_KEY_PARAMS  = $(join NCH= ASCAN_DEPTH=,$(subst _, ,$(1)))
TFM_DGEN_ARGS = +seed=$(call TFM_DGEN_SEED,$(1)) +suite=$(call TFM_DGEN_SUITE,$(1))

TFM_DGEN_SIM = $(call SIM_RUN,$(TFM_DGEN_F),$(TFM_DGEN_SOURCES),$(TFM_DGEN_TOP),\
  $(call TFM_DGEN_SEED,$(1)),\
  $(foreach param,$(call TFM_DGEN_PARAMS,$(1)),$(call SIM_PARAM,$(param))) \
  $(call SIM_RANDOM_INIT,npa_tfm_dgen,$(call TFM_DGEN_SEED,$(1))) $(call TFM_DGEN_ARGS,$(1)))

TFM_DGEN_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                     --x-initial unique --x-assign unique
TFM_DGEN_VL_RUN = $(call TFM_DGEN_ARGS,$(1)) +verilator+seed+$(call TFM_DGEN_SEED,$(1)) \
  +verilator+rand+reset+2 +verilator+error+limit+100

TFM_DGEN_RESULTS := $(foreach config,$(TFM_DGEN_CONFIGS),\
  $(addprefix $(TFM_DGEN_BUILD)/$(config)/,$(addsuffix .result,$(TFM_DGEN_SIMS))))

TEST_TARGETS += unit-tfm-dgen

.PHONY: unit-tfm-dgen tfm-dgen-always

tfm-dgen-always:

.PRECIOUS: $(TFM_DGEN_SHARED)/%/V$(TFM_DGEN_TOP)

# A failed build leaves no binary, so the run of that configuration reports FAIL.
$(TFM_DGEN_SHARED)/%/V$(TFM_DGEN_TOP): $(TFM_DGEN_DEPS)
	@mkdir -p $(@D)
	@rm -f $@
	@verilator $(TFM_DGEN_VL_FLAGS) --top-module $(TFM_DGEN_TOP) \
	  $(addprefix -G,$(call TFM_DGEN_KEY_PARAMS,$*)) -f $(TFM_DGEN_F) $(TFM_DGEN_SOURCES) \
	  -CFLAGS "-std=c++17 -O1" -Mdir $(@D) -j 4 -o V$(TFM_DGEN_TOP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; rm -f $@; }

# A run passes only when it exits with 0 and prints its PASSED line.
$(TFM_DGEN_BUILD)/%/sim.result: $(TFM_DGEN_DEPS) tfm-dgen-always
	@mkdir -p $(@D)
	@if timeout $(TFM_DGEN_TIME) $(call TFM_DGEN_SIM,$*) \
	    > $(@D)/sim.log 2>&1 && grep -q "tfm dgen: PASSED" $(@D)/sim.log; then \
	  echo "PASS tfm dgen simulator $* $(call TFM_DGEN_PARAMS,$*)" > $@; \
	else \
	  echo "FAIL tfm dgen simulator $* $(call TFM_DGEN_PARAMS,$*) (log $(@D)/sim.log)" > $@; \
	fi

$(foreach config,$(TFM_DGEN_CONFIGS),\
  $(eval $(TFM_DGEN_BUILD)/$(config)/verilator.result: $(call TFM_DGEN_VL_BIN,$(config))))

# Under the raised error limit Verilator goes on past a failed assertion and still exits
# with 0, so a run also fails on any error line in its log.
$(TFM_DGEN_BUILD)/%/verilator.result: tfm-dgen-always
	@mkdir -p $(@D)
	@if [ -x $(call TFM_DGEN_VL_BIN,$*) ] && timeout $(TFM_DGEN_TIME) $(call TFM_DGEN_VL_BIN,$*) $(call TFM_DGEN_VL_RUN,$*) \
	    > $(@D)/verilator.log 2>&1 && grep -q "tfm dgen: PASSED" $(@D)/verilator.log \
	    && ! grep -q '%Error' $(@D)/verilator.log; then \
	  echo "PASS tfm dgen verilator $* $(call TFM_DGEN_PARAMS,$*)" > $@; \
	else \
	  echo "FAIL tfm dgen verilator $* $(call TFM_DGEN_PARAMS,$*) (log $(@D)/verilator.log)" > $@; \
	fi

unit-tfm-dgen: $(TFM_DGEN_RESULTS)
	@cat $(TFM_DGEN_RESULTS)
	@failed=$$(cat $(TFM_DGEN_RESULTS) | grep -vc '^PASS'); test $$failed -eq 0
