# LAYOUTS
# The block's own list of layouts, with their tops, parameters and synchronizer
# registers, comes from PNR_LAYOUT_LIST when the block names one.
ifneq ($(PNR_LAYOUT_LIST),)
include $(PNR_LAYOUT_LIST)
else
# The whole block is laid out at a reduced size. The delay generator, the sum
# and the echo processing, whose widest muxes and adders grow with NCH and
# NBEAM, are also laid out alone at the default sizes.
PNR_LAYOUTS ?= top dgen sum post

PNR_TOP_top     := npa_top
PNR_PARAMS_top  := NCH=16 NBEAM=1 CLK_PER_SAMPLE=4 ADC_W=12 DLY_DEPTH=256 NLAW=32
PNR_TOP_dgen    := npa_dgen
PNR_PARAMS_dgen := NCH=64 NBEAM=4 DLY_DEPTH=1024 NLAW=256
PNR_TOP_sum     := npa_sum
PNR_PARAMS_sum  := NCH=64
PNR_TOP_post    := npa_post
PNR_PARAMS_post := NBEAM=4 CLK_PER_SAMPLE=4

# Registers whose outputs drive the clears of the others. The equivalence check
# wants them to store the same value as in the RTL, while an ASAP7 flip-flop
# stores the complement. They are rewritten in a copy of the synthesized
# netlist, which is proved equal to the RTL and, register by register, to the
# routed netlist. The first proof needs no layout, so it can run beside it.
PNR_SYNC_top    := u_reset_sync.meta_q u_reset_sync.sync_q

# An x of the RTL must agree in every value in the equivalence checks. A layout
# named here takes it as a value the RTL leaves open instead (see doc/layout.rst).
PNR_X_OPEN ?=
endif

PNR_CONFIG     := syn/pnr/config.mk
PNR_SDC        := syn/pnr/layout.sdc
PNR_FLOW_FILES := $(PNR_CONFIG) $(PNR_SDC) $(wildcard syn/pnr/*.tcl)
PNR_RTL        = $(filter %.sv,$(shell cat $(RTL_F))) $(wildcard rtl/*.svh)
PNR_ROOT       := $(BUILD_DIR)/layout

# An equivalence check that runs longer than this has no answer and fails.
PNR_EQUIV_TIME_LIMIT ?= 3600

# The memory, in GB, beyond which the check of two netlists stops without an
# answer.
PNR_EQUIV_MEM_LIMIT ?= 8

.PHONY: pnr pnr-synth pnr-layout pnr-check pnr-equiv

pnr: pnr-check pnr-equiv gls
	@cat $(foreach layout,$(PNR_LAYOUTS),$(PNR_ROOT)/$(layout)/check.txt)

# $(call PNR_ROUTED,layout) and $(call PNR_COPY,layout), the routed netlist
# and the copy of the synthesized netlist with true synchronizer flip-flops
PNR_ROUTED = $(abspath $(PNR_ROOT)/$(1)/flow/results/asap7/$(1)/base/6_final.v)
PNR_COPY   = $(abspath $(PNR_ROOT)/$(1)/equiv/sync_true.v)

# $(call PNR_RULES,layout)
define PNR_RULES
$(PNR_ROOT)/$(1)/synth/$(PNR_TOP_$(1)).v: $(RTL_F) $$(PNR_RTL) $(PNR_SDC) syn/pnr/pnr.mk
	rm -rf $(PNR_ROOT)/$(1)/synth && mkdir -p $(PNR_ROOT)/$(1)/synth
	$$(call PNR_SYNTH,$(PNR_TOP_$(1)),$(RTL_F),$$@,$(PNR_SDC),$(addprefix -G,$(PNR_PARAMS_$(1)))) \
	  > $(PNR_ROOT)/$(1)/synth/synth.log 2>&1 || { tail -n 20 $(PNR_ROOT)/$(1)/synth/synth.log; rm -f $$@; exit 1; }
	@echo "$(1): $$$$($$(call PNR_SYNTH_CELLS,$(PNR_ROOT)/$(1)/synth/run.json)) cells after synthesis"

# The flow starts afresh on every new netlist.
$(PNR_ROOT)/$(1)/flow.done: $(PNR_ROOT)/$(1)/synth/$(PNR_TOP_$(1)).v $(PNR_FLOW_FILES)
	rm -rf $(PNR_ROOT)/$(1)/flow $$@ && mkdir -p $(PNR_ROOT)/$(1)/flow
	$$(call PNR_FLOW,$(PNR_CONFIG),$(PNR_ROOT)/$(1)/flow,PNR_LAYOUT=$(1) PNR_TOP=$(PNR_TOP_$(1)) \
	  PNR_NETLIST=$(abspath $(PNR_ROOT)/$(1)/synth/$(PNR_TOP_$(1)).v)) \
	  > $(PNR_ROOT)/$(1)/flow.log 2>&1 || { tail -n 30 $(PNR_ROOT)/$(1)/flow.log; exit 1; }
	touch $$@

.PHONY: pnr-check-$(1) pnr-equiv-$(1)

pnr-check-$(1): $(PNR_ROOT)/$(1)/flow.done
	python3 syn/pnr/check_layout.py --name $(1) \
	  --cells $$$$($$(call PNR_SYNTH_CELLS,$(PNR_ROOT)/$(1)/synth/run.json)) \
	  $(PNR_ROOT)/$(1)/flow > $(PNR_ROOT)/$(1)/check.txt \
	  || { cat $(PNR_ROOT)/$(1)/check.txt; exit 1; }
	@cat $(PNR_ROOT)/$(1)/check.txt

$(PNR_ROOT)/$(1)/equiv/reference.v: $(RTL_F) $$(PNR_RTL) syn/pnr/pnr.mk
	mkdir -p $$(@D)
	$$(call PNR_REFERENCE,$(PNR_TOP_$(1)),$(RTL_F),$$@,$(addprefix -G,$(PNR_PARAMS_$(1)))) \
	  > $$(@D)/reference.log 2>&1 || { tail -n 20 $$(@D)/reference.log; rm -f $$@; exit 1; }

ifeq ($(PNR_SYNC_$(1)),)
pnr-equiv-$(1): $(PNR_ROOT)/$(1)/flow.done $(PNR_ROOT)/$(1)/equiv/reference.v
	( $$(call PNR_EQUIV,$(PNR_ROOT)/$(1)/equiv,$(PNR_TOP_$(1)),$(abspath $(PNR_ROOT)/$(1)/equiv/reference.v),$(call PNR_ROUTED,$(1)),$(abspath $(PNR_ROOT)/$(1)/synth/stages),$(PNR_EQUIV_TIME_LIMIT),$(filter $(1),$(PNR_X_OPEN))) ) \
	  > $(PNR_ROOT)/$(1)/equiv/run.log 2>&1 \
	  || { tail -n 20 $(PNR_ROOT)/$(1)/equiv/run.log; echo "$(1): equivalence not proved"; exit 1; }
else
$(PNR_ROOT)/$(1)/equiv/sync_true.v: $(PNR_ROOT)/$(1)/synth/$(PNR_TOP_$(1)).v syn/pnr/sync_polarity.py
	mkdir -p $$(@D)
	python3 syn/pnr/sync_polarity.py $$< $$@ $(PNR_SYNC_$(1))

# The copy against the RTL, then the routed netlist against the copy.
$(PNR_ROOT)/$(1)/equiv/rtl.proved: $(PNR_ROOT)/$(1)/equiv/sync_true.v $(PNR_ROOT)/$(1)/equiv/reference.v
	rm -f $$@
	( $$(call PNR_EQUIV,$(PNR_ROOT)/$(1)/equiv,$(PNR_TOP_$(1)),$(abspath $(PNR_ROOT)/$(1)/equiv/reference.v),$(call PNR_COPY,$(1)),$(abspath $(PNR_ROOT)/$(1)/synth/stages),$(PNR_EQUIV_TIME_LIMIT),$(filter $(1),$(PNR_X_OPEN))) ) \
	  > $(PNR_ROOT)/$(1)/equiv/run.log 2>&1 \
	  || { tail -n 20 $(PNR_ROOT)/$(1)/equiv/run.log; echo "$(1): synthesized netlist not proved equal to the RTL"; exit 1; }
	touch $$@

.PHONY: pnr-equiv-synth-$(1)
pnr-equiv-synth-$(1): $(PNR_ROOT)/$(1)/equiv/rtl.proved

pnr-equiv-$(1): $(PNR_ROOT)/$(1)/flow.done $(PNR_ROOT)/$(1)/equiv/rtl.proved
	mkdir -p $(PNR_ROOT)/$(1)/equiv/paired
	( $$(call PNR_EQUIV_PAIRED,$(PNR_ROOT)/$(1)/equiv/paired,$(PNR_TOP_$(1)),$(call PNR_COPY,$(1)),$(call PNR_ROUTED,$(1)),$(PNR_EQUIV_TIME_LIMIT)) ) \
	  > $(PNR_ROOT)/$(1)/equiv/paired/run.log 2>&1 \
	  || { tail -n 20 $(PNR_ROOT)/$(1)/equiv/paired/run.log; echo "$(1): equivalence not proved"; exit 1; }
endif
	@echo "$(1): routed netlist equal to the RTL"

pnr-synth: $(PNR_ROOT)/$(1)/synth/$(PNR_TOP_$(1)).v
pnr-layout: $(PNR_ROOT)/$(1)/flow.done
pnr-check: pnr-check-$(1)
pnr-equiv: pnr-equiv-$(1)
endef

$(foreach layout,$(PNR_LAYOUTS),$(eval $(call PNR_RULES,$(layout))))

# PROOF BY HIERARCHY
# Where the proof of the whole block against its RTL does not conclude, the
# block is synthesized again with its units kept as modules with the ports of
# their RTL. Each unit is proved against its RTL module at the parameters the
# top passes on, the top's own glue against the top with the units as black
# boxes, and the netlist that was laid out against this one register by
# register (see doc/layout.rst).
PNR_UNITS_top := npa_regs npa_seq npa_tx npa_chan npa_dgen npa_sum npa_post npa_gate

PNR_UNIT_PARAMS_npa_regs := NCH CLK_PER_SAMPLE NBEAM ADC_W DLY_DEPTH NLAW
PNR_UNIT_PARAMS_npa_seq  := NCH CLK_PER_SAMPLE NBEAM NLAW
PNR_UNIT_PARAMS_npa_tx   := NCH CLK_PER_SAMPLE NBEAM
PNR_UNIT_PARAMS_npa_chan := NCH CLK_PER_SAMPLE ADC_W DLY_DEPTH
PNR_UNIT_PARAMS_npa_dgen := NCH NBEAM DLY_DEPTH NLAW
PNR_UNIT_PARAMS_npa_sum  := NCH
PNR_UNIT_PARAMS_npa_post := NBEAM CLK_PER_SAMPLE
PNR_UNIT_PARAMS_npa_gate := NBEAM

# Units whose proof takes as hints the stages of a synthesis of the unit alone.
# The check believes nothing in its hints, so these need not be of the netlist
# that is proved; the stages of the synthesis with the units kept are those of
# the whole design, which a check of one module can't read.
PNR_UNIT_HINTS_top := npa_chan

# $(call PNR_HIER,layout), the folder of the proof by hierarchy
PNR_HIER = $(PNR_ROOT)/$(1)/equiv-hier

# $(call PNR_UNIT_OPTIONS,layout,module), the options of the module's reference:
# the layout's values of the unit's parameters, or for the top all of them with
# the units as black boxes
PNR_UNIT_OPTIONS = $(if $(filter $(2),$(PNR_TOP_$(1))), \
  $(addprefix -G,$(PNR_PARAMS_$(1))) $(call PNR_BLACKBOX,$(PNR_UNITS_$(1))), \
  $(addprefix -G,$(filter $(addsuffix =%,$(PNR_UNIT_PARAMS_$(2))),$(PNR_PARAMS_$(1)))))

# $(call PNR_HIER_RULES,layout)
define PNR_HIER_RULES
$(PNR_ROOT)/$(1)/synth-hier/$(PNR_TOP_$(1)).v: $(RTL_F) $$(PNR_RTL) $(PNR_SDC) syn/pnr/pnr.mk
	rm -rf $(PNR_ROOT)/$(1)/synth-hier && mkdir -p $(PNR_ROOT)/$(1)/synth-hier
	$$(call PNR_SYNTH,$(PNR_TOP_$(1)),$(RTL_F),$$@,$(PNR_SDC),$(addprefix -G,$(PNR_PARAMS_$(1))) $$(call PNR_SYNTH_KEEP,$(PNR_UNITS_$(1)))) \
	  > $(PNR_ROOT)/$(1)/synth-hier/synth.log 2>&1 || { tail -n 20 $(PNR_ROOT)/$(1)/synth-hier/synth.log; rm -f $$@; exit 1; }
	@echo "$(1): $$$$($$(call PNR_SYNTH_CELLS,$(PNR_ROOT)/$(1)/synth-hier/run.json)) cells after synthesis with the units kept"

# Each module in a file of its own, the top's synchronizer flip-flops storing
# their true value, and all of them again in one file.
$(call PNR_HIER,$(1))/net.done: $(PNR_ROOT)/$(1)/synth-hier/$(PNR_TOP_$(1)).v syn/pnr/split_modules.py syn/pnr/sync_polarity.py
	rm -rf $(call PNR_HIER,$(1))/net $$@
	python3 syn/pnr/split_modules.py $$< $(call PNR_HIER,$(1))/net $(PNR_TOP_$(1)) $(PNR_UNITS_$(1))
	$(if $(PNR_SYNC_$(1)),python3 syn/pnr/sync_polarity.py $(call PNR_HIER,$(1))/net/$(PNR_TOP_$(1)).v \
	  $(call PNR_HIER,$(1))/net/sync_true.v $(PNR_SYNC_$(1)) \
	  && mv $(call PNR_HIER,$(1))/net/sync_true.v $(call PNR_HIER,$(1))/net/$(PNR_TOP_$(1)).v)
	cat $(foreach module,$(PNR_UNITS_$(1)) $(PNR_TOP_$(1)),$(call PNR_HIER,$(1))/net/$(module).v) \
	  > $(call PNR_HIER,$(1))/sync_true.v
	touch $$@

# The netlist that was laid out (its copy with true synchronizer flip-flops)
# against the one with the units kept. Registers that the flat synthesis
# removed or merged over the borders of the units stay in the other, so they
# do not pair one to one.
$(call PNR_HIER,$(1))/flat/proved: $(call PNR_HIER,$(1))/net.done $(PNR_ROOT)/$(1)/equiv/sync_true.v
	rm -f $$@ && mkdir -p $$(@D)
	( $$(call PNR_EQUIV_FREE,$(call PNR_HIER,$(1))/flat,$(PNR_TOP_$(1)),$(abspath $(call PNR_HIER,$(1))/sync_true.v),$(call PNR_COPY,$(1)),$(PNR_EQUIV_TIME_LIMIT),$(PNR_EQUIV_MEM_LIMIT)) ) \
	  > $$(@D)/run.log 2>&1 \
	  || { tail -n 20 $$(@D)/run.log; echo "$(1): netlist laid out not proved equal to the one with the units kept"; exit 1; }
	touch $$@

.PHONY: pnr-equiv-hier-$(1)
pnr-equiv-hier-$(1): $(foreach module,$(PNR_UNITS_$(1)) $(PNR_TOP_$(1)),$(call PNR_HIER,$(1))/$(module)/proved) \
  $(call PNR_HIER,$(1))/flat/proved
	@echo "$(1): netlist laid out equal to the RTL, unit by unit"
endef

# $(call PNR_UNIT_RULES,layout,module)
define PNR_UNIT_RULES
$(call PNR_HIER,$(1))/ref/$(2).v: $(RTL_F) $$(PNR_RTL) syn/pnr/pnr.mk
	mkdir -p $$(@D)
	$$(call PNR_REFERENCE,$(2),$(RTL_F),$$@,$$(call PNR_UNIT_OPTIONS,$(1),$(2))) \
	  > $$(@D)/$(2).log 2>&1 || { tail -n 20 $$(@D)/$(2).log; rm -f $$@; exit 1; }

ifneq ($(filter $(2),$(PNR_UNIT_HINTS_$(1))),)
$(call PNR_HIER,$(1))/hints/$(2)/$(2).v: $(RTL_F) $$(PNR_RTL) $(PNR_SDC) syn/pnr/pnr.mk
	rm -rf $$(@D) && mkdir -p $$(@D)
	$$(call PNR_SYNTH,$(2),$(RTL_F),$$@,$(PNR_SDC),$$(call PNR_UNIT_OPTIONS,$(1),$(2))) \
	  > $$(@D)/synth.log 2>&1 || { tail -n 20 $$(@D)/synth.log; rm -f $$@; exit 1; }

$(call PNR_HIER,$(1))/$(2)/proved: $(call PNR_HIER,$(1))/hints/$(2)/$(2).v
endif

$(call PNR_HIER,$(1))/$(2)/proved: $(call PNR_HIER,$(1))/net.done $(call PNR_HIER,$(1))/ref/$(2).v
	rm -f $$@ && mkdir -p $$(@D)
	( $$(call PNR_EQUIV,$(call PNR_HIER,$(1))/$(2),$(2),$(abspath $(call PNR_HIER,$(1))/ref/$(2).v),$(abspath $(call PNR_HIER,$(1))/net/$(2).v),$(if $(filter $(2),$(PNR_UNIT_HINTS_$(1))),$(abspath $(call PNR_HIER,$(1))/hints/$(2)/stages)),$(PNR_EQUIV_TIME_LIMIT),$(filter $(1),$(PNR_X_OPEN))) ) \
	  > $$(@D)/run.log 2>&1 \
	  || { tail -n 20 $$(@D)/run.log; echo "$(1): module $(2) not proved equal to its RTL"; exit 1; }
	touch $$@
endef

$(foreach layout,$(PNR_LAYOUTS),$(if $(PNR_UNITS_$(layout)), \
  $(eval $(call PNR_HIER_RULES,$(layout))) \
  $(foreach module,$(PNR_UNITS_$(layout)) $(PNR_TOP_$(layout)),$(eval $(call PNR_UNIT_RULES,$(layout),$(module))))))
