# TFM TOP-LEVEL TESTBENCH
TFM_TB_DIR       := dv/tfm/tb
TFM_TB_TOP       := npa_tfm_tb
TFM_TB_BUILD     := $(BUILD_DIR)/tfm_tb
TFM_TB_F         := $(TFM_TB_BUILD)/npa_tfm_tb.f
TFM_TB_SOURCES   := $(TFM_TB_DIR)/npa_tfm_model_dpi_pkg.sv $(TFM_TB_DIR)/npa_tfm_tb_if.sv \
                    $(TFM_TB_DIR)/npa_tfm_tb_env.sv $(TFM_TB_DIR)/npa_tfm_tb_tests.sv \
                    $(TFM_TB_DIR)/npa_tfm_tb.sv
TFM_TB_INCLUDES  := $(wildcard $(TFM_TB_DIR)/*.svh)
TFM_TB_C_SOURCES := $(TFM_MODEL_SRCS) dv/tfm/dpi/npa_tfm_model_dpi.cpp
TFM_TB_C_HEADERS := $(TFM_MODEL_HDRS)
TFM_TB_RTL        = $(filter %.sv,$(shell cat $(RTL_F)))
TFM_TB_SIMS      ?= sim verilator
TFM_TB_TIME_LIMIT ?= 1200

# Tests and their fixed seeds. The throughput test runs full-size shots, which
# only Verilator runs within the time limit.
TFM_TB_TESTS := t_tfm_regs t_tfm_random t_tfm_backpressure t_tfm_errors t_tfm_overrun \
                t_tfm_one_tx t_tfm_stall_last t_tfm_commit_in_frame t_tfm_reset_alone \
                t_tfm_reset_traffic t_tfm_reset_first t_tfm_random_init t_tfm_abort_full \
                t_tfm_abort_drop t_tfm_period_narrow t_tfm_period_wide t_tfm_commit_check \
                t_tfm_full_scale t_tfm_wdog t_tfm_read_before t_tfm_read_last t_tfm_phase_limit \
                t_tfm_read_edge t_tfm_aperture_empty t_tfm_aperture_tx t_tfm_throughput
TFM_TB_VERILATOR_ONLY := t_tfm_throughput
TFM_TB_SEED = $(shell echo $(1) | cksum | cut -c1-5)

# SIMULATOR
TFM_TB_SIM_OPTIONS = $(foreach name,$(TOP_PARAM_NAMES),$(call SIM_PARAM,$(name)=$($(name)))) \
  $(call SIM_C_INCLUDE,model) $(call SIM_C_INCLUDE,model/tfm) \
  +TEST=$(1) +SEED=$(call TFM_TB_SEED,$(1)) \
  $(if $(filter t_tfm_random_init,$(1)),$(call SIM_RANDOM_INIT,$(TOP),$(call TFM_TB_SEED,$(1))))

# VERILATOR
TFM_TB_VL_DIR   := $(TFM_TB_BUILD)/verilator
TFM_TB_VL_BIN   := $(TFM_TB_VL_DIR)/V$(TFM_TB_TOP)
TFM_TB_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --x-initial unique --x-assign unique
TFM_TB_VL_RUN    = +TEST=$(1) +SEED=$(call TFM_TB_SEED,$(1)) +verilator+seed+$(call TFM_TB_SEED,$(1)) \
  +verilator+error+limit+100 $(if $(filter t_tfm_random_init,$(1)),+verilator+rand+reset+2)

TFM_TB_RESULTS := \
  $(if $(filter sim,$(TFM_TB_SIMS)),$(addprefix $(TFM_TB_BUILD)/sim/,$(addsuffix .result,$(filter-out $(TFM_TB_VERILATOR_ONLY),$(TFM_TB_TESTS))))) \
  $(if $(filter verilator,$(TFM_TB_SIMS)),$(addprefix $(TFM_TB_BUILD)/verilator/,$(addsuffix .result,$(TFM_TB_TESTS))))

TEST_TARGETS += tfm-tb-test

.PHONY: tfm-tb-test tfm-tb-build-verilator tfm-tb-always

tfm-tb-always:

$(TFM_TB_F): $(TFM_TB_DIR)/tb.mk $(RTL_F)
	@mkdir -p $(@D)
	printf '%s\n' "-f $(RTL_F)" "+incdir+$(TFM_TB_DIR)" $(TFM_TB_SOURCES) > $@

# A failed build leaves no binary, so every test of that simulator reports FAIL.
$(TFM_TB_VL_BIN): $(TFM_TB_F) $(TFM_TB_SOURCES) $(TFM_TB_INCLUDES) $(TFM_TB_C_SOURCES) $(TFM_TB_C_HEADERS) $(TFM_TB_RTL)
	@mkdir -p $(TFM_TB_VL_DIR)
	@rm -f $@
	@verilator $(TFM_TB_VL_FLAGS) --top-module $(TFM_TB_TOP) $(TOP_PARAMS) -f $(TFM_TB_F) $(TFM_TB_C_SOURCES) \
	  -CFLAGS "-I$(CURDIR)/model -I$(CURDIR)/model/tfm -std=c++17 -O2" -Mdir $(TFM_TB_VL_DIR) -j 4 \
	  -o V$(TFM_TB_TOP) > $(TFM_TB_VL_DIR)/build.log 2>&1 || { tail -n 30 $(TFM_TB_VL_DIR)/build.log; rm -f $@; }

tfm-tb-build-verilator: $(TFM_TB_VL_BIN)

# Each run writes one line to its result file. A run passes only when it exits
# with 0 and prints its own PASS line.
$(TFM_TB_BUILD)/sim/%.result: $(TFM_TB_F) tfm-tb-always
	@mkdir -p $(@D)
	@if timeout $(TFM_TB_TIME_LIMIT) $(call SIM_RUN,$(TFM_TB_F),$(TFM_TB_C_SOURCES),$(TFM_TB_TOP),$(call TFM_TB_SEED,$*),$(call TFM_TB_SIM_OPTIONS,$*)) \
	    > $(@D)/$*.log 2>&1 && grep -q "PASS $* seed" $(@D)/$*.log; then \
	  echo "PASS simulator $*" > $@; \
	else \
	  echo "FAIL simulator $* (log $(@D)/$*.log)" > $@; \
	fi

$(TFM_TB_BUILD)/verilator/%.result: $(TFM_TB_VL_BIN) tfm-tb-always
	@mkdir -p $(@D)
	@if [ -x $(TFM_TB_VL_BIN) ] && timeout $(TFM_TB_TIME_LIMIT) $(TFM_TB_VL_BIN) $(call TFM_TB_VL_RUN,$*) \
	    > $(@D)/$*.log 2>&1 && grep -q "PASS $* seed" $(@D)/$*.log; then \
	  echo "PASS verilator $*" > $@; \
	else \
	  echo "FAIL verilator $* (log $(@D)/$*.log)" > $@; \
	fi

# A failing test listed in dv/known_issues.tsv for this build is reported but
# does not fail the target.
tfm-tb-test: $(TFM_TB_RESULTS)
	@cat $(TFM_TB_RESULTS)
	@passed=$$(cat $(TFM_TB_RESULTS) | grep -c '^PASS'); \
	failed=0; known=0; \
	for test in $$(cat $(TFM_TB_RESULTS) | grep -v '^PASS' | awk '{print $$3}'); do \
	  if grep -qE "^test:$$test	(all|$(CONFIG))	" dv/known_issues.tsv; then known=$$((known + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "tfm tb: $$known failing tests are listed known issues"; \
	echo "tfm tb: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Figures that the throughput and period tests print
.PHONY: tfm-figures
tfm-figures: $(TFM_TB_RESULTS)
	@grep -h '^figure' $(TFM_TB_BUILD)/*/*.log || { echo "no figures in the logs" >&2; exit 1; }
