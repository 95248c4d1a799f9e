TFM_MODEL_DIR   := model/tfm
TFM_MODEL_BUILD := $(BUILD_DIR)/tfm_model
TFM_MODEL_CXX   ?= g++
TFM_MODEL_FLAGS := -std=c++17 -O2 -Wall -Wextra
TFM_MODEL_INC   := -Imodel -I$(TFM_MODEL_DIR)

# LIBRARY
TFM_MODEL_SRCS := $(TFM_MODEL_DIR)/npa_tfm_model.cpp $(TFM_MODEL_DIR)/npa_tfm_dsp.cpp \
                  $(TFM_MODEL_DIR)/npa_tfm_cycle.cpp
TFM_MODEL_HDRS := $(TFM_MODEL_DIR)/npa_tfm_model.h $(TFM_MODEL_DIR)/npa_tfm_cycle.h \
                  model/npa_hilbert_table.h
TFM_MODEL_OBJS := $(patsubst $(TFM_MODEL_DIR)/%.cpp,$(TFM_MODEL_BUILD)/%.o,$(TFM_MODEL_SRCS))
TFM_MODEL_LIB  := $(TFM_MODEL_BUILD)/libnpa_tfm_model.a

# SELF-TESTS
TFM_MODEL_TESTS := test_tfm_arith test_tfm_regs test_tfm_frame test_tfm_cycle
TFM_MODEL_BINS  := $(addprefix $(TFM_MODEL_BUILD)/,$(TFM_MODEL_TESTS))

TEST_TARGETS += tfm-model-test

.PHONY: tfm-model tfm-model-test

tfm-model: $(TFM_MODEL_LIB)

$(TFM_MODEL_BUILD)/%.o: $(TFM_MODEL_DIR)/%.cpp $(TFM_MODEL_HDRS)
	@mkdir -p $(@D)
	$(TFM_MODEL_CXX) $(TFM_MODEL_FLAGS) $(TFM_MODEL_INC) -c $< -o $@

$(TFM_MODEL_LIB): $(TFM_MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(TFM_MODEL_BUILD)/test_%: $(TFM_MODEL_DIR)/tests/test_%.cpp model/tests/check.h $(TFM_MODEL_LIB)
	$(TFM_MODEL_CXX) $(TFM_MODEL_FLAGS) $(TFM_MODEL_INC) -Imodel/tests $< $(TFM_MODEL_LIB) -o $@

# Every self-test runs, and the target fails if any of them fails.
tfm-model-test: $(TFM_MODEL_BINS)
	@status=0; for test in $^; do $$test || status=1; done; exit $$status
