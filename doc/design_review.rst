Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked concrete cases through it. A second reading of the plan against the
requirements added six cases (R1 to R6). Each row gives the failing case, its
severity, the fix now in the specification, and the test or run that covers
it. Tests are named as in ``test_plan.rst``. A row whose test is not yet
written says so and is carried in the README's known issues.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR1
     - high
     - Disarm, then swap during a 16,384-sample record. The swap applied at
       once, so the delay generator read the rest of the knots from the other
       bank and AXI writes went into the bank still in use. A swap and a
       trigger in one cycle left setup and delay generation on different
       banks.
     - A swap applies only while the sequencer is idle at a sweep boundary. A
       shot reads the bank latched at setup. A trigger that meets a pending
       swap is held until the swap has applied.
     - t_swap_disarm, t_swap_trigger
   * - DR2
     - high
     - Busy ended at the last slot issue while about 50 cycles of the record
       were still in the pipeline. A commit at the sweep end changed settings
       under the tail, and closing beats carried the next shot's law.
     - Record descriptors go into two-entry queues popped by the last-of-record
       tag. A commit applies only when the pipeline is idle, and a trigger that
       meets it is held for at most T_DRAIN cycles.
     - t_commit_boundary
   * - DR3
     - high
     - Two banks of 128 laws could not hold a 256-law sweep or the 141-law
       sector from -70 to 70 degrees.
     - Global law numbers with the bank as top bit, and a double-buffered
       sweep configuration naming its table and allowed banks.
     - t_throughput, t_sector
   * - DR4
     - high
     - Straight knot segments miss the focusing curve of an outer lane at
       F-number 1 by 0.4 to 2 samples in deep records.
     - Second-order knot segments (delay, slope, slope increment).
     - unit-dgen (16,384-sample segments); the scenes reach 30 mm only, so deep records at F-numbers 1 to 3 are not yet measured
   * - DR5
     - medium-high
     - A 16-bit slope drifts 0.125 sample over a 16,384-sample segment.
     - Knot word of 18, 21 and 25 bits with 31-bit accumulators, shown in the
       specification to hold any such segment within 5/256 sample.
     - unit-dgen (longest segment, extreme slopes, sign change)
   * - DR6
     - medium-high
     - TCG ahead of the filters skews the envelope peak by a times sigma
       squared, 0.17 sample for 20 dB over 2,000 samples.
     - TCG after the filters and the magnitude. Gates search on the gained
       envelope and fit on the ungained one.
     - t_tcg_steep
   * - DR7
     - medium
     - During a 40,000-cycle stall one shot's closing beats used up the
       reserved entries, and later records vanished without framing.
     - Closing beats wait in a per-beam slot outside the FIFO. Records of a
       beam whose slot is occupied are dropped whole and counted.
     - t_stall, t_swap_stall (40,000-cycle stall)
   * - DR8
     - medium
     - The sweep's last gate result was dropped at a full gate FIFO, so the
       end-of-sweep interrupt never came.
     - The interrupt comes when the last result is written or dropped.
     - t_stall, t_gate_stall_end
   * - DR9
     - medium
     - The ADC strobe stopped in mid-record, and the sequencer waited forever.
     - A strobe watchdog and a software abort end the shot, close its records
       and return to idle.
     - t_abort, t_strobe_stop
   * - DR10
     - medium
     - Law rows of 288 bits waste half of each macro, and a 512-deep delay
       RAM becomes half a million flops.
     - Knot-major law rows. The RAM wrappers map every array over 4,096 bits,
       and every shape that fits, to macros.
     - make synth and make synth DLY_DEPTH=512: two delay-RAM macros per lane at both depths
   * - R1
     - high
     - A TCG ramp of 8 dB/us moves the gained peak of a 5 MHz echo two samples
       late, and a fit on the ungained envelope around that index is 1.5
       samples off.
     - The gained peak selects the echo. The fit is centred on that echo's
       ungained local maximum, the latest one before the peak when the
       ungained envelope is already falling there, else the next one.
     - t_tcg_steep
   * - R2
     - high
     - With 32 shared coefficients the FIR is symmetric, has a constant group
       delay, and cannot compress a 2 to 8 MHz chirp.
     - A second set of 32 antisymmetric coefficients on the same tap pairs,
       so any 64-tap response can be set. This adds 32 multipliers to the
       post-processing budget of about 50.
     - t_fir_chirp, scipy-test
   * - R3
     - medium-high
     - A 16-bit integer envelope reads 325, 328, 328, 328, 325 around a weak
       echo, and the fit is half a sample off.
     - Beam samples, filters, magnitude and gates carry six fraction bits
       below the 16-bit sample scale.
     - t_weak_echo, scene weak_echo
   * - R4
     - high
     - An abort in setup left the shot's descriptor at the head of the queue,
       and every later record carried the previous shot's law.
     - Every aborted shot whose descriptor was pushed sends an abort marker
       down the pipeline behind earlier slots. Post and gates close its open
       records and pop the descriptor on it.
     - t_abort_setup, t_abort
   * - R5
     - medium
     - An entry with its transmit and first receive laws in different banks
       had no defined outcome.
     - Such an entry is skipped and flagged. A common transmit law is copied
       into both banks.
     - t_skip, t_split_bank
   * - R6
     - medium
     - When the sweep's last entry is skipped, nothing raises the end-of-sweep
       interrupt or completes a commit drain.
     - A skipped last entry sends an end marker down the pipeline, which
       raises the interrupt when it reaches the gates.
     - t_skip, t_skip_last

Found by measurement
--------------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - M1
     - high
     - A Gaussian 5 MHz echo at 96 MSPS with sigma 8 to 16 samples, random
       carrier phase. The 31-tap Hilbert FIR has too little gain near 0.05 of
       the sample rate, so the envelope ripples at twice the carrier and the
       three-point fit lands up to 1.46 samples off. No 31-tap coefficient set
       brings it below 0.35 sample.
     - None yet. A longer Hilbert FIR (63 taps, 16 coefficients) measured
       0.04 sample in a floating-point estimate, and it lengthens the roll R.
       Listed as a known issue.
     - t_weak_echo and t_tcg_steep pass at their carrier; the 5 MHz case is
       measured by the SciPy check and reported only
   * - M2
     - medium
     - The aperture grows inside an echo, so the beam gain ramps across the
       pulse and skews the envelope like a TCG slope. One point reflector of
       ten in the scenes is 0.131 sample late.
     - None yet. Listed as a known issue.
     - scene-test

Checked and found sound by the reviewers: the read lag behind the last row
write, parity banking across the buffer wrap, one knot read per beam slot, the
setup fetch within T_SETUP, 512 of 2,048 FIFO entries used in a 2,048-cycle
stall, gate posting within 256 cycles, and one multiply or one wide adder level
per stage at 384 MHz.
