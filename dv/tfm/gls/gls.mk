# GATE-LEVEL TEST
# The synthesized netlist of the reduced engine runs from X with the cell and
# macro models, paths and timing checks off. gls-rtl runs the same testbench on
# the RTL. The expected beats come from the C++ model through DPI-C.
GLS_TOP     := npa_tfm_gls_tb
GLS_TB      := dv/tfm/gls/npa_tfm_gls_tb.sv
GLS_CONFIG  := tfm_n16_c2_a14_d512_p4096
GLS_BUILD   := build/$(GLS_CONFIG)/gls
GLS_PARAMS  := -GNCH=16 -GCLK_PER_SAMPLE=2 -GADC_W=14 -GASCAN_DEPTH=512 -GNPIX_MAX=4096
GLS_NETLIST := $(GLS_BUILD)/npa_tfm_top_synth.v
GLS_SEED    := 1
GLS_TIME_LIMIT ?= 3600
GLS_C_SOURCES  := $(TFM_MODEL_SRCS) dv/tfm/dpi/npa_tfm_model_dpi.cpp
GLS_C_OPTIONS  := $(call SIM_C_INCLUDE,model) $(call SIM_C_INCLUDE,model/tfm)

.PHONY: gls gls-rtl

$(GLS_NETLIST): $(RTL_F) $(filter %.sv,$(shell cat $(RTL_F))) $(SYNTH_SDC)
	mkdir -p $(GLS_BUILD)
	$(call SYNTH,$(TOP),$(RTL_F),$@,$(GLS_PARAMS) $(SYNTH_FULL_OPTIONS)) > $(GLS_BUILD)/synth.log 2>&1 \
	  || { tail -n 40 $(GLS_BUILD)/synth.log; rm -f $@; exit 1; }

$(GLS_BUILD)/gls.f: $(GLS_NETLIST) dv/tfm/gls/gls.mk
	printf '%s\n' $(GLS_CELL_MODELS) $(MACRO_MODELS) $(abspath $(GLS_NETLIST)) $(GLS_TB) > $@

$(GLS_BUILD)/gls-rtl.f: $(RTL_F) dv/tfm/gls/gls.mk
	mkdir -p $(GLS_BUILD)
	printf '%s\n' "-f $(RTL_F)" $(GLS_TB) > $@

# A run passes only when it exits with 0 and prints its own PASS line.
gls: $(GLS_BUILD)/gls.f $(GLS_C_SOURCES) $(TFM_MODEL_HDRS)
	timeout $(GLS_TIME_LIMIT) $(call SIM_RUN,$<,$(GLS_C_SOURCES),$(GLS_TOP),$(GLS_SEED),$(SIM_NO_SPECIFY) $(GLS_C_OPTIONS)) \
	  > $(GLS_BUILD)/gls.log 2>&1 && grep -q "^PASS gls" $(GLS_BUILD)/gls.log \
	  || { tail -n 30 $(GLS_BUILD)/gls.log; exit 1; }
	@grep "^PASS gls" $(GLS_BUILD)/gls.log

gls-rtl: $(GLS_BUILD)/gls-rtl.f $(GLS_C_SOURCES) $(TFM_MODEL_HDRS)
	timeout $(GLS_TIME_LIMIT) $(call SIM_RUN,$<,$(GLS_C_SOURCES),$(GLS_TOP),$(GLS_SEED),$(call SIM_DEFINE,NPA_GLS_RTL) $(GLS_C_OPTIONS)) \
	  > $(GLS_BUILD)/gls-rtl.log 2>&1 && grep -q "^PASS gls" $(GLS_BUILD)/gls-rtl.log \
	  || { tail -n 30 $(GLS_BUILD)/gls-rtl.log; exit 1; }
	@grep "^PASS gls" $(GLS_BUILD)/gls-rtl.log
