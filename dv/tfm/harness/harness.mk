TFM_SIM_DIR := dv/tfm/harness
TFM_SIM_OBJ := $(BUILD_DIR)/npa_tfm_sim_obj
TFM_SIM_BIN := $(BUILD_DIR)/npa_tfm_sim
TFM_SIM_SRCS := $(addprefix $(TFM_SIM_DIR)/,npa_tfm_sim.cpp tfm_bench.cpp tfm_model_link.cpp) \
                dv/harness/scene.cpp dv/harness/echo.cpp
TFM_SIM_HDRS := $(wildcard $(TFM_SIM_DIR)/*.h) dv/harness/scene.h dv/harness/echo.h
TFM_SIM_RTL := $(wildcard rtl/tfm/*.sv rtl/lib/*.sv rtl/*.sv rtl/*.svh) $(RTL_F)
TFM_SIM_MODEL_LIB := $(BUILD_DIR)/tfm_model/libnpa_tfm_model.a
TFM_SIM_DEFINES := -DNPA_NCH=$(NCH) -DNPA_CPS=$(CLK_PER_SAMPLE) -DNPA_ADC_W=$(ADC_W) \
                   -DNPA_ASCAN_DEPTH=$(ASCAN_DEPTH) -DNPA_NPIX_MAX=$(NPIX_MAX)
TFM_SIM_CFLAGS := -std=c++17 -O2 -I$(CURDIR)/sw -I$(CURDIR)/model -I$(CURDIR)/model/tfm -I$(CURDIR)/dv/harness $(TFM_SIM_DEFINES)
TFM_SIM_JOBS ?= 4
TFM_SIM_MODEL_BIN := $(BUILD_DIR)/npa_tfm_sim_model
TFM_SIM_MODEL_SRCS := $(filter-out %/tfm_bench.cpp,$(TFM_SIM_SRCS)) $(TFM_SIM_DIR)/tfm_bench_absent.cpp

# The default build's binary is also placed at build/npa_tfm_sim.
TFM_SIM_DEFAULT := tfm_n64_c4_a12_d2048_p65536

# SCENE TESTS
# The full scenes need the default build's 64 channels and 2,048 samples; other
# builds run the sixteen-element corner scenes.
TFM_SCENES_ALL := $(basename $(notdir $(wildcard dv/tests/cases/tfm_*.scene)))
TFM_SCENES ?= $(if $(filter $(TFM_SIM_DEFAULT),$(CONFIG)),$(TFM_SCENES_ALL),$(filter tfm_corner_%,$(TFM_SCENES_ALL)))
TFM_SCENE_DIR := $(BUILD_DIR)/tfm_scenes
TFM_SCENE_MODEL_DIR := $(BUILD_DIR)/tfm_scenes_model
TFM_SCENE_JOBS ?= 4

TEST_TARGETS += tfm-scene-test

.PHONY: tfm-sim tfm-sim-model tfm-scene-test tfm-scene-model

# The design is verilated once per change of the RTL; harness edits only
# recompile the harness. Warnings are lint's business and would only stop the build here.
$(TFM_SIM_OBJ)/Vnpa_tfm_top.mk: $(TFM_SIM_RTL) $(TFM_SIM_DIR)/harness.mk
	@mkdir -p $(TFM_SIM_OBJ)
	verilator --cc --exe -O2 --top-module $(TOP) $(TOP_PARAMS) \
	  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -Mdir $(abspath $(TFM_SIM_OBJ)) -o $(abspath $(TFM_SIM_BIN)) \
	  -CFLAGS "$(TFM_SIM_CFLAGS)" -LDFLAGS "$(abspath $(TFM_SIM_MODEL_LIB))" \
	  -f $(RTL_F) $(abspath $(TFM_SIM_SRCS)) > $(TFM_SIM_OBJ)/verilate.log 2>&1 \
	  || { tail -n 30 $(TFM_SIM_OBJ)/verilate.log; exit 1; }

$(TFM_SIM_BIN): $(TFM_SIM_OBJ)/Vnpa_tfm_top.mk $(TFM_SIM_SRCS) $(TFM_SIM_HDRS) $(TFM_SIM_MODEL_LIB)
	$(MAKE) --no-print-directory -C $(TFM_SIM_OBJ) -f Vnpa_tfm_top.mk -j $(TFM_SIM_JOBS) > $(TFM_SIM_OBJ)/build.log 2>&1 \
	  || { tail -n 30 $(TFM_SIM_OBJ)/build.log; exit 1; }

# The harness without the design, for --model-only runs.
$(TFM_SIM_MODEL_BIN): $(TFM_SIM_MODEL_SRCS) $(TFM_SIM_HDRS) $(TFM_SIM_MODEL_LIB)
	@mkdir -p $(@D)
	g++ $(TFM_SIM_CFLAGS) -Wall -Wextra -I$(TFM_SIM_DIR) $(TFM_SIM_MODEL_SRCS) $(TFM_SIM_MODEL_LIB) -o $@

tfm-sim-model: $(TFM_SIM_MODEL_BIN)

tfm-sim: $(TFM_SIM_BIN)
ifeq ($(CONFIG),$(TFM_SIM_DEFAULT))
	ln -sfn $(CONFIG)/npa_tfm_sim build/npa_tfm_sim
endif

# Every scene runs on its own fixed seed, TFM_SCENE_JOBS at a time, and reports
# in order. A scene fails on a mismatch with the model or the fixed-point
# reference, a stream or fire fault, or a crash. The image error target holds
# for the worst scene, the location target for the point reflectors of all
# scenes together, and a miss fails unless dv/known_issues.tsv lists it for this
# build. Arguments: npa_tfm_sim options, log folder and binary.
define TFM_SCENE_RUN
	@mkdir -p $(2)
	@rm -f $(addprefix $(2)/,$(addsuffix .status,$(TFM_SCENES)))
	@printf '%s\n' $(TFM_SCENES) | xargs -P $(TFM_SCENE_JOBS) -I {} sh -c \
	  'begin=$$(date +%s); $(3) --scene {} $(1) --dump $(2)/{} > $(2)/{}.log 2>&1; \
	   echo $$? $$(( $$(date +%s) - begin )) > $(2)/{}.status'
	@status=0; located=0; measured=0; worst=; for scene in $(TFM_SCENES); do \
	  read code seconds < $(2)/$$scene.status || code=1; \
	  echo "=== scene $$scene ($${seconds:-?} s)"; \
	  if [ "$$code" = 0 ]; then \
	    grep -E '^(Frame [0-9]+:|Image error:|Location:|[0-9]+ passed)' $(2)/$$scene.log; \
	  else \
	    status=1; tail -n 40 $(2)/$$scene.log; echo "=== scene $$scene FAILED, log in $(2)/$$scene.log"; \
	  fi; \
	  count=$$(sed -n 's/^tfm-loc-count: //p' $(2)/$$scene.log); \
	  if [ -n "$$count" ]; then \
	    located=$$((located + $${count% *})); measured=$$((measured + $${count#* })); \
	  fi; \
	  error=$$(sed -n 's/^tfm-error: //p' $(2)/$$scene.log); \
	  if [ -z "$$error" ]; then \
	    worst=missing; \
	  elif [ "$$worst" != missing ] && { [ -z "$$worst" ] || awk "BEGIN { exit !($$error < $$worst) }"; }; then \
	    worst=$$error; \
	  fi; \
	done; \
	if [ -z "$$worst" ] || [ "$$worst" = missing ]; then \
	  echo "Image error: a scene gave no figure: FAIL"; status=1; \
	elif awk "BEGIN { exit !($$worst >= 66) }"; then \
	  echo "Image error over all scenes: worst $$worst dB below full scale RMS, target 66 dB: PASS"; \
	elif grep -q "^tfm-error-target	$(CONFIG)	" dv/known_issues.tsv; then \
	  echo "Image error over all scenes: worst $$worst dB below full scale RMS, target 66 dB: FAIL (known issue)"; \
	else \
	  echo "Image error over all scenes: worst $$worst dB below full scale RMS, target 66 dB: FAIL"; status=1; \
	fi; \
	figure="$$located of $$measured point reflectors"; \
	if [ $$measured -eq 0 ]; then \
	  echo "Location: no point reflector was measured: FAIL"; status=1; \
	elif [ $$((located * 100)) -ge $$((measured * 95)) ]; then \
	  echo "Location over all scenes: $$figure, target 95%: PASS"; \
	elif grep -q "^tfm-location-target	$(CONFIG)	" dv/known_issues.tsv; then \
	  echo "Location over all scenes: $$figure, target 95%: FAIL (known issue)"; \
	else \
	  echo "Location over all scenes: $$figure, target 95%: FAIL"; status=1; \
	fi; \
	exit $$status
endef

tfm-scene-test: $(TFM_SIM_BIN)
	$(call TFM_SCENE_RUN,,$(TFM_SCENE_DIR),$(TFM_SIM_BIN))

# The same scenes on the model alone, with no design in the loop.
tfm-scene-model: $(TFM_SIM_MODEL_BIN)
	$(call TFM_SCENE_RUN,--model-only,$(TFM_SCENE_MODEL_DIR),$(TFM_SIM_MODEL_BIN))
