# APERTURE GAIN
# The stage has no build parameters, so one configuration covers every build.
# Both simulators drive every weight sum against the model's aperture gain.
NORM_TB_DIR     := dv/unit/norm
NORM_TB_F       := $(NORM_TB_DIR)/norm.f
NORM_TB_TOP     := tb_norm
NORM_TB_SOURCES := model/npa_model.cpp model/npa_model_dsp.cpp model/npa_model_gate.cpp \
                   model/npa_model_trace.cpp dv/dpi/npa_model_dpi.cpp
NORM_TB_DEPS    := $(NORM_TB_F) $(filter-out +%,$(shell cat $(NORM_TB_F))) $(NORM_TB_SOURCES) \
                   $(wildcard model/*.h)
NORM_TB_BUILD   := $(UNIT_BUILD)/norm
NORM_TB_VL_BIN  := $(UNIT_SHARED)/norm/V$(NORM_TB_TOP)
NORM_TB_SEED    ?= 1
NORM_TB_SIMS    ?= sim verilator

NORM_TB_SIM = $(call SIM_RUN,$(NORM_TB_F),$(NORM_TB_SOURCES),$(NORM_TB_TOP),$(NORM_TB_SEED),\
  $(call SIM_C_INCLUDE,model) $(call SIM_RANDOM_INIT,npa_post_norm,$(NORM_TB_SEED)))

NORM_TB_VL_RUN = +verilator+seed+$(NORM_TB_SEED) +verilator+rand+reset+2 +verilator+error+limit+1000

NORM_TB_RESULTS := $(addprefix $(NORM_TB_BUILD)/,$(addsuffix .result,$(NORM_TB_SIMS)))

TEST_TARGETS += unit-norm

.PHONY: unit-norm

.PRECIOUS: $(NORM_TB_VL_BIN)

# A failed build leaves no binary, so the Verilator run reports FAIL.
$(NORM_TB_VL_BIN): $(NORM_TB_DEPS)
	@mkdir -p $(@D)
	@rm -f $@
	@verilator $(UNIT_VL_FLAGS) --top-module $(NORM_TB_TOP) -f $(NORM_TB_F) $(NORM_TB_SOURCES) \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/model" \
	  -Mdir $(@D) -j $(NPROC) -o V$(NORM_TB_TOP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; rm -f $@; }

# A run passes only when it exits with 0 and prints its PASSED line.
$(NORM_TB_BUILD)/sim.result: $(NORM_TB_DEPS) unit-always
	@mkdir -p $(@D)
	@if timeout $(UNIT_TIME_LIMIT) $(NORM_TB_SIM) > $(@D)/sim.log 2>&1 \
	    && grep -q "norm: PASSED" $(@D)/sim.log; then \
	  echo "PASS norm simulator" > $@; \
	else \
	  echo "FAIL norm simulator (log $(@D)/sim.log)" > $@; \
	fi

# Under the raised error limit Verilator goes on past a failed assertion and still exits
# with 0, so a run also fails on any error line in its log.
$(NORM_TB_BUILD)/verilator.result: $(NORM_TB_VL_BIN) unit-always
	@mkdir -p $(@D)
	@if [ -x $< ] && timeout $(UNIT_TIME_LIMIT) $< $(NORM_TB_VL_RUN) > $(@D)/verilator.log 2>&1 \
	    && grep -q "norm: PASSED" $(@D)/verilator.log \
	    && ! grep -q '%Error' $(@D)/verilator.log; then \
	  echo "PASS norm verilator" > $@; \
	else \
	  echo "FAIL norm verilator (log $(@D)/verilator.log)" > $@; \
	fi

unit-norm: $(NORM_TB_RESULTS)
	@cat $(NORM_TB_RESULTS)
	@failed=$$(cat $(NORM_TB_RESULTS) | grep -vc '^PASS'); test $$failed -eq 0
