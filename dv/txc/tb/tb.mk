# TRANSMIT BEAMFORMER TOP-LEVEL TESTBENCH
TB_DIR       := dv/txc/tb
TB_TOP       := npa_txc_tb
TB_BUILD     := $(BUILD_DIR)/tb
TB_F         := $(TB_BUILD)/npa_txc_tb.f
TB_SOURCES   := $(TB_DIR)/npa_txc_model_dpi_pkg.sv $(TB_DIR)/npa_txc_regs_pkg.sv \
                    $(TB_DIR)/npa_txc_tb_if.sv $(TB_DIR)/npa_txc_tb_env.sv \
                    $(TB_DIR)/npa_txc_tb_tests.sv $(TB_DIR)/npa_txc_tb.sv
TB_INCLUDES  := $(wildcard $(TB_DIR)/*.svh)
TB_C_SOURCES := $(TXC_MODEL_SRCS) dv/txc/dpi/npa_txc_model_dpi.cpp
TB_C_HEADERS := $(TXC_MODEL_HDRS)
TB_RTL        = $(filter %.sv,$(shell cat $(RTL_F)))
TB_SIMS      ?= sim verilator
TB_TIME_LIMIT ?= 1200

# Tests and their fixed seeds. The throughput test runs a whole sweep of
# full-length shots, which only Verilator runs within the time limit.
TB_TESTS ?= t_txc_regs t_txc_data_ports t_txc_single t_txc_continuous t_txc_golay t_txc_random \
            t_txc_backpressure t_txc_errors t_txc_overrun t_txc_watchdog t_txc_wdog_trigger t_txc_held_arm t_txc_bank_skip \
            t_txc_law_in_use t_txc_wave_armed t_txc_reset_alone t_txc_reset_traffic \
            t_txc_reset_first t_txc_random_init t_txc_abort_setup t_txc_abort_wait \
            t_txc_abort_play t_txc_reset_setup t_txc_reset_wait t_txc_reset_play \
            t_txc_abort_quiet t_txc_max_delay t_txc_phase15 t_txc_one_sample t_txc_weights \
            t_txc_overshoot t_txc_short_shot t_txc_trig_at_end t_txc_trig_after_arm \
            t_txc_swap_mid t_txc_en_edges t_txc_meet \
            t_txc_stop_edges t_txc_law_readback t_txc_throughput
TB_VERILATOR_ONLY := t_txc_throughput
TB_SEED = $(shell echo $(1) | cksum | cut -c1-5)

# SIMULATOR
TB_SIM_OPTIONS = $(foreach name,$(TOP_PARAM_NAMES),$(call SIM_PARAM,$(name)=$($(name)))) \
  $(call SIM_C_INCLUDE,model/txc) \
  +TEST=$(1) +SEED=$(call TB_SEED,$(1)) \
  $(if $(filter t_txc_random_init,$(1)),$(call SIM_RANDOM_INIT,$(TOP),$(call TB_SEED,$(1))))

# VERILATOR
TB_VL_DIR   := $(TB_BUILD)/verilator
TB_VL_BIN   := $(TB_VL_DIR)/V$(TB_TOP)
TB_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --x-initial unique --x-assign unique
TB_VL_RUN    = +TEST=$(1) +SEED=$(call TB_SEED,$(1)) +verilator+seed+$(call TB_SEED,$(1)) \
  +verilator+error+limit+100 $(if $(filter t_txc_random_init,$(1)),+verilator+rand+reset+2)

TB_RESULTS := \
  $(if $(filter sim,$(TB_SIMS)),$(addprefix $(TB_BUILD)/sim/,$(addsuffix .result,$(filter-out $(TB_VERILATOR_ONLY),$(TB_TESTS))))) \
  $(if $(filter verilator,$(TB_SIMS)),$(addprefix $(TB_BUILD)/verilator/,$(addsuffix .result,$(TB_TESTS))))

TEST_TARGETS += tb-test

.PHONY: tb-test tb-build-verilator tb-always

tb-always:

$(TB_F): $(TB_DIR)/tb.mk $(RTL_F) formal/txc/sva.f
	@mkdir -p $(@D)
	printf '%s\n' "-f $(RTL_F)" "-f formal/txc/sva.f" "+incdir+$(TB_DIR)" $(TB_SOURCES) > $@

# A failed build leaves no binary, so every test of that simulator reports FAIL.
$(TB_VL_BIN): $(TB_F) $(TB_SOURCES) $(TB_INCLUDES) $(shell cat formal/txc/sva.f) $(TB_C_SOURCES) $(TB_C_HEADERS) $(TB_RTL)
	@mkdir -p $(TB_VL_DIR)
	@rm -f $@
	@verilator $(TB_VL_FLAGS) --top-module $(TB_TOP) $(TOP_PARAMS) -f $(TB_F) $(TB_C_SOURCES) \
	  -CFLAGS "-I$(CURDIR)/model/txc -std=c++17 -O2" -Mdir $(TB_VL_DIR) -j 4 \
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
