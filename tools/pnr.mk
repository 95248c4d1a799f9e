# SYNTHESIS FOR LAYOUT
# $(call PNR_SYNTH,top,file list,netlist,constraints,options)
# The cells, libraries and rules of SYNTH, given as command-line options, with
# the inner stages that guide the equivalence check written to a folder named
# stages beside the netlist. Under the run record a constraint line that can't
# be applied ends the run with an error.
PNR_SYNTH = gatesyn --run-record $(dir $(3))run.json \
  --top $(1) -f $(2) $(5) \
  $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
  --sdc $(4) --same-polarity --threads $(NPROC) \
  --stages $(dir $(3))stages -o $(3)

# $(call PNR_SYNTH_CELLS,run record)
# Prints the cell count of a passed synthesis run, and fails on any other.
PNR_SYNTH_CELLS = python3 -c 'import json, re, sys; record = json.load(open(sys.argv[1])); \
  count = re.match(r"(\d+) cells,", record["native"]) if record["end"] == "pass" else None; \
  print(count[1]) if count else sys.exit(f"{sys.argv[1]}: no passed run with a cell count")' $(1)

# $(call PNR_SYNTH_KEEP,modules)
# Options of PNR_SYNTH that keep the named modules as modules of their own,
# with the names, ports and directions of the RTL and no logic moved over their
# borders. Each can then be proved alone against its RTL module.
PNR_SYNTH_KEEP = $(addprefix --keep ,$(1)) --keep-ports

# PLACE AND ROUTE
# The router runs the stock OpenROAD-flow-scripts in place of openroad. Our own
# make variables stay out of the flow's make.
PNR_ROUTER := $(shell command -v laypnr)

# $(call PNR_FLOW,config,work folder,variables)
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(NPROC) $(3) finish

# EQUIVALENCE
# $(call PNR_REFERENCE,top,file list,reference,options)
# $(call PNR_BLACKBOX,modules) gives the options that leave the named modules
# in the reference as black boxes, whose ports go to the reference's .boxes.
PNR_BLACKBOX = $(addprefix --blackbox ,$(1))

PNR_REFERENCE = gatesyn ref --top $(1) -f $(2) $(4) \
  $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  --findings $(3).findings -o $(3)

# $(call PNR_EQUIV,folder,top,reference,netlist,stages,time limit in s,x open)
# The checker refuses inputs in its working folder and paths through links, so
# real copies go to in/ below the folder, where the check runs. Only exit code
# 0 is a proof. Synthesis takes rst_ni low at power-up and folds registers
# that reset to constants, so the job names that reset. An x of the reference
# must agree in every value (golden_x: free). Where the RTL leaves a value open
# (a case without a matching item, a read past the end of an array), synthesis
# may build it as any value, and a nonempty seventh argument lets the job take
# that x as any value that serves (golden_x: dont_care). With no stages
# (fifth argument empty) the job has no hints: the stages of a synthesis with
# the hierarchy kept are those of the whole design, which a job on one module
# can't read.
PNR_EQUIV = rm -rf $(1)/in && mkdir -p $(1)/in \
  && cp $(3) $(1)/in/ref.v && cp $(3).boxes $(1)/in/ref.v.boxes \
  && cp $(4) $(1)/in/net.v $(if $(strip $(5)),&& cp -r $(5) $(1)/in/stages) \
  && printf '%s\n' \
    "input_paths:" \
    "  - ['in/ref.v', 'in/ref.v.boxes']" \
    "  - ['in/net.v', 'in/ref.v.boxes']" \
    "verilog_design1_top: '$(2)'" \
    "verilog_design2_top: '$(2)'" \
    "liberty_files: [$(PNR_EQUIV_LIBS)]" \
    "mode: replace" \
    "golden_x: $(if $(strip $(7)),dont_care,free)" \
    "coarse_cells: true" \
    "clock: ['clk_i']" \
    "reset: {rst_ni: 0}" \
    "reset_cycles: 3" \
    $(if $(strip $(5)),"hints: ['in/stages']") \
    "report_json: 'report.json'" \
    "log_file: 'eqcheck.log'" \
    "budget_wall_s: $(6)" \
    "threads: $(NPROC)" \
    > $(1)/job.yaml \
  && cd $(1) && eqcheck --config job.yaml

# $(call PNR_EQUIV_PAIRED,folder,top,golden netlist,netlist,time limit in s)
# Two netlists of one layout, register by register from power-up. A register
# may hold the complement of its partner, and the clocks and clears of both
# must come through buffers, inverters and the reset synchronizer alone.
PNR_EQUIV_PAIRED = rm -rf $(1)/in && mkdir -p $(1)/in \
  && cp $(3) $(1)/in/golden.v && cp $(4) $(1)/in/net.v \
  && printf '%s\n' \
    "input_paths:" \
    "  - ['in/golden.v']" \
    "  - ['in/net.v']" \
    "verilog_design1_top: '$(2)'" \
    "verilog_design2_top: '$(2)'" \
    "liberty_files: [$(PNR_EQUIV_LIBS)]" \
    "registers: paired" \
    "polarity: either" \
    "controls: plain" \
    "clock: ['clk_i']" \
    "report_json: 'report.json'" \
    "log_file: 'eqcheck.log'" \
    "budget_wall_s: $(5)" \
    "threads: $(NPROC)" \
    > $(1)/job.yaml \
  && cd $(1) && eqcheck --config job.yaml

# $(call PNR_EQUIV_FREE,folder,top,golden netlist,netlist,time limit in s,memory limit in GB)
# Two netlists of one RTL whose registers do not pair one to one, such as a
# flat synthesis and one with the hierarchy kept: from the reset of PNR_EQUIV
# on, every power-up state of the netlist must act as some power-up state of
# the golden netlist, at every output and macro pin.
PNR_EQUIV_FREE = rm -rf $(1)/in && mkdir -p $(1)/in \
  && cp $(3) $(1)/in/golden.v && cp $(4) $(1)/in/net.v \
  && printf '%s\n' \
    "input_paths:" \
    "  - ['in/golden.v']" \
    "  - ['in/net.v']" \
    "verilog_design1_top: '$(2)'" \
    "verilog_design2_top: '$(2)'" \
    "liberty_files: [$(PNR_EQUIV_LIBS)]" \
    "mode: replace" \
    "clock: ['clk_i']" \
    "reset: {rst_ni: 0}" \
    "reset_cycles: 3" \
    "report_json: 'report.json'" \
    "log_file: 'eqcheck.log'" \
    "budget_wall_s: $(5)" \
    "budget_rss_gb: $(6)" \
    "threads: $(NPROC)" \
    > $(1)/job.yaml \
  && cd $(1) && eqcheck --config job.yaml

# The Liberty files as one YAML list. The comma goes through a variable
# because a bare one would split the arguments of subst.
PNR_COMMA := ,
PNR_EQUIV_LIBS = $(subst ' ','$(PNR_COMMA) ',$(strip $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)')))

# GATE-LEVEL SIMULATION
# ASAP7 cell models for a netlist that starts from X, with paths and timing
# checks off.
GLS_CELL_DIR    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v) $(GLS_CELL_DIR)/empty.v
SIM_NO_SPECIFY  = -nospecify
