HARNESS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
HARNESS_ROOT := $(abspath $(HARNESS_DIR)/../..)
BUILD_DIR ?= build

# SCENE HARNESS
HARNESS_SRCS := $(addprefix $(HARNESS_DIR)/,npa_sim.cpp bench.cpp das_reference.cpp echo.cpp law_table.cpp scene.cpp)
HARNESS_HDRS := $(wildcard $(HARNESS_DIR)/*.h)
HARNESS_OBJ := $(BUILD_DIR)/npa_sim_obj
HARNESS_BIN := $(BUILD_DIR)/npa_sim
HARNESS_MODEL_LIB := $(BUILD_DIR)/model/libnpa_model.a
HARNESS_RTL := $(wildcard $(HARNESS_ROOT)/rtl/*.sv $(HARNESS_ROOT)/rtl/*.svh $(HARNESS_ROOT)/rtl/lib/*.sv \
                 $(HARNESS_ROOT)/rtl/npa.f)
HARNESS_DEFINES := -DNPA_NCH=$(NCH) -DNPA_CPS=$(CLK_PER_SAMPLE) -DNPA_NBEAM=$(NBEAM) -DNPA_ADC_W=$(ADC_W) \
                   -DNPA_DLY_DEPTH=$(DLY_DEPTH) -DNPA_NLAW=$(NLAW)
HARNESS_CFLAGS := -std=c++17 -O2 -I$(HARNESS_ROOT)/model -I$(HARNESS_ROOT)/sw $(HARNESS_DEFINES)
HARNESS_JOBS ?= $(shell nproc)

# The default build's binary is also placed at build/npa_sim.
HARNESS_DEFAULT := n64_b4_c4_a12_d1024_l256
HARNESS_DEFAULT_ARGS := NCH=64 NBEAM=4 CLK_PER_SAMPLE=4 ADC_W=12 DLY_DEPTH=1024 NLAW=256

# SCENE TESTS
SCENES ?= $(filter-out tfm_%,$(basename $(notdir $(wildcard $(HARNESS_ROOT)/dv/tests/cases/*.scene))))
SCENE_DIR := $(BUILD_DIR)/scenes
SCENE_NONORM_DIR := $(BUILD_DIR)/scenes-nonorm
SCENE_JOBS ?= $(shell nproc)
LAW_CACHE ?= $(BUILD_DIR)/laws

# EXACT REFERENCE UNIT TEST
DAS_TEST_SRCS := $(addprefix $(HARNESS_DIR)/,das_test.cpp das_reference.cpp echo.cpp law_table.cpp scene.cpp)
DAS_TEST_BIN := $(BUILD_DIR)/das_test

TEST_TARGETS += das-test scene-test

.PHONY: npa-sim scene-test scene-test-nonorm das-test

# The design is verilated once per change of the RTL; harness edits only recompile
# the harness. Warnings are lint's business, here they would only stop the build.
$(HARNESS_OBJ)/Vnpa_top.mk: $(HARNESS_RTL) $(HARNESS_DIR)/harness.mk
	@mkdir -p $(HARNESS_OBJ)
	cd $(HARNESS_ROOT) && verilator --cc --exe -O2 --top-module npa_top $(TOP_PARAMS) \
	  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -Mdir $(abspath $(HARNESS_OBJ)) -o $(abspath $(HARNESS_BIN)) \
	  -CFLAGS "$(HARNESS_CFLAGS)" -LDFLAGS "$(abspath $(HARNESS_MODEL_LIB))" \
	  -f rtl/npa.f $(abspath $(HARNESS_SRCS)) > $(abspath $(HARNESS_OBJ))/verilate.log 2>&1 \
	  || { tail -n 30 $(abspath $(HARNESS_OBJ))/verilate.log; exit 1; }

$(HARNESS_BIN): $(HARNESS_OBJ)/Vnpa_top.mk $(HARNESS_SRCS) $(HARNESS_HDRS) $(HARNESS_MODEL_LIB)
	$(MAKE) --no-print-directory -C $(HARNESS_OBJ) -f Vnpa_top.mk -j $(HARNESS_JOBS) > $(HARNESS_OBJ)/build.log 2>&1 \
	  || { tail -n 30 $(HARNESS_OBJ)/build.log; exit 1; }

$(DAS_TEST_BIN): $(DAS_TEST_SRCS) $(HARNESS_HDRS)
	@mkdir -p $(@D)
	g++ -std=c++17 -O2 -Wall -Wextra -o $@ $(DAS_TEST_SRCS)

# The exact beams also go to SciPy, whose Hilbert envelope must find the same peaks.
das-test: $(DAS_TEST_BIN)
	$(DAS_TEST_BIN) --beams $(BUILD_DIR)/das_beams.txt
	python3 $(HARNESS_ROOT)/dv/scipy/npa_das_check.py $(BUILD_DIR)/das_beams.txt

npa-sim: $(HARNESS_BIN)
ifeq ($(CONFIG),$(HARNESS_DEFAULT))
	ln -sfn $(CONFIG)/npa_sim build/npa_sim
else
	$(MAKE) --no-print-directory npa-sim $(HARNESS_DEFAULT_ARGS)
endif

# Every scene runs on its own fixed seed; a scene that fails or cannot run fails
# the target. The scenes run side by side, SCENE_JOBS at a time, and report in
# order. Law tables are cached in LAW_CACHE under a key of their whole command,
# so a second run skips the law fit. The time-of-flight target counts the point
# reflectors of all scenes at their own level together. A miss fails too, unless
# dv/known_issues.tsv lists it for this build. Scenes that step the echo level
# also report each level, summed over the scenes. Arguments: npa_sim options, log
# folder, and "judge" to hold the figure to its target or "inform" to report it only.
define SCENE_RUN
	@mkdir -p $(2)
	@rm -f $(addprefix $(2)/,$(addsuffix .status,$(SCENES)))
	@printf '%s\n' $(SCENES) | xargs -P $(SCENE_JOBS) -I {} sh -c \
	  'begin=$$(date +%s); $(HARNESS_BIN) --scene {} $(1) --law-cache $(LAW_CACHE) --dump $(2)/{} \
	     > $(2)/{}.log 2>&1; echo $$? $$(( $$(date +%s) - begin )) > $(2)/{}.status'
	@status=0; within=0; measured=0; reference=0; for scene in $(SCENES); do \
	  read code seconds < $(2)/$$scene.status || code=1; \
	  echo "=== scene $$scene ($${seconds:-?} s)"; \
	  if [ "$$code" = 0 ]; then \
	    grep -E '^(RF error:|Time of flight|[0-9]+ passed)' $(2)/$$scene.log; \
	  else \
	    status=1; tail -n 40 $(2)/$$scene.log; echo "=== scene $$scene FAILED, log in $(2)/$$scene.log"; \
	  fi; \
	  count=$$(sed -n 's/^tof-count: //p' $(2)/$$scene.log); \
	  if [ -n "$$count" ]; then \
	    within=$$((within + $${count% *})); measured=$$((measured + $${count#* })); \
	  fi; \
	  count=$$(sed -n 's/^tof-reference-count: //p' $(2)/$$scene.log); \
	  if [ -n "$$count" ]; then reference=$$((reference + $${count% *})); fi; \
	done; \
	for scene in $(SCENES); do \
	  if [ "$$(grep -c '^tof-level: ' $(2)/$$scene.log 2>/dev/null)" -gt 1 ]; then grep '^tof-level: ' $(2)/$$scene.log; fi; \
	done | \
	  awk '{ within[$$2] += $$3; measured[$$2] += $$4; if (!($$2 in seen)) { seen[$$2] = 1; order[++levels] = $$2 } } \
	       END { for (k = 1; k <= levels; k++) { l = order[k]; \
	         printf "Time of flight at %s dB over the stepped scenes: %d of %d within 1/8 sample (%.1f%%)\n", \
	           l, within[l], measured[l], 100 * within[l] / measured[l] } }'; \
	figure="$$within of $$measured within 1/8 sample"; \
	if [ $$measured -gt 0 ]; then \
	  echo "Exact delay-and-sum reference over the same reflectors: $$reference of $$measured within 1/8 sample" \
	    "($$(awk "BEGIN { printf \"%.1f\", 100 * $$reference / $$measured }")%)"; \
	fi; \
	if [ $$measured -eq 0 ]; then \
	  echo "time of flight: no point reflector was measured"; status=1; \
	elif [ "$(3)" = inform ]; then \
	  echo "Time of flight over all scenes ($(1)): $$figure, for information"; \
	elif [ $$((within * 100)) -ge $$((measured * 95)) ]; then \
	  echo "Time of flight over all scenes: $$figure, target 95%: PASS"; \
	elif grep -q "^tof-target	$(CONFIG)	" dv/known_issues.tsv; then \
	  echo "Time of flight over all scenes: $$figure, target 95%: FAIL (known issue)"; \
	else \
	  echo "Time of flight over all scenes: $$figure, target 95%: FAIL"; status=1; \
	fi; \
	exit $$status
endef

scene-test: $(HARNESS_BIN)
	$(call SCENE_RUN,,$(SCENE_DIR),judge)

# The same scenes with the NORM bit of every law clear, for comparison only.
scene-test-nonorm: $(HARNESS_BIN)
	$(call SCENE_RUN,--no-normalize,$(SCENE_NONORM_DIR),inform)
