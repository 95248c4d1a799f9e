# TFM TOP-LEVEL TESTBENCH
TB_DIR       := dv/tfm/tb
TB_TOP       := npa_tfm_tb
TB_BUILD     := $(BUILD_DIR)/tb
TB_F         := $(TB_BUILD)/npa_tfm_tb.f
TB_SOURCES   := $(TB_DIR)/npa_tfm_model_dpi_pkg.sv $(TB_DIR)/npa_tfm_tb_if.sv \
                    $(TB_DIR)/npa_tfm_tb_env.sv $(TB_DIR)/npa_tfm_tb_tests.sv \
                    $(TB_DIR)/npa_tfm_tb.sv
TB_INCLUDES  := $(wildcard $(TB_DIR)/*.svh)
TB_C_SOURCES := $(TFM_MODEL_SRCS) dv/tfm/dpi/npa_tfm_model_dpi.cpp
TB_C_HEADERS := $(TFM_MODEL_HDRS)
TB_RTL        = $(filter %.sv,$(shell cat $(RTL_F)))
TB_SIMS      ?= sim verilator
TB_TIME_LIMIT ?= 1200

# Tests and their fixed seeds. The throughput test runs full-size shots, which
# only Verilator runs within the time limit.
TB_TESTS ?= t_tfm_regs t_tfm_random t_tfm_backpressure t_tfm_errors t_tfm_overrun \
                t_tfm_one_tx t_tfm_stall_last t_tfm_slow_stream t_tfm_commit_in_frame \
                t_tfm_reset_alone t_tfm_reset_traffic t_tfm_reset_first t_tfm_random_init \
                t_tfm_abort_full \
                t_tfm_abort_drop t_tfm_abort_process t_tfm_abort_last_beat \
                t_tfm_period_narrow t_tfm_period_wide t_tfm_commit_check \
                t_tfm_full_scale t_tfm_wdog t_tfm_read_before t_tfm_read_last t_tfm_phase_limit \
                t_tfm_read_edge t_tfm_aperture_empty t_tfm_aperture_tx t_tfm_throughput \
                t_tfm_commit_frames t_tfm_commit_trims t_tfm_disarm_fire t_tfm_trigger_period \
                t_tfm_status_reads t_tfm_clear_on_event t_tfm_delay_extremes
TB_VERILATOR_ONLY := t_tfm_throughput t_tfm_delay_extremes
TB_SEED = $(shell echo $(1) | cksum | cut -c1-5)

# SIMULATOR
TB_SIM_OPTIONS = $(foreach name,$(TOP_PARAM_NAMES),$(call SIM_PARAM,$(name)=$($(name)))) \
  $(call SIM_C_INCLUDE,model) $(call SIM_C_INCLUDE,model/tfm) \
  +TEST=$(1) +SEED=$(call TB_SEED,$(1)) \
  $(if $(filter t_tfm_random_init,$(1)),$(call SIM_RANDOM_INIT,$(TOP),$(call TB_SEED,$(1))))

# VERILATOR
TB_VL_DIR   := $(TB_BUILD)/verilator
TB_VL_BIN   := $(TB_VL_DIR)/V$(TB_TOP)
TB_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --x-initial unique --x-assign unique
TB_VL_RUN    = +TEST=$(1) +SEED=$(call TB_SEED,$(1)) +verilator+seed+$(call TB_SEED,$(1)) \
  +verilator+error+limit+100 $(if $(filter t_tfm_random_init,$(1)),+verilator+rand+reset+2)

TB_RESULTS := \
  $(if $(filter sim,$(TB_SIMS)),$(addprefix $(TB_BUILD)/sim/,$(addsuffix .result,$(filter-out $(TB_VERILATOR_ONLY),$(TB_TESTS))))) \
  $(if $(filter verilator,$(TB_SIMS)),$(addprefix $(TB_BUILD)/verilator/,$(addsuffix .result,$(TB_TESTS))))

TEST_TARGETS += tb-test

.PHONY: tb-test tb-build-verilator tb-always

tb-always:

# The assertion checkers of the proofs are bound into the block here too.
$(TB_F): $(TB_DIR)/tb.mk $(RTL_F) formal/tfm/sva.f
	@mkdir -p $(@D)
	printf '%s\n' "-f $(RTL_F)" "-f formal/tfm/sva.f" "+incdir+$(TB_DIR)" $(TB_SOURCES) > $@

# A failed build leaves no binary, so every test of that simulator reports FAIL.
$(TB_VL_BIN): $(TB_F) $(TB_SOURCES) $(TB_INCLUDES) $(shell cat formal/tfm/sva.f) $(TB_C_SOURCES) $(TB_C_HEADERS) $(TB_RTL)
	@mkdir -p $(TB_VL_DIR)
	@rm -f $@
	@verilator $(TB_VL_FLAGS) --top-module $(TB_TOP) $(TOP_PARAMS) -f $(TB_F) $(TB_C_SOURCES) \
	  -CFLAGS "-I$(CURDIR)/model -I$(CURDIR)/model/tfm -std=c++17 -O2" -Mdir $(TB_VL_DIR) -j 4 \
	  -o V$(TB_TOP) > $(TB_VL_DIR)/build.log 2>&1 || { tail -n 30 $(TB_VL_DIR)/build.log; rm -f $@; }

tb-build-verilator: $(TB_VL_BIN)

# Each run writes one line to its result file. A run passes only when it exits
# with 0 and prints its own PASS line.
$(TB_BUILD)/sim/%.result: $(TB_F) tb-always
	@mkdir -p $(@D)
	@if timeout $(TB_TIME_LIMIT) $(call SIM_RUN,$(TB_F),$(TB_C_SOURCES),$(TB_TOP),$(call TB_SEED,$*),$(call TB_SIM_OPTIONS,$*)) \
	    > $(@D)/$*.log 2>&1 && grep -q "PASS $* seed" $(@D)/$*.log; then \
	  echo "PASS simulator $*" > $@; \
	else \
	  echo "FAIL simulator $* (log $(@D)/$*.log)" > $@; \
	fi

# Under the raised error limit Verilator goes on past a failed assertion and still exits
# with 0, so a run also fails on any error line in its log.
$(TB_BUILD)/verilator/%.result: $(TB_VL_BIN) tb-always
	@mkdir -p $(@D)
	@if [ -x $(TB_VL_BIN) ] && timeout $(TB_TIME_LIMIT) $(TB_VL_BIN) $(call TB_VL_RUN,$*) \
	    > $(@D)/$*.log 2>&1 && grep -q "PASS $* seed" $(@D)/$*.log \
	    && ! grep -q '%Error' $(@D)/$*.log; then \
	  echo "PASS verilator $*" > $@; \
	else \
	  echo "FAIL verilator $* (log $(@D)/$*.log)" > $@; \
	fi

# A failing test listed in dv/known_issues.tsv for this build is reported but
# does not fail the target.
tb-test: $(TB_RESULTS)
	@cat $(TB_RESULTS)
	@passed=$$(cat $(TB_RESULTS) | grep -c '^PASS'); \
	failed=0; known=0; \
	for test in $$(cat $(TB_RESULTS) | grep -v '^PASS' | awk '{print $$3}'); do \
	  if grep -qE "^test:$$test	(all|$(CONFIG))	" dv/known_issues.tsv; then known=$$((known + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "tb: $$known failing tests are listed known issues"; \
	echo "tb: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Compile only, for the mutant runs: a mutant that does not compile is no kill.
.PHONY: sim-elab
sim-elab: $(TB_F)
	$(call SIM_ELAB,$(TB_F),$(TB_TOP),$(foreach name,$(TOP_PARAM_NAMES),$(call SIM_PARAM,$(name)=$($(name)))))

# Figures that the throughput and period tests print, from their own runs
TB_FIGURE_RESULTS := $(filter %/t_tfm_throughput.result %/t_tfm_period_narrow.result \
                       %/t_tfm_period_wide.result,$(TB_RESULTS))

.PHONY: tfm-figures
tfm-figures: $(TB_FIGURE_RESULTS)
	@cat $^
	@! grep -q '^FAIL' $^
	@grep -h '^figure' $(patsubst %.result,%.log,$^) || { echo "no figures in the logs" >&2; exit 1; }
