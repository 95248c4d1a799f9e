NCH            ?= 64
DAC_W          ?= 12
WAVE_DEPTH     ?= 1024
NWAVE          ?= 8
NLAW           ?= 256
CLK_PER_SAMPLE ?= 4

CONFIG    := txc_n$(NCH)_w$(DAC_W)_d$(WAVE_DEPTH)_v$(NWAVE)_l$(NLAW)_c$(CLK_PER_SAMPLE)
BUILD_DIR := build/$(CONFIG)
NPROC     := $(shell nproc)

# DESIGN
TOP             := npa_txc_top
RTL_F           := rtl/npa_txc.f
TOP_PARAM_NAMES := NCH DAC_W WAVE_DEPTH NWAVE NLAW CLK_PER_SAMPLE
TOP_PARAMS      := $(foreach name,$(TOP_PARAM_NAMES),-G$(name)=$($(name)))
MACRO_MODELS    := $(sort $(wildcard syn/macros/*.v))
CLOCK_PERIOD_PS := 2600
SYNTH_SDC       := syn/npa.sdc

# LINT
# A cast to a parameter width is needless only for some parameter values, so slang's useless-cast is off.
VERILATOR_LINT = verilator --lint-only --quiet -Wall --top-module $(TOP) $(TOP_PARAMS) rtl/lint/verilator.vlt
SLANG_LINT     = slang --quiet --top $(TOP) $(TOP_PARAMS) -Wextra -Wno-useless-cast -Werror

# Test rules come from the includes below, which append to TEST_TARGETS. The model, the
# element testbench and the top-level testbench each bring their own include.
TEST_TARGETS :=

.DEFAULT_GOAL := all

include tools/flow.mk
include $(sort $(wildcard model/txc/*.mk))
include $(sort $(wildcard dv/txc/unit/*/*.mk))
include $(wildcard dv/txc/tb/tb.mk)
include dv/txc/harness/harness.mk
include dv/coverage/txc_coverage.mk
include formal/txc/formal.mk
include dv/mutants/txc_mutants.mk
include formal/txc/mutants/mutants_proof.mk

.PHONY: all lint lint-verilator lint-slang elab test synth clean

all: lint elab test

$(BUILD_DIR):
	mkdir -p $@

lint: lint-verilator lint-slang

# In the synthesis view the assertions are gone, so signals and parameters that
# only assertions read are unused there.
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
