# COVERAGE OF THE TFM ENGINE
# The throughput test runs full-size shots of 65,536 pixels, which the coverage counters
# slow past the time limit. Every line it reaches is reached by the small-grid tests too.
COV_C_SOURCES   := $(TB_C_SOURCES)
COV_C_HEADERS   := $(TB_C_HEADERS)
COV_RTL_SOURCES  = $(TB_RTL)
COV_CFLAGS      := -I$(CURDIR)/model -I$(CURDIR)/model/tfm -std=c++17 -O2
COV_JOBS        := 4
COV_EXCLUSIONS  := dv/coverage/tfm_exclusions.txt
COV_TESTS       := $(filter-out t_tfm_throughput,$(TB_TESTS))

include dv/coverage/coverage.mk
