# GATE-LEVEL TEST
# The synthesized netlist of the default build runs from X with the cell and
# macro models, paths and timing checks off. gls-rtl runs the same testbench on
# the RTL.
GLS_TOP     := npa_gls_tb
GLS_TB      := dv/gls/npa_gls_tb.sv
GLS_BUILD   := $(BUILD_DIR)/gls
GLS_PARAMS  := -GNCH=64 -GNBEAM=4 -GCLK_PER_SAMPLE=4 -GADC_W=12 -GDLY_DEPTH=1024 -GNLAW=256
GLS_NETLIST := $(GLS_BUILD)/npa_top_synth.v
GLS_SEED    := 1
GLS_TIME_LIMIT ?= 3600

.PHONY: gls gls-rtl

$(GLS_NETLIST): $(RTL_F) $(filter %.sv,$(shell cat $(RTL_F))) $(SYNTH_SDC)
	mkdir -p $(GLS_BUILD)
	$(call SYNTH,$(TOP),$(RTL_F),$@,$(GLS_PARAMS) $(SYNTH_FULL_OPTIONS)) > $(GLS_BUILD)/synth.log 2>&1 \
	  || { tail -n 40 $(GLS_BUILD)/synth.log; rm -f $@; exit 1; }

$(GLS_BUILD)/gls.f: $(GLS_NETLIST) dv/gls/gls.mk
	printf '%s\n' $(GLS_CELL_MODELS) $(MACRO_MODELS) $(abspath $(GLS_NETLIST)) $(GLS_TB) > $@

$(GLS_BUILD)/gls-rtl.f: $(RTL_F) dv/gls/gls.mk
	mkdir -p $(GLS_BUILD)
	printf '%s\n' "-f $(RTL_F)" $(GLS_TB) > $@

# A run passes only when it exits with 0 and prints its own PASS line.
gls: $(GLS_BUILD)/gls.f
	timeout $(GLS_TIME_LIMIT) $(call SIM_RUN,$<,,$(GLS_TOP),$(GLS_SEED),$(SIM_NO_SPECIFY)) \
	  > $(GLS_BUILD)/gls.log 2>&1 && grep -q "^PASS gls" $(GLS_BUILD)/gls.log \
	  || { tail -n 30 $(GLS_BUILD)/gls.log; exit 1; }
	@grep "^PASS gls" $(GLS_BUILD)/gls.log

gls-rtl: $(GLS_BUILD)/gls-rtl.f
	timeout $(GLS_TIME_LIMIT) $(call SIM_RUN,$<,,$(GLS_TOP),$(GLS_SEED),) \
	  > $(GLS_BUILD)/gls-rtl.log 2>&1 && grep -q "^PASS gls" $(GLS_BUILD)/gls-rtl.log \
	  || { tail -n 30 $(GLS_BUILD)/gls-rtl.log; exit 1; }
	@grep "^PASS gls" $(GLS_BUILD)/gls-rtl.log
