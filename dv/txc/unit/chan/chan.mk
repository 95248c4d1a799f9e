# TRANSMIT CHANNEL
# Both simulators run the build's DAC_W and WAVE_DEPTH and the two ends of their ranges.
# A configuration lists DAC_W, WAVE_DEPTH and the seed.
TXC_CHAN_DIR     := dv/txc/unit/chan
TXC_CHAN_F       := $(TXC_CHAN_DIR)/chan.f
TXC_CHAN_RTL_F   := $(TXC_CHAN_DIR)/chan_rtl.f
TXC_CHAN_TOP     := tb_txc_chan
TXC_CHAN_DEPS    := $(TXC_CHAN_F) $(filter-out +%,$(shell cat $(TXC_CHAN_F)))
TXC_CHAN_BUILD   := $(BUILD_DIR)/unit/txc_chan
TXC_CHAN_CONFIGS := build narrow wide
TXC_CHAN_build   := $(DAC_W) $(WAVE_DEPTH) 1
TXC_CHAN_narrow  := 8 256 2
TXC_CHAN_wide    := 14 4096 3
TXC_CHAN_SIMS    ?= sim verilator
TXC_CHAN_TIME    ?= 600

# $(call TXC_CHAN_PARAMS,config) and $(call TXC_CHAN_SEED,config)
TXC_CHAN_PARAMS = DAC_W=$(word 1,$(TXC_CHAN_$(1))) WAVE_DEPTH=$(word 2,$(TXC_CHAN_$(1)))
TXC_CHAN_SEED = $(word 3,$(TXC_CHAN_$(1)))

TXC_CHAN_SIM = $(call SIM_RUN,$(TXC_CHAN_F),,$(TXC_CHAN_TOP),$(call TXC_CHAN_SEED,$(1)),\
  $(foreach param,$(call TXC_CHAN_PARAMS,$(1)),$(call SIM_PARAM,$(param))) \
  $(call SIM_RANDOM_INIT,npa_txc_chan,$(call TXC_CHAN_SEED,$(1))) +seed=$(call TXC_CHAN_SEED,$(1)))

TXC_CHAN_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                     --x-initial unique --x-assign unique
TXC_CHAN_VL_RUN = +seed=$(call TXC_CHAN_SEED,$(1)) +verilator+seed+$(call TXC_CHAN_SEED,$(1)) \
  +verilator+rand+reset+2 +verilator+error+limit+100

TXC_CHAN_RESULTS := $(foreach config,$(TXC_CHAN_CONFIGS),\
  $(addprefix $(TXC_CHAN_BUILD)/$(config)/,$(addsuffix .result,$(TXC_CHAN_SIMS))))

TEST_TARGETS += unit-txc-chan

.PHONY: unit-txc-chan txc-chan-always synth-txc-chan

txc-chan-always:

.PRECIOUS: $(TXC_CHAN_BUILD)/%/verilator/V$(TXC_CHAN_TOP)

# A failed build leaves no binary, so the run of that configuration reports FAIL.
$(TXC_CHAN_BUILD)/%/verilator/V$(TXC_CHAN_TOP): $(TXC_CHAN_DEPS)
	@mkdir -p $(@D)
	@rm -f $@
	@verilator $(TXC_CHAN_VL_FLAGS) --top-module $(TXC_CHAN_TOP) \
	  $(addprefix -G,$(call TXC_CHAN_PARAMS,$*)) -f $(TXC_CHAN_F) \
	  -CFLAGS "-std=c++17 -O1" -Mdir $(@D) -j 4 -o V$(TXC_CHAN_TOP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; rm -f $@; }

# A run passes only when it exits with 0 and prints its PASSED line.
$(TXC_CHAN_BUILD)/%/sim.result: $(TXC_CHAN_DEPS) txc-chan-always
	@mkdir -p $(@D)
	@if timeout $(TXC_CHAN_TIME) $(call TXC_CHAN_SIM,$*) \
	    > $(@D)/sim.log 2>&1 && grep -q "txc chan: PASSED" $(@D)/sim.log; then \
	  echo "PASS txc chan simulator $* $(call TXC_CHAN_PARAMS,$*)" > $@; \
	else \
	  echo "FAIL txc chan simulator $* $(call TXC_CHAN_PARAMS,$*) (log $(@D)/sim.log)" > $@; \
	fi

# Under the raised error limit Verilator goes on past a failed assertion and still exits
# with 0, so a run also fails on any error line in its log.
$(TXC_CHAN_BUILD)/%/verilator.result: $(TXC_CHAN_BUILD)/%/verilator/V$(TXC_CHAN_TOP) txc-chan-always
	@if [ -x $< ] && timeout $(TXC_CHAN_TIME) $< $(call TXC_CHAN_VL_RUN,$*) \
	    > $(@D)/verilator.log 2>&1 && grep -q "txc chan: PASSED" $(@D)/verilator.log \
	    && ! grep -q '%Error' $(@D)/verilator.log; then \
	  echo "PASS txc chan verilator $* $(call TXC_CHAN_PARAMS,$*)" > $@; \
	else \
	  echo "FAIL txc chan verilator $* $(call TXC_CHAN_PARAMS,$*) (log $(@D)/verilator.log)" > $@; \
	fi

unit-txc-chan: $(TXC_CHAN_RESULTS)
	@cat $(TXC_CHAN_RESULTS)
	@failed=$$(cat $(TXC_CHAN_RESULTS) | grep -vc '^PASS'); test $$failed -eq 0

# SYNTHESIS OF ONE CHANNEL
# The widest samples and the deepest memory, at the unit runs' default aim. The unit has no
# trigger input, so it takes the unit constraints.
TXC_CHAN_SYNTH_DIR    := $(BUILD_DIR)/unit/txc_chan_synth
TXC_CHAN_SYNTH_PARAMS := -GDAC_W=14 -GWAVE_DEPTH=4096

synth-txc-chan: SYNTH_SDC := syn/txc_unit.sdc
synth-txc-chan:
	@mkdir -p $(TXC_CHAN_SYNTH_DIR)
	@{ $(call SYNTH,npa_txc_chan,$(TXC_CHAN_RTL_F),$(TXC_CHAN_SYNTH_DIR)/npa_txc_chan_synth.v,\
	  $(TXC_CHAN_SYNTH_PARAMS)); } > $(TXC_CHAN_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(TXC_CHAN_SYNTH_DIR)/synth.log; exit 1; }
	@cat $(TXC_CHAN_SYNTH_DIR)/synth/summary.txt
	@$(call SYNTH_VERDICT,$(TXC_CHAN_SYNTH_DIR)/synth)
