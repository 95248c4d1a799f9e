# COVERAGE OF THE TRANSMIT BEAMFORMER
# The throughput test runs a whole sweep of full-length shots, which the coverage
# counters slow past the time limit. The short sweeps of the other tests reach its lines.
COV_C_SOURCES   := $(TB_C_SOURCES)
COV_C_HEADERS   := $(TB_C_HEADERS)
COV_RTL_SOURCES  = $(TB_RTL)
COV_CFLAGS      := -I$(CURDIR)/model/txc -std=c++17 -O2
COV_JOBS        := 4
COV_EXCLUSIONS  := dv/coverage/txc_exclusions.txt
COV_TESTS       := $(filter-out t_txc_throughput,$(TB_TESTS))

include dv/coverage/coverage.mk

# CHANNEL UNIT TESTBENCH
# The unit testbench drives the channel through weights, phases and lengths that the
# top-level tests reach only in part, so its data joins the merge as one more run.
COV_CHAN_DIR := $(COV_BUILD)/chan
COV_CHAN_BIN := $(COV_CHAN_DIR)/V$(TXC_CHAN_TOP)
COV_RESULTS  += $(COV_RUN)/unit_txc_chan.result

$(COV_CHAN_BIN): $(TXC_CHAN_DEPS) dv/coverage/txc_coverage.mk
	@mkdir -p $(@D)
	@rm -f $@
	@verilator $(TXC_CHAN_VL_FLAGS) --coverage-line --coverage-user --top-module $(TXC_CHAN_TOP) \
	  $(addprefix -G,$(call TXC_CHAN_PARAMS,build)) -f $(TXC_CHAN_F) \
	  -CFLAGS "-std=c++17 -O1" -Mdir $(@D) -j $(COV_JOBS) -o V$(TXC_CHAN_TOP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; rm -f $@; exit 1; }

# As in the top-level runs, an error line in the log fails the run.
$(COV_RUN)/unit_txc_chan.result: $(COV_CHAN_BIN) coverage-always
	@mkdir -p $(@D)
	@rm -f $(@D)/unit_txc_chan.dat
	@if timeout $(TXC_CHAN_TIME) $(COV_CHAN_BIN) $(call TXC_CHAN_VL_RUN,build) \
	    +verilator+coverage+file+$(@D)/unit_txc_chan.dat > $(@D)/unit_txc_chan.log 2>&1 \
	    && grep -q "txc chan: PASSED" $(@D)/unit_txc_chan.log && ! grep -q '%Error' $(@D)/unit_txc_chan.log \
	    && [ -s $(@D)/unit_txc_chan.dat ]; then \
	  echo "PASS unit_txc_chan" > $@; \
	else \
	  rm -f $(@D)/unit_txc_chan.dat; \
	  echo "FAIL unit_txc_chan (log $(@D)/unit_txc_chan.log)" > $@; \
	fi

# TEST PLAN COVER POINTS
# Each point of the test plan must appear on a cover line of at least one passing run.
COV_PLAN_POINTS := trigger_accepted trigger_held trigger_overrun sweep_end fire_aligned \
                   fire_unaligned en_lead_0 en_lead_63 en_tail_0 en_tail_63 select_odd \
                   law_bank_a law_bank_b abort_in_phase_0 abort_in_phase_1 abort_in_phase_2 \
                   abort_in_phase_3 reset_in_phase_0 reset_in_phase_1 reset_in_phase_2 \
                   reset_in_phase_3

.PHONY: coverage-points
coverage: coverage-points $(COV_RUN)/unit_txc_chan.result

coverage-points: $(COV_RESULTS)
	@logs="$$(sed -n 's|^PASS \(t_.*\)$$|$(COV_RUN)/\1.log|p' $(COV_RESULTS))"; \
	missing=0; \
	for point in $(COV_PLAN_POINTS); do \
	  count=$$(cat $$logs /dev/null | awk -v name=$$point '$$1 == "cover" && $$2 == name { sum += $$3 } END { print sum + 0 }'); \
	  printf 'cover point %-18s %s\n' $$point $$count; \
	  [ "$$count" -gt 0 ] || missing=$$((missing + 1)); \
	done; \
	echo "cover points: $$missing of $(words $(COV_PLAN_POINTS)) never reached"; \
	test $$missing -eq 0
