MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_ROOT := $(patsubst %/,%,$(dir $(MODEL_DIR)))
BUILD_DIR ?= build
MODEL_BUILD := $(BUILD_DIR)/model

# SOURCES
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
MODEL_INC := $(MODEL_DIR)
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_SRCS := $(addprefix $(MODEL_DIR)/,npa_model.cpp npa_model_dsp.cpp npa_model_gate.cpp \
                npa_model_trace.cpp)
MODEL_DPI_SRC := $(MODEL_ROOT)/dv/dpi/npa_model_dpi.cpp
MODEL_DPI_SRCS := $(MODEL_SRCS) $(MODEL_DPI_SRC)
MODEL_DPI_PKG := $(MODEL_ROOT)/dv/tb/npa_model_dpi_pkg.sv
MODEL_LIB := $(MODEL_BUILD)/libnpa_model.a
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_SRCS)) \
              $(MODEL_BUILD)/npa_model_dpi.o

# SELF-TESTS
MODEL_TESTS := test_dsp test_gate test_model test_dpi test_timing
MODEL_TEST_BINS := $(addprefix $(MODEL_BUILD)/,$(MODEL_TESTS))

TEST_TARGETS += model-test

.PHONY: model model-test

model: $(MODEL_LIB)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_INC) -c $< -o $@

$(MODEL_BUILD)/npa_model_dpi.o: $(MODEL_DPI_SRC) $(MODEL_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_INC) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/test_%: $(MODEL_DIR)/tests/test_%.cpp $(MODEL_DIR)/tests/check.h $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_INC) -I$(MODEL_DIR)/tests -I$(MODEL_ROOT)/sw $< \
	  $(MODEL_LIB) -o $@

# Every self-test runs, and the target fails if any of them fails.
model-test: $(MODEL_TEST_BINS)
	@status=0; for test in $^; do $$test || status=1; done; exit $$status
