TXC_MODEL_DIR   := model/txc
TXC_MODEL_BUILD := $(BUILD_DIR)/txc_model
TXC_MODEL_CXX   ?= g++
TXC_MODEL_FLAGS := -std=c++17 -O2 -Wall -Wextra
TXC_MODEL_INC   := -I$(TXC_MODEL_DIR)

# LIBRARY
TXC_MODEL_SRCS := $(TXC_MODEL_DIR)/npa_txc_model.cpp $(TXC_MODEL_DIR)/npa_txc_dsp.cpp
TXC_MODEL_HDRS := $(TXC_MODEL_DIR)/npa_txc_model.h $(TXC_MODEL_DIR)/npa_txc_dsp.h \
                  $(TXC_MODEL_DIR)/npa_txc_regs_map.h
TXC_MODEL_OBJS := $(patsubst $(TXC_MODEL_DIR)/%.cpp,$(TXC_MODEL_BUILD)/%.o,$(TXC_MODEL_SRCS))
TXC_MODEL_LIB  := $(TXC_MODEL_BUILD)/libnpa_txc_model.a

# SELF-TESTS
TXC_MODEL_TESTS := test_txc_arith test_txc_regs test_txc_shot
TXC_MODEL_BINS  := $(addprefix $(TXC_MODEL_BUILD)/,$(TXC_MODEL_TESTS))

TEST_TARGETS += txc-model-test

.PHONY: txc-model txc-model-test

txc-model: $(TXC_MODEL_LIB)

$(TXC_MODEL_BUILD)/%.o: $(TXC_MODEL_DIR)/%.cpp $(TXC_MODEL_HDRS)
	@mkdir -p $(@D)
	$(TXC_MODEL_CXX) $(TXC_MODEL_FLAGS) $(TXC_MODEL_INC) -c $< -o $@

$(TXC_MODEL_LIB): $(TXC_MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(TXC_MODEL_BUILD)/test_%: $(TXC_MODEL_DIR)/tests/test_%.cpp $(TXC_MODEL_DIR)/tests/txc_bench.h model/tests/check.h \
                        $(TXC_MODEL_LIB)
	$(TXC_MODEL_CXX) $(TXC_MODEL_FLAGS) $(TXC_MODEL_INC) -Imodel/tests -I$(TXC_MODEL_DIR)/tests $< $(TXC_MODEL_LIB) -o $@

# Every self-test runs, and the target fails if any of them fails.
txc-model-test: $(TXC_MODEL_BINS)
	@status=0; for test in $^; do $$test || status=1; done; exit $$status
