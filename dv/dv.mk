# TOP-LEVEL TESTBENCH
TB_TOP           := npa_tb
TB_BUILD         := $(BUILD_DIR)/tb
TB_F             := $(TB_BUILD)/npa_tb.f
TB_SOURCES       := dv/tb/npa_post_norm_check.sv dv/tb/npa_model_dpi_pkg.sv dv/tb/npa_tb_pkg.sv dv/tb/npa_tb_if.sv \
                    dv/tb/npa_tb_env.sv dv/tb/npa_tb_tests.sv dv/tb/npa_tb.sv
TB_MODEL_SOURCES := $(wildcard model/*.cpp) dv/dpi/npa_model_dpi.cpp
TB_MODEL_HEADERS := $(wildcard model/*.h)
TB_RTL_SOURCES    = $(filter %.sv,$(shell cat $(RTL_F)))
TB_TESTS         := t_regs t_sweep_int t_decim_env t_reset_traffic t_random_init t_overrun t_stall \
                    t_abort t_skip t_trig_ext t_strobe_err
TB_SIMS          ?= sim verilator
TB_INCLUDES      := dv/tb/npa_tb_tests_sweep.svh dv/tb/npa_tb_tests_echo.svh \
                    dv/tb/npa_tb_tests_corner.svh dv/tb/npa_tb_tests_tof.svh \
                    dv/tb/npa_tb_tests_regs.svh dv/tb/npa_tb_tests_cover.svh \
                    dv/tb/npa_tb_tests_events.svh

include dv/tb/tests_sweep.mk
include dv/tb/tests_echo.mk
include dv/tb/tests_corner.mk
include dv/tb/tests_tof.mk
include dv/tb/tests_regs.mk
include dv/tb/tests_cover.mk
include dv/tb/tests_events.mk
include dv/tb/tests_seq.mk
include dv/tb/tests_shots.mk
TB_TIME_LIMIT    ?= 1200

# Fixed seed of each test
TB_SEED_t_regs          := 11
TB_SEED_t_sweep_int     := 23
TB_SEED_t_decim_env     := 37
TB_SEED_t_reset_traffic := 41
TB_SEED_t_random_init   := 53
TB_SEED_t_overrun       := 67
TB_SEED_t_stall         := 79
TB_SEED_t_abort         := 83
TB_SEED_t_skip          := 89
TB_SEED_t_trig_ext      := 97
TB_SEED_t_strobe_err    := 101

# SIMULATOR
# $(call TB_SIM_OPTIONS,test)
TB_SIM_OPTIONS = $(foreach name,$(TOP_PARAM_NAMES),$(call SIM_PARAM,$(name)=$($(name)))) \
  $(call SIM_C_INCLUDE,model) +TEST=$(1) +SEED=$(TB_SEED_$(1)) \
  $(if $(filter t_random_init,$(1)),$(call SIM_RANDOM_INIT,$(TOP),$(TB_SEED_$(1))))

# VERILATOR
# The random start state of t_random_init comes from the run options, so one
# build serves every test.
TB_VL_DIR   := $(TB_BUILD)/verilator
TB_VL_BIN   := $(TB_VL_DIR)/V$(TB_TOP)
# The generated model compiles at -O1 rather than Verilator's -Os, which took more
# than two and a half times as long on its largest files (over 72 s against 29 s).
# With -j 2 Verilator joins the files into two units, and one core waited about
# five minutes on the larger one, so they are joined into 16 instead.
TB_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-initial unique --x-assign unique -MAKEFLAGS OPT_FAST=-O1 --output-groups 16
TB_VL_RUN   = +TEST=$(1) +SEED=$(TB_SEED_$(1)) +verilator+seed+$(TB_SEED_$(1)) \
  +verilator+error+limit+100 $(if $(filter t_random_init,$(1)),+verilator+rand+reset+2)

# A long test runs in Verilator alone whenever Verilator is among the simulators.
TB_VERILATOR_ONLY := t_throughput
TB_SIM_TESTS       = $(if $(filter verilator,$(TB_SIMS)),$(filter-out $(TB_VERILATOR_ONLY),$(TB_TESTS)),$(TB_TESTS))

TB_RESULTS := $(foreach sim,$(TB_SIMS),$(addprefix $(TB_BUILD)/$(sim)/,\
  $(addsuffix .result,$(if $(filter sim,$(sim)),$(TB_SIM_TESTS),$(TB_TESTS)))))

TEST_TARGETS += tb-test

.PHONY: tb-test tb-build-verilator tb-always

tb-always:

$(TB_BUILD):
	mkdir -p $@

$(TB_F): dv/dv.mk $(RTL_F) formal/sva.f | $(TB_BUILD)
	printf '%s\n' "-f $(RTL_F)" "-f formal/sva.f" "+incdir+dv/tb" $(TB_SOURCES) > $@

# A failed build leaves no binary, so every test of that simulator reports FAIL.
$(TB_VL_BIN): $(TB_F) $(TB_SOURCES) $(TB_INCLUDES) $(shell cat formal/sva.f) $(TB_MODEL_SOURCES) $(TB_MODEL_HEADERS) $(TB_RTL_SOURCES)
	@mkdir -p $(TB_VL_DIR)
	@rm -f $@
	@verilator $(TB_VL_FLAGS) --top-module $(TB_TOP) $(TOP_PARAMS) -f $(TB_F) $(TB_MODEL_SOURCES) \
	  -CFLAGS "-I$(CURDIR)/model -std=c++17" -Mdir $(TB_VL_DIR) -j $(NPROC) -o V$(TB_TOP) \
	  > $(TB_VL_DIR)/build.log 2>&1 || { tail -n 30 $(TB_VL_DIR)/build.log; rm -f $@; }

tb-build-verilator: $(TB_VL_BIN)

# Each run writes one line to its result file. A run passes only when it
# exits with 0 and prints its own PASS line.
$(TB_BUILD)/sim/%.result: $(TB_F) tb-always
	@mkdir -p $(@D)
	@if timeout $(TB_TIME_LIMIT) $(call SIM_RUN,$(TB_F),$(TB_MODEL_SOURCES),$(TB_TOP),$(TB_SEED_$*),$(call TB_SIM_OPTIONS,$*)) \
	    > $(@D)/$*.log 2>&1 && grep -q "PASS $* seed" $(@D)/$*.log; then \
	  echo "PASS simulator $*" > $@; \
	else \
	  echo "FAIL simulator $* (log $(@D)/$*.log)" > $@; \
	fi

# With TB_VL_COVERAGE=1 the coverage runs stand for these (dv/coverage/coverage.mk).
TB_VL_COVERAGE ?=

# Under the raised error limit Verilator goes on past a failed assertion and still exits
# with 0, so a run also fails on any error line in its log.
ifneq ($(TB_VL_COVERAGE),1)
$(TB_BUILD)/verilator/%.result: $(TB_VL_BIN) tb-always
	@mkdir -p $(@D)
	@if [ -x $(TB_VL_BIN) ] && timeout $(TB_TIME_LIMIT) $(TB_VL_BIN) $(call TB_VL_RUN,$*) \
	    > $(@D)/$*.log 2>&1 && grep -q "PASS $* seed" $(@D)/$*.log \
	    && ! grep -q '%Error' $(@D)/$*.log; then \
	  echo "PASS verilator $*" > $@; \
	else \
	  echo "FAIL verilator $* (log $(@D)/$*.log)" > $@; \
	fi
endif

# A failing test listed in dv/known_issues.tsv is reported but does not fail
# the target.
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
