# SIMULATION
# $(call SIM_RUN,file list,C/C++ sources,top,seed,options and plusargs)
# Compiles and runs in four states. The exit status is 1 on $error, $fatal,
# a failed assertion or a time-out.
# poppy runs from SIM_WORK_DIR, so that the temporary files of poppy and its C
# compiler stay below build/.
SIM_WORK_DIR = build/sim-work
SIM_RUN = tools/sim_in_build.sh $(SIM_WORK_DIR) sim -f $(1) $(2) --top $(3) --seed $(4) $(5)

# $(call SIM_RANDOM_INIT,module,seed)
# Every instance of the module starts from random two-state values.
SIM_RANDOM_INIT = --two-state=random:$(2) --two-state-module $(1)

# Options for SIM_RUN, one value each
SIM_PARAM = -G$(1)
SIM_DEFINE = +define+$(1)
SIM_C_INCLUDE = --c-include $(1)
SIM_TIMEOUT = -timeout $(1)
SIM_NO_ASSERT = --no-assert

# $(call SIM_ELAB,file list,top,options)
SIM_ELAB = tools/sim_in_build.sh $(SIM_WORK_DIR) sim --lint-only -f $(1) --top $(2) $(3)

# ELABORATION CHECK
# $(call ELAB_CHECK,top,file list,options)
# Refuses latches, combinational loops, undriven and multiply driven nets.
# The macro models are trusted and the macros stay black boxes.
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches \
  $(addprefix --ours ,$(MACRO_MODELS)) \
  $(addprefix --blackbox ,$(basename $(notdir $(MACRO_MODELS)))) \
  -f $(2) $(3)

# SYNTHESIS
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS = $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call SYNTH,top,file list,netlist,options)
# Runs tools/synth.tcl, which writes the reports into a folder named synth beside
# the netlist, then tabulates them. The options are -GNAME=VALUE words. A run
# fails without the constraints, and on any constraint line that synthesis
# could not apply.
SYNTH_REPORT_DIR = $(dir $(1))synth
SYNTH = mkdir -p $(call SYNTH_REPORT_DIR,$(3)) \
  && gatesyn --run-record $(call SYNTH_REPORT_DIR,$(3))/run.json tools/synth.tcl \
  -top $(1) -f $(2) -sdc $(SYNTH_SDC) -o $(3) -reports $(call SYNTH_REPORT_DIR,$(3)) \
  $(addprefix -lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') \
  -threads $(NPROC) $(4) \
  && python3 syn/report.py $(call SYNTH_REPORT_DIR,$(3))

# Share of the period that synthesis of the whole block aims at.
SYNTH_FULL_OPTIONS = -aim 0.97

# $(call SYNTH_VERDICT,report folder)
# Fails unless the whole-netlist layout estimate of synthesis meets the clock.
SYNTH_VERDICT = python3 tools/synth_verdict.py $(1)/run.json
