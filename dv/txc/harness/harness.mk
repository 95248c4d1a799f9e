TXC_SIM_DIR     := dv/txc/harness
TXC_SIM_BIN     := $(BUILD_DIR)/npa_txc_sim
TXC_SIM_SRCS    := $(TXC_SIM_DIR)/npa_txc_sim.cpp
TXC_SIM_DEFINES := -DNPA_NCH=$(NCH) -DNPA_DAC_W=$(DAC_W) -DNPA_WAVE_DEPTH=$(WAVE_DEPTH) -DNPA_NWAVE=$(NWAVE) \
                   -DNPA_NLAW=$(NLAW) -DNPA_CPS=$(CLK_PER_SAMPLE)
TXC_SIM_CFLAGS  := -std=c++17 -O2 -Wall -Wextra -Isw $(TXC_MODEL_INC) $(TXC_SIM_DEFINES)
TXC_LAWS        := model/txc_laws.py
TXC_REF         := dv/txc/scipy/npa_txc_ref.py
TXC_BUILD_ARGS  := --nch $(NCH) --dac-bits $(DAC_W) --wave-depth $(WAVE_DEPTH) --nwave $(NWAVE) --nlaw $(NLAW)

# The default build's binary is also placed at build/npa_txc_sim.
TXC_SIM_DEFAULT := txc_n64_w12_d1024_v8_l256_c4

# SWEEP RUNS
# The default build runs the full runs, every other build the corner runs, which
# fit sixteen elements, 256-sample waveforms, two descriptors and 32 laws.
TXC_RUNS_ALL := $(basename $(notdir $(wildcard dv/tests/cases/txc_*.run)))
TXC_RUNS     ?= $(if $(filter $(TXC_SIM_DEFAULT),$(CONFIG)),$(filter-out txc_corner_%,$(TXC_RUNS_ALL)),$(filter txc_corner_%,$(TXC_RUNS_ALL)))
TXC_RUN_DIR  := $(BUILD_DIR)/txc_runs
TXC_RUN_JOBS ?= 2

# The output error target holds from DAC_W 12 up; narrower words get their figure only.
TXC_ERROR_TARGET := $(if $(filter 8 9 10 11,$(DAC_W)),,66)

TEST_TARGETS += txc-sweep-test

.PHONY: txc-sim txc-sweep-test

$(TXC_SIM_BIN): $(TXC_SIM_SRCS) $(TXC_MODEL_HDRS) $(TXC_MODEL_LIB) sw/npa_txc_regs.h
	@mkdir -p $(@D)
	g++ $(TXC_SIM_CFLAGS) $(TXC_SIM_SRCS) $(TXC_MODEL_LIB) -o $@

txc-sim: $(TXC_SIM_BIN)
ifeq ($(CONFIG),$(TXC_SIM_DEFAULT))
	ln -sfn $(CONFIG)/npa_txc_sim build/npa_txc_sim
endif

# One run: laws and register writes from the script, the sweep on the model, then
# the figures. Arguments: run name and folder.
TXC_RUN_ONE = python3 $(TXC_LAWS) $(TXC_BUILD_ARGS) $$(cat dv/tests/cases/$(1).run) --out $(2)/$(1).json --regs $(2)/$(1).regs && $(TXC_SIM_BIN) --regs $(2)/$(1).regs --dump $(2)/$(1) && python3 $(TXC_REF) --laws $(2)/$(1).json --dump $(2)/$(1)

# Every run reports in order. A run fails on a refused write, a counter or error
# bit of an unclean sweep, a shot out of sequence or off the shortest period, an
# enable outside its window, or a crash. The three targets hold for the worst run,
# and a miss fails unless dv/known_issues.tsv lists it for this build.
txc-sweep-test: $(TXC_SIM_BIN)
	@mkdir -p $(TXC_RUN_DIR)
	@if [ -z "$(strip $(TXC_RUNS))" ]; then echo "no transmit sweep runs are defined" >&2; exit 1; fi
	@rm -f $(addprefix $(TXC_RUN_DIR)/,$(addsuffix .status,$(TXC_RUNS)))
	@printf '%s\n' $(TXC_RUNS) | xargs -P $(TXC_RUN_JOBS) -I {} sh -c \
	  'begin=$$(date +%s); { $(call TXC_RUN_ONE,{},$(TXC_RUN_DIR)); } > $(TXC_RUN_DIR)/{}.log 2>&1; \
	   echo $$? $$(( $$(date +%s) - begin )) > $(TXC_RUN_DIR)/{}.status'
	@status=0; error=; delay=; focus=; missing=0; for run in $(TXC_RUNS); do \
	  read code seconds < $(TXC_RUN_DIR)/$$run.status || code=1; \
	  echo "=== run $$run ($${seconds:-?} s)"; \
	  if [ "$$code" != 0 ]; then \
	    status=1; missing=1; tail -n 20 $(TXC_RUN_DIR)/$$run.log; echo "=== run $$run FAILED, log in $(TXC_RUN_DIR)/$$run.log"; continue; \
	  fi; \
	  grep -E '^(Sweep|Waveform [0-9]+):' $(TXC_RUN_DIR)/$$run.log; \
	  e=$$(sed -n 's/^txc-error: //p' $(TXC_RUN_DIR)/$$run.log); \
	  d=$$(sed -n 's/^txc-delay: //p' $(TXC_RUN_DIR)/$$run.log); \
	  f=$$(sed -n 's/^txc-focus: //p' $(TXC_RUN_DIR)/$$run.log); \
	  if [ -z "$$e" ] || [ -z "$$d" ] || [ -z "$$f" ]; then status=1; missing=1; echo "=== run $$run gave no figures"; continue; fi; \
	  echo "Output error $$e dB below full scale RMS, delay error $$d cycle, focus error $$f cycle"; \
	  if [ -z "$$error" ] || awk "BEGIN { exit !($$e < $$error) }"; then error=$$e; fi; \
	  if [ -z "$$delay" ] || awk "BEGIN { exit !($$d > $$delay) }"; then delay=$$d; fi; \
	  if [ -z "$$focus" ] || awk "BEGIN { exit !($$f > $$focus) }"; then focus=$$f; fi; \
	done; \
	if [ $$missing = 1 ]; then echo "Figures: a run gave none, so no target is met: FAIL"; exit 1; fi; \
	verdict() { \
	  if awk "BEGIN { exit !($$3) }"; then echo "$$2: PASS"; \
	  elif grep -q "^$$1	$(CONFIG)	" dv/known_issues.tsv; then echo "$$2: FAIL (known issue)"; \
	  else echo "$$2: FAIL"; status=1; fi; \
	}; \
	if [ -n "$(TXC_ERROR_TARGET)" ]; then \
	  verdict txc-error-target "Output error over all runs: worst $$error dB below full scale RMS, target $(TXC_ERROR_TARGET) dB" "$$error >= $(TXC_ERROR_TARGET)"; \
	else \
	  echo "Output error over all runs: worst $$error dB below full scale RMS at DAC_W $(DAC_W), no target"; \
	fi; \
	verdict txc-delay-target "Delay error over all runs: worst $$delay cycle, target 0.0390625 cycle (1/32 + 1/128)" "$$delay <= 0.0390625"; \
	verdict txc-focus-target "Focus error over all runs: worst $$focus cycle, target 0.0625 cycle (1/16)" "$$focus <= 0.0625"; \
	exit $$status
