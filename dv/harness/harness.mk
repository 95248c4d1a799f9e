HARNESS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
HARNESS_ROOT := $(abspath $(HARNESS_DIR)/../..)
BUILD_DIR ?= build

# SCENE HARNESS
HARNESS_SRCS := $(addprefix $(HARNESS_DIR)/,npa_sim.cpp bench.cpp echo.cpp law_table.cpp scene.cpp)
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
SCENES ?= $(basename $(notdir $(wildcard $(HARNESS_ROOT)/dv/tests/cases/*.scene)))
SCENE_DIR := $(BUILD_DIR)/scenes

TEST_TARGETS += scene-test

.PHONY: npa-sim scene-test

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

npa-sim: $(HARNESS_BIN)
ifeq ($(CONFIG),$(HARNESS_DEFAULT))
	ln -sfn $(CONFIG)/npa_sim build/npa_sim
else
	$(MAKE) --no-print-directory npa-sim $(HARNESS_DEFAULT_ARGS)
endif

# Every scene runs on its own fixed seed; a scene that fails or cannot run fails
# the target. The time-of-flight target counts the point reflectors of all scenes
# together. A miss fails too, unless dv/known_issues.tsv lists it for this build.
scene-test: $(HARNESS_BIN)
	@mkdir -p $(SCENE_DIR)
	@status=0; within=0; measured=0; for scene in $(SCENES); do \
	  echo "=== scene $$scene"; \
	  if $(HARNESS_BIN) --scene $$scene --dump $(SCENE_DIR)/$$scene > $(SCENE_DIR)/$$scene.log 2>&1; then \
	    grep -E '^(RF error:|Time of flight:|[0-9]+ passed)' $(SCENE_DIR)/$$scene.log; \
	  else \
	    status=1; tail -n 40 $(SCENE_DIR)/$$scene.log; echo "=== scene $$scene FAILED, log in $(SCENE_DIR)/$$scene.log"; \
	  fi; \
	  count=$$(sed -n 's/^tof-count: //p' $(SCENE_DIR)/$$scene.log); \
	  if [ -n "$$count" ]; then \
	    within=$$((within + $${count% *})); measured=$$((measured + $${count#* })); \
	  fi; \
	done; \
	if [ $$measured -eq 0 ]; then \
	  echo "time of flight: no point reflector was measured"; status=1; \
	elif [ $$((within * 100)) -ge $$((measured * 95)) ]; then \
	  echo "Time of flight over all scenes: $$within of $$measured within 1/8 sample, target 95%: PASS"; \
	elif grep -q "^tof-target	$(CONFIG)	" dv/known_issues.tsv; then \
	  echo "Time of flight over all scenes: $$within of $$measured within 1/8 sample, target 95%: FAIL (known issue)"; \
	else \
	  echo "Time of flight over all scenes: $$within of $$measured within 1/8 sample, target 95%: FAIL"; status=1; \
	fi; \
	exit $$status
