# SCIPY REFERENCE
# The driver runs shots through the transaction model, and the script compares
# its records with SciPy's correlation and Hilbert envelope.
SCIPY_BUILD    := $(BUILD_DIR)/scipy
SCIPY_DRIVER   := $(SCIPY_BUILD)/npa_echo_ref
SCIPY_CXX      ?= g++
SCIPY_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra

TEST_TARGETS += scipy-test

.PHONY: scipy-test

$(SCIPY_DRIVER): dv/scipy/npa_echo_ref.cpp $(wildcard model/*.cpp model/*.h) sw/npa_regs.h
	@mkdir -p $(@D)
	$(SCIPY_CXX) $(SCIPY_CXXFLAGS) -Imodel -Isw dv/scipy/npa_echo_ref.cpp $(wildcard model/*.cpp) -o $@

scipy-test: $(SCIPY_DRIVER)
	python3 dv/scipy/npa_scipy_check.py --driver $(SCIPY_DRIVER) --report $(SCIPY_BUILD)/scipy.log
