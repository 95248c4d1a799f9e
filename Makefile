# BLOCK picks the beamformer (npa_top), the TFM engine (npa_tfm_top) or the coded transmit
# beamformer (npa_txc_top).
BLOCK ?= beamformer

ifeq ($(BLOCK),tfm)
include tfm.mk
else ifeq ($(BLOCK),txc)
include txc.mk
else ifeq ($(BLOCK),beamformer)

NCH            ?= 64
NBEAM          ?= 4
CLK_PER_SAMPLE ?= 4
ADC_W          ?= 12
DLY_DEPTH      ?= 1024
NLAW           ?= 256

CONFIG    := n$(NCH)_b$(NBEAM)_c$(CLK_PER_SAMPLE)_a$(ADC_W)_d$(DLY_DEPTH)_l$(NLAW)
BUILD_DIR := build/$(CONFIG)
NPROC     := $(shell nproc)

# DESIGN
TOP             := npa_top
RTL_F           := rtl/npa.f
TOP_PARAM_NAMES := NCH NBEAM CLK_PER_SAMPLE ADC_W DLY_DEPTH NLAW
TOP_PARAMS      := $(foreach name,$(TOP_PARAM_NAMES),-G$(name)=$($(name)))
MACRO_MODELS    := $(sort $(wildcard syn/macros/*.v))
CLOCK_PERIOD_PS := 2600
SYNTH_SDC       := syn/npa.sdc

# LINT
# A cast to a parameter width is needless only for some parameter values, so slang's useless-cast is off.
VERILATOR_LINT = verilator --lint-only --quiet -Wall --top-module $(TOP) $(TOP_PARAMS) rtl/lint/verilator.vlt
SLANG_LINT     = slang --quiet --top $(TOP) $(TOP_PARAMS) -Wextra -Wno-useless-cast -Werror

# Test rules come from the includes below, which append to TEST_TARGETS.
TEST_TARGETS :=

.DEFAULT_GOAL := all

include tools/flow.mk
include tools/pnr.mk
include dv/dv.mk
include dv/coverage/coverage.mk
include model/model.mk
include formal/formal.mk
include dv/unit/unit.mk
include dv/unit/norm/norm.mk
include dv/harness/harness.mk
include dv/scipy/scipy.mk
include dv/mutants/mutants.mk
include formal/mutants/mutants_proof.mk
include syn/pnr/pnr.mk
include dv/gls/gls.mk

.PHONY: all lint lint-verilator lint-slang elab test synth clean

all: lint elab test

$(BUILD_DIR):
	mkdir -p $@

# The synthesis view is linted too, with the macro models standing in for the macros.
lint: lint-verilator lint-slang

# In the synthesis view the assertions are gone, so signals and parameters that
# only assertions read are unused there. The simulation view is checked for both.
lint-verilator:
	$(VERILATOR_LINT) -f $(RTL_F)
	$(VERILATOR_LINT) -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -DSYNTHESIS $(MACRO_MODELS) -f $(RTL_F)

lint-slang:
	$(SLANG_LINT) -f $(RTL_F)
	$(SLANG_LINT) -DSYNTHESIS $(MACRO_MODELS) -f $(RTL_F)

elab:
	$(call ELAB_CHECK,$(TOP),$(RTL_F),$(TOP_PARAMS))

test: $(TEST_TARGETS)
	@if [ -z "$(strip $(TEST_TARGETS))" ]; then echo "no tests are defined" >&2; exit 1; fi
	@echo "all tests of $(CONFIG) passed"

synth: | $(BUILD_DIR)
	$(call SYNTH,$(TOP),$(RTL_F),$(BUILD_DIR)/$(TOP)_synth.v,$(TOP_PARAMS) $(SYNTH_FULL_OPTIONS)) \
	  > $(BUILD_DIR)/synth.log 2>&1 || { tail -n 40 $(BUILD_DIR)/synth.log; exit 1; }
	@cat $(BUILD_DIR)/synth/summary.txt
	@$(call SYNTH_VERDICT,$(BUILD_DIR)/synth)

clean:
	rm -rf build

else
$(error BLOCK must be beamformer, tfm or txc)
endif
