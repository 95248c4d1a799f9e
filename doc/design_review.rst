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
     - The Hilbert FIR keeps a constant length in time (DR11): 63 taps at
       96 MSPS, within 1% from 3 MHz to 0.45 of the sample rate.
     - scipy-test (5 MHz envelope), scene-test
   * - M2
     - medium
     - The aperture grows inside an echo, so the beam gain ramps across the
       pulse and skews the envelope like a TCG slope. One point reflector of
       ten in the scenes is 0.131 sample late.
     - A growth start per law and an aperture-gain stage that divides by the
       weight sum (DR13, DR14).
     - scene-test, t_aperture_gain, t_growth_start

Checked and found sound by the reviewers: the read lag behind the last row
write, parity banking across the buffer wrap, one knot read per beam slot, the
setup fetch within T_SETUP, 512 of 2,048 FIFO entries used in a 2,048-cycle
stall, gate posting within 256 cycles, and one multiply or one wide adder level
per stage at 384 MHz.

Review of the changes after the first build
-------------------------------------------

The fixes for M1 and M2 change the architecture, so they were reviewed the same
way before design work. The reviewer had the requirements, the plan and the
specification, and worked the cases with small floating-point models of the
specified chain (Gaussian 5 MHz echoes, random carrier phase and sub-sample
position), not with the project's model.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR11
     - high
     - A 63-tap Hilbert FIR at 192 MSPS is as short in time as 31 taps at
       96 MSPS. A 5 MHz echo then lies below the filter's band edge, and fits
       err by up to 2.7 samples.
     - The Hilbert FIR has 64 / CLK_PER_SAMPLE coefficients rounded up to a
       power of two (31, 63 or 127 taps), and its default table is flat
       within 1% from 3 MHz. R and START_MIN follow.
     - scipy-test at every CLK_PER_SAMPLE, scene-test at the 16-channel
       corner beside the default build
   * - DR12
     - high
     - The fit through c-1, c and c+1 sees almost no curvature on an envelope
       14 samples wide. With ADC quantization alone, a reflector at -32 dBFS
       per element on 64 elements lands past 1/8 sample in a third of cases.
     - The fit runs through c-k, c and c+k, with k of 1, 2, 4 or 8 in the
       settings (4 after reset, 8 advised at 192 and 128 MSPS).
     - t_fit_span, scene echo_levels (figure at each level)
   * - DR13
     - medium-high
     - A reciprocal of the weight sum from a 7-bit table has a relative error
       of 3.9e-3. Its stepped gain moves the fit by about a hundred times the
       gain step across the span, and a fifth of the reflectors at F-number 1
       miss 1/8 sample.
     - abs(W r(W) - 1) is at most 2^-14 for every W, from 128 table entries and
       linear interpolation.
     - unit-norm (every W against exact arithmetic), scene-test with
       normalization on and scene-test-nonorm
   * - DR14
     - medium
     - A normalize step inside npa_sum breaks the rule that a beam sample is
       the apodized sum of the active channels.
     - The beam sample stays the apodized sum. npa_sum passes the weight sum
       beside it, and the aperture-gain stage at the head of npa_post applies
       the reciprocal when the law's NORM bit is set.
     - model-test (beam sample against the apodized sum with NORM set),
       t_aperture_gain
   * - DR15
     - high
     - A trigger held at the sweep boundary for a pending commit, followed by
       a swap to an active SEQ_LEN of zero: the held trigger fired a shot from
       a sequence table no longer in use, with whatever entry its RAM last
       gave (found in a review of the RTL before release).
     - The holding state of the sequencer drops the trigger and disarms when
       the active SEQ_LEN is zero, as the idle state already did. The
       specification states the rule.
     - t_swap_empty, the law memory assertion seq_owned_a

The reviewer also worked through and found sound: R = 63 and START_MIN = 63 at
the default build, T_PRF_MIN of 860 cycles for S = 63 and L = 64, gate posting
and the record tails with the longer chain, T_DRAIN, both FIFOs against a
2,048-cycle stall, DLY_DEPTH 256, the weight-sum tree (W fits 17 bits, a zero
sum and a one-element aperture come out right) and the growth start. Left open
by the review: the near-surface skew from the focusing curvature, up to half a
sample at 10 mm with 16 elements at 192 MSPS.

Review of the TFM engine plan
-----------------------------

The TFM engine's plan was given, with the requirements and the beamformer's
plan for its conventions, to one reviewer who had no part in it. The reviewer
worked concrete frames through it and recomputed the budgets by hand and with
small NumPy checks. The specification in ``tfm_interface.rst`` holds the
fixes. Tests are named as in ``tfm_test_plan.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - TF1
     - medium-high
     - One transmit on a 256 x 256 grid with the stream stalled from the
       start fills the 512-beat FIFO, then firmware aborts. Dropping the frame
       would withdraw TVALID from an offered beat or leave 512 beats without
       TLAST, which the sink joins to the next frame. With one beat gone and
       the FIFO full again, no entry is left for a closing beat.
     - The outcome depends on whether any beat of the frame has been written
       into the FIFO. If one has, the pixels in flight are discarded and a
       closing beat (TLAST, TRUNCATED) from a slot outside the FIFO follows
       the queued beats. If none has, the frame is dropped and counted.
     - t_tfm_abort_full (FIFO full, before and after the first beat leaves),
       t_tfm_abort_drop, stream framing checked beat by beat
   * - TF2
     - medium-high
     - On a 32 x 32 grid at NCH 64 with M = 2 every row needs a prefill of
       127 entries, so processing takes about 2,500 cycles rather than
       NX x NZ = 1,024. A timer set from NX x NZ fires early and every other
       trigger is lost. At NCH 128 with M = 4 the prefill of 509 entries is
       longer than any row.
     - Rows follow without a gap only when NX >= M(NCH - 1) + 1. The
       specification gives the row period of the schedule as built, with the
       prefill term, and the shot period and throughput formulas count every
       row at that period.
     - t_tfm_period_narrow, t_tfm_period_wide (shortest shot period, no
       overrun)
   * - TF3
     - medium
     - L = 65 leaves sample 64 in the packing register, never written, yet a
       pair at p = 63.5 reads it as valid and gets an old row or X.
     - L must be a multiple of 4, and a commit with any other L is refused.
     - t_tfm_commit_check, t_tfm_read_edge (p = L - 1.5 with phase 8 reads the
       last written sample)
   * - TF4
     - medium
     - 64 receive lanes x 64 transmits x 32,767 is 134,213,632, which needs
       28 signed bits. A 27-bit image word wraps the brightest pixel of a
       coherent full-scale reflector.
     - Each image component is 16 + 2 log2(NCH) bits, 28 at NCH 64, in
       224-bit memory rows.
     - t_tfm_full_scale (NCH 64, 64 transmits, every weight at its largest,
       against the model)
   * - TF5
     - medium
     - Strobes stop after a trigger is accepted and before the fire strobe.
       A watchdog that covers only capture lets the shot wait for ever, and
       every later trigger is lost.
     - The watchdog runs from the accepted trigger to the end of capture,
       covering setup, the wait for the fire strobe and capture.
     - t_tfm_wdog (strobes stopped in setup, in the fire wait and in capture)

The reviewer also worked through and found sound: the shot time and the frame
target, the gap-free default grid, the A-scan and image memory sizes and their
macro fit, one access per bank per cycle, the read-modify-write schedule, the
multiplier count, the delay error bound, the loss of linear interpolation, the
Hilbert band at 192 MSPS, the stage fits of the recurrences and square roots,
and the credit gate under an output stall.

Review of the TFM engine's RTL
------------------------------

The TFM RTL was read against its specification before release by a reviewer
who had not written it, working concrete cases cycle by cycle. Four faults
were shown, each with its case.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - TF6
     - high
     - NCH 64 with TX_FIRST 0, TX_COUNT 65 and TX_STRIDE 0 passed the commit
       check. A coherent full-scale input with every weight at 1023 then
       wraps the 28-bit image sum (-136,048,770 reads as +132,386,686).
     - A commit is refused when TX_COUNT is above NCH, so no setting can
       overflow the image sums.
     - t_tfm_commit_check
   * - TF7
     - medium
     - CMD.ABORT acted on in the cycle the last beat of a frame is written or
       in the cycle after. The whole frame left and counted in CNT_FRAMES, and
       the output unit also counted it as dropped.
     - The output unit ignores a frame abort in the two cycles after a last
       beat, and the specification states that the frame is complete.
     - t_tfm_abort_last_beat
   * - TF8
     - medium
     - S = 65535, T0 = -2^23, Z0 = 8,197,059, DZ = 65535, NZ = 452. The
       per-frame offset T0 - 1024 S + 32 wrapped in 27 bits, so every read
       fell past L and the image was zero.
     - The offset is 28 signed bits wide.
     - unit-tfm-dgen (small suite, extreme offset grid)
   * - TF9
     - low
     - CPS 2 with DC_SHIFT 1 and two strobes one cycle apart: the second
       subtract reads the DC estimate before the first update is written, and
       a difference can stay in later frames.
     - No RTL change. The specification leaves the DC estimate unspecified
       after a strobe that comes too early, until a reset, in both blocks.
     - none (listed as a known issue)

The reviewer worked the other cases through and found them sound: abort and
watchdog in every phase, also in the first and the last cycle of processing,
a reset in mid-traffic, a commit that meets a trigger, a stall that starts or
ends on a group boundary, NX < M(NCH - 1) + 1, NCH 24 and NCH 128, L equal to
ASCAN_DEPTH, M = 4 at NCH 128, negative X_OFF and T0, and the Hilbert
schedules at CPS 2 and 8. The register slave was not read in depth.

Review of the coded transmit plan
---------------------------------

The coded transmit beamformer's plan was given, with the requirements and the
beamformer's plan for its conventions, to one reviewer who had no part in it.
The reviewer worked sweeps, Golay pairs and long delayed waveforms through it
cycle by cycle and recomputed the budgets. The specification in
``txc_interface.rst`` holds the fixes. Tests are the top-level tests of
``dv/txc/tb``.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - TX1
     - high
     - A continuous sweep of laws 5 and 9 in bank A, with bank B, new
       descriptors, a swap and a commit requested in mid-sweep. While law 9
       plays, the fetch has already loaded entry 0 from bank A with the old
       descriptors, and the swap at the boundary comes too late, so the first
       shot of the new sweep fires the old law. Right after an arm, a trigger
       within ``NCH`` / 4 cycles finds a half-loaded law.
     - The sweep boundary is the issue of the fetch of position 0, and a
       pending swap and commit apply in that cycle, before the fetch. A fetch
       that no shot hides leaves the next entry not ready, and a trigger then
       is held and accepted in the cycle the entry is ready, at most T_FETCH
       after the arm.
     - t_txc_swap_mid, t_txc_trig_after_arm
   * - TX2
     - medium-high
     - EN_LEAD of 64 with a zero-delay element: the enable would have to rise
       before the fire and, with an external trigger, before the trigger.
     - The lead is a pre-roll after the fire. Word n leaves in
       F + T_TX + EN_LEAD + floor(D) + n, EN_LEAD is 0 to 63 and enters the
       shot window and the shortest period, and the offset from ``trig_o`` to
       every emission is given.
     - t_txc_en_edges (EN_LEAD and EN_TAIL at 0 and 63, zero delay, external
       trigger)
   * - TX3
     - medium-high
     - Barker 13 with a full-scale first chip at D = 100.5. The cubic taps put
       about -s[0] / 16 into word -1, which was never sent, while word L + 2
       is always zero: about -41 dB of error on every element at a fractional
       delay.
     - Every element sends words -1 to L + 1.
     - t_txc_phase15 (zero delay at phase 15/16, full-scale first sample),
       t_txc_one_sample
   * - TX4
     - medium
     - The 141-angle sector does not fit one sweep of 128 entries, and a
       Golay pair per angle needs 282 laws, more than ``NLAW``.
     - Two sequence tables of 2 ``NLAW`` entries with a double-buffered sweep
       configuration (table, SEQ_LEN, banks A, B or both), writes only to what
       the active configuration does not use, and a waveform select per entry
       XORed into the waveform index, so a Golay pair is one law and two
       entries.
     - t_txc_throughput (282 entries over 141 laws in both banks at the
       shortest shot period), t_txc_golay, t_txc_law_in_use

The reviewer also worked through and found sound: the waveform and law memory
sizes, the multiplier count, the fetch time, the stage fit of a sample times a
folded coefficient-weight product, the fire-to-first-word pipeline within
T_TX, and saturation at a weight of -1023 with full-scale samples.

Review of the transmit beamformer's RTL
---------------------------------------

The RTL of the transmit beamformer was read against its specification by a
reviewer who had not written it, working concrete cases cycle by cycle. Two of
the five findings were shown in simulation before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - TX5
     - high
     - ALIGN set, no strobes, a PRF period below T_FETCH and a watchdog that
       abandons a shot in the cycle of the next timer trigger. The abandoned
       entry still read as ready, so the trigger was accepted while the next
       entry was being fetched, and the shot fired a half-loaded law or an
       entry already skipped. The sequencer proof found the same trace.
     - A trigger in the abandon cycle is accepted only on an entry whose fetch
       ends in that cycle, and is held otherwise. STATUS.NEXT_READY keeps its
       specified cycle.
     - t_txc_wdog_trigger, make formal BLOCK=txc (npa_txc_seq-nch8)
   * - TX6
     - medium
     - External trigger held while the first entry loads, then a second ARM,
       which is refused. The command cycle also dropped the held trigger, so
       the shot never fired.
     - Only new triggers are ignored in a command cycle. A held trigger is
       dropped by a disarm or an abort alone.
     - t_txc_held_arm
   * - TX7
     - medium
     - One flop each drives the output blank, the fire and the element abort
       into all ``NCH`` elements, and the waveform write request reaches every
       element's macro from the register decode. At ``NCH`` 128 these are
       thousands of loads.
     - None yet. Synthesis of the default build meets the clock with these nets
       buffered (+84.8 ps by the layout estimate), but no layout was run and
       ``NCH`` 128 was not synthesized. Listed in the README.
     - make synth BLOCK=txc
   * - TX8
     - low
     - The sequencer's span maximum chains three 14-bit comparisons in one
       stage, and the shot length adds three variable operands in the cycle
       of the fire decision.
     - None yet. These paths meet the clock in synthesis of the default build,
       where the latest paths lie in the element interpolators.
     - make synth BLOCK=txc
   * - TX9
     - low
     - Row, length and group counters of the channel and the fetch had no
       reset. They are written before use, so no output was wrong.
     - Reset added to each of them.
     - make test BLOCK=txc (t_txc_random_init)

Review of the transmit rows
---------------------------

The ring of shot rows in ``npa_tx`` fixed the first row below, and the gate
TRUNC and layout constraint faults were fixed with it. The change was then read
against the specification by a reviewer who had not written it, working
concrete cases cycle by cycle, which gave TR4 to TR8. TR9 came from a read of
the other units for shot state that a later shot overwrites.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - TR1
     - high
     - Default build at the shortest trigger period (860 cycles) with
       transmit delays above 857 cycles. ``npa_tx`` kept one running row
       and loaded the next shot over it at the fire, so every pulse still due
       from the earlier shot was lost.
     - A ring of shot rows, one per shot whose window is open, sized from the
       shortest fire spacing (5 rows at the default build, 7 at ``CPS`` 2).
     - t_tx_overlap
   * - TR2
     - medium
     - A record that dropped data beats at a full output FIFO and was then
       aborted or stopped by the watchdog. Beat 0 TRUNC of its gate result
       read 0 while its closing beat had TRUNC set, because the abort marker
       cleared the flag and the truncation reached the gates only with the
       end item.
     - The output stage flags every sample item from the first dropped beat
       on, and the gate unit copies the held flag into the result on the end
       item or the abort marker.
     - t_abort_trunc_gate
   * - TR3
     - medium
     - A unit laid out alone takes ``rst_ni`` from the block's reset
       synchronizer, but the layout constraints made ``rst_ni`` a false path,
       which removed the recovery and removal checks of the unit's whole
       reset tree.
     - In the layout constraints, ``rst_ni`` is a false path only in layouts
       that contain the reset synchronizer, and otherwise keeps the input
       delays of the other inputs.
     - make pnr-check
   * - TR4
     - medium
     - Default build, shots A to D fire 860 cycles apart. Firmware aborts D
       just after its fire and arms again at once, and with a small
       ``PRF_PERIOD`` two more shots fire about 71 cycles apart. They take
       the fifth row and then A's row, so A's pulses with TX_DELAY near 3,870
       never fire, and nothing is flagged.
     - An arm acted on before cycle t_F + TX_WINDOW of a shot that an abort
       or the watchdog ended waits, and takes effect in that cycle.
       ``npa_seq`` counts the window from every fire.
     - t_tx_arm_wait, t_tx_abort_overlap
   * - TR5
     - low
     - Strobes that come early can bring fires closer than T_PRF_MIN, so a
       row can still be replaced.
     - No RTL change. The Errors table leaves the pulses of shots whose
       window is open unspecified after ``ERR.STROBE``.
     - none
   * - TR6
     - medium
     - No test ran shots whose pulse windows overlap, so the ring was never
       exercised.
     - A sweep at T_PRF_MIN with long transmit delays, five windows open at
       once at the default build and seven at ``CPS`` 2.
     - t_tx_overlap
   * - TR7
     - low
     - Weak checks in ``npa_tx``. ``quiet_after_window_a`` held by
       construction, the window check of the single row had no replacement,
       and no cover reached a replaced row.
     - ``fire_in_window_a`` (a pulse needs a fire within TX_WINDOW cycles),
       ``row_window_a`` (a row is open exactly TX_WINDOW - 1 cycles after its
       load) and ``row_lost_c``. ``row_kept_a`` stays.
     - make test (assertions on), make coverage
   * - TR8
     - low
     - The flip-flop table of the transmit rows lacked the largest build,
       ``NCH`` 128 at ``CPS`` 2 with 7 rows (13,626 flip-flops against 5,190
       at the default build).
     - Row added to the table in the microarchitecture.
     - none (document)
   * - TR9
     - medium
     - ``CPS`` 8, ``NBEAM`` 8, S = 47, L = 64, ``PRF_PERIOD`` 1 and a strobe
       every 7 cycles. Samples of the early strobes wait in the slot issue,
       but the sequencer went idle ``NBEAM`` cycles after the last strobe, and
       the next fire reset the sample count while 10 samples of the earlier
       shot still waited. No record got its last slot again, so the record
       descriptors were never popped.
     - The sequencer leaves acquire only in the cycle before the record's
       last slot. With strobes at least ``CPS`` apart the cycles are
       unchanged.
     - none. No test runs ``NBEAM`` 8 with early strobes, and the case was
       shown with a throwaway testbench. Listed in the README.
