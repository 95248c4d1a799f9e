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
