# UNIT TESTBENCHES
UNIT_BUILD      := $(BUILD_DIR)/unit
UNIT_TIME_LIMIT ?= 600
UNIT_VL_FLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --x-initial unique --x-assign unique \
                   --output-split 3000 --output-split-cfuncs 500

# Binaries of a unit bench are kept by their parameters below UNIT_SHARED, so that
# builds which run a bench with the same parameters build it once.
UNIT_SHARED     := build/unit-shared
UNIT_SPACE      := $(subst ,, )

.PHONY: unit-always

unit-always:

# DELAY GENERATOR
# Both simulators run the build's parameters and the pair build, in which two
# beams share two cycles per sample and a beam's slots come two cycles apart.
# A configuration lists NCH, NBEAM, CLK_PER_SAMPLE, DLY_DEPTH, NLAW and the seed.
DGEN_TB_DIR     := dv/unit/dgen
DGEN_TB_F       := $(DGEN_TB_DIR)/dgen.f
DGEN_TB_TOP     := tb_dgen
DGEN_TB_SOURCES := $(DGEN_TB_DIR)/dgen_check.cpp $(DGEN_TB_DIR)/dgen_scenario.cpp \
                   model/npa_model_dsp.cpp
DGEN_TB_DEPS    := $(DGEN_TB_F) $(filter-out +%,$(shell cat $(DGEN_TB_F))) $(DGEN_TB_SOURCES) \
                   $(DGEN_TB_DIR)/dgen_tb.h model/npa_dsp.h
DGEN_TB_BUILD   := $(UNIT_BUILD)/dgen
DGEN_TB_CONFIGS := build pair
DGEN_TB_build   := $(NCH) $(NBEAM) $(CLK_PER_SAMPLE) $(DLY_DEPTH) $(NLAW) 1
DGEN_TB_pair    := 16 2 2 4096 32 2
DGEN_TB_SIMS    ?= sim verilator

# $(call DGEN_TB_PARAMS,config) and $(call DGEN_TB_SEED,config)
DGEN_TB_PARAMS = NCH=$(word 1,$(DGEN_TB_$(1))) NBEAM=$(word 2,$(DGEN_TB_$(1))) \
  CLK_PER_SAMPLE=$(word 3,$(DGEN_TB_$(1))) DLY_DEPTH=$(word 4,$(DGEN_TB_$(1))) \
  NLAW=$(word 5,$(DGEN_TB_$(1)))
DGEN_TB_SEED = $(word 6,$(DGEN_TB_$(1)))

# $(call DGEN_TB_VL_BIN,config) and $(call DGEN_TB_KEY_PARAMS,key of the binary's folder)
DGEN_TB_VL_BIN = $(UNIT_SHARED)/dgen/$(subst $(UNIT_SPACE),_,$(wordlist 1,5,$(DGEN_TB_$(1))))/V$(DGEN_TB_TOP)
DGEN_TB_KEY_PARAMS = $(join NCH= NBEAM= CLK_PER_SAMPLE= DLY_DEPTH= NLAW=,$(subst _, ,$(1)))

DGEN_TB_SIM_OPTIONS = $(foreach param,$(call DGEN_TB_PARAMS,$(1)),$(call SIM_PARAM,$(param))) \
  $(call SIM_C_INCLUDE,model) $(call SIM_C_INCLUDE,$(DGEN_TB_DIR)) \
  $(call SIM_RANDOM_INIT,npa_dgen,$(call DGEN_TB_SEED,$(1))) \
  +seed=$(call DGEN_TB_SEED,$(1)) +tests=all

DGEN_TB_VL_RUN = +seed=$(call DGEN_TB_SEED,$(1)) +tests=all \
  +verilator+seed+$(call DGEN_TB_SEED,$(1)) +verilator+rand+reset+2 +verilator+error+limit+1000

# $(call DGEN_TB_SIM,config)
DGEN_TB_SIM = $(call SIM_RUN,$(DGEN_TB_F),$(DGEN_TB_SOURCES),$(DGEN_TB_TOP),\
  $(call DGEN_TB_SEED,$(1)),$(call DGEN_TB_SIM_OPTIONS,$(1)))

DGEN_TB_RESULTS := $(foreach config,$(DGEN_TB_CONFIGS),\
  $(addprefix $(DGEN_TB_BUILD)/$(config)/,$(addsuffix .result,$(DGEN_TB_SIMS))))

TEST_TARGETS += unit-dgen

.PHONY: unit-dgen

.PRECIOUS: $(UNIT_SHARED)/dgen/%/V$(DGEN_TB_TOP)

# A failed build leaves no binary, so the run of that configuration reports FAIL.
$(UNIT_SHARED)/dgen/%/V$(DGEN_TB_TOP): $(DGEN_TB_DEPS)
	@mkdir -p $(@D)
	@rm -f $@
	@verilator $(UNIT_VL_FLAGS) --top-module $(DGEN_TB_TOP) \
	  $(addprefix -G,$(call DGEN_TB_KEY_PARAMS,$*)) -f $(DGEN_TB_F) $(DGEN_TB_SOURCES) \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/model -I$(CURDIR)/$(DGEN_TB_DIR)" \
	  -Mdir $(@D) -j $(NPROC) -o V$(DGEN_TB_TOP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; rm -f $@; }

# A run passes only when it exits with 0 and prints its PASSED line.
$(DGEN_TB_BUILD)/%/sim.result: $(DGEN_TB_DEPS) unit-always
	@mkdir -p $(@D)
	@if timeout $(UNIT_TIME_LIMIT) $(call DGEN_TB_SIM,$*) \
	    > $(@D)/sim.log 2>&1 && grep -q "dgen: PASSED" $(@D)/sim.log; then \
	  echo "PASS dgen simulator $(call DGEN_TB_PARAMS,$*)" > $@; \
	else \
	  echo "FAIL dgen simulator $(call DGEN_TB_PARAMS,$*) (log $(@D)/sim.log)" > $@; \
	fi

$(foreach config,$(DGEN_TB_CONFIGS),\
  $(eval $(DGEN_TB_BUILD)/$(config)/verilator.result: $(call DGEN_TB_VL_BIN,$(config))))

# Under the raised error limit Verilator goes on past a failed assertion and still exits
# with 0, so a run also fails on any error line in its log.
$(DGEN_TB_BUILD)/%/verilator.result: unit-always
	@mkdir -p $(@D)
	@if [ -x $(call DGEN_TB_VL_BIN,$*) ] && timeout $(UNIT_TIME_LIMIT) $(call DGEN_TB_VL_BIN,$*) $(call DGEN_TB_VL_RUN,$*) \
	    > $(@D)/verilator.log 2>&1 && grep -q "dgen: PASSED" $(@D)/verilator.log \
	    && ! grep -q '%Error' $(@D)/verilator.log; then \
	  echo "PASS dgen verilator $(call DGEN_TB_PARAMS,$*)" > $@; \
	else \
	  echo "FAIL dgen verilator $(call DGEN_TB_PARAMS,$*) (log $(@D)/verilator.log)" > $@; \
	fi

unit-dgen: $(DGEN_TB_RESULTS)
	@cat $(DGEN_TB_RESULTS)
	@failed=$$(cat $(DGEN_TB_RESULTS) | grep -vc '^PASS'); test $$failed -eq 0
