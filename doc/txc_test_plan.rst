Coded transmit beamformer test plan
===================================

The testbench drives ``npa_txc_top`` through its ports only and compares every
element's word and enable, ``trig_o`` and ``irq_o`` in every cycle, and every
register response and read, with a transaction-level model over DPI-C. The
model and the tests are written from the interface specification of the coded
transmit beamformer, and no expected value comes from the design.

Model
-----

The model (``model/txc``) is stepped once a cycle. Its state is that of one
cycle: a register access served in that cycle is given first, then the cycle's
``strobe_i`` and ``trig_i``, and the model moves to the next cycle with that
cycle's outputs formed. A write changes the registers at the end of its serving
cycle, after the cycle's own events have been formed and before they are
recorded, so an event wins over a clearing write as the specification requires.

It holds the registers with their reset values and field masks, the W1C, RC
and command bits with their priorities, the shadowed settings and descriptors
with the commit check, ``SWEEP_NEXT`` and ``SWEEP_ACTIVE`` with the swap check,
and the three data ports with their address registers, staging registers and
refusals. The waveform memories, the law memory and the sequence tables keep
their contents through a reset, and the tests write what they use.

The sequencer follows the specification's cycle rules: the PRF timer and the
synchronized external trigger, the accepted, held and overrun outcomes, the
fetch of T_FETCH cycles resolved with the table, banks and descriptors active
in the cycle after its issue, skipped entries, the sweep boundary with pending
swaps and commits, setup, the strobe wait and the watchdog, the fire cycle F,
the shot end E and the disarm and abort rules. At a fetch it forms each
element's words n = -1 to L + 1 with the 16-phase cubic coefficients, the
weight, the rounding half up and the symmetric saturation, and records the
first clipped word.

``make txc-model-test BLOCK=txc`` runs the self-tests, which are part of
``make test BLOCK=txc``:

================ ===============================================================
Self-test        What it checks
================ ===============================================================
test_txc_arith   the coefficient table (phase 0 the unit tap, phase 8 the
                 (-1, 9, 9, -1) / 16 taps, every row summing to unity), words of
                 an integer delay with zero words -1, L and L + 1, word -1 at
                 phase 15/16, a one-sample waveform, weights 0 and -1023,
                 overshoot and clipping, every word within half an LSB plus
                 the coefficient rounding of a double-precision interpolation
test_txc_regs    reset values at the default and corner builds, field masks,
                 byte strobes, CMD without ``wstrb[0]``, SLVERR on unmapped
                 addresses and descriptors past NWAVE, law rows written at slot
                 3, address wrap of every port, sign extension of samples,
                 refused data port accesses, the event that wins over its
                 clear, ``irq_o`` from h + 2, refused and applied commits and
                 swaps
test_txc_shot    two shots of a two-entry sweep cycle by cycle against the word
                 and enable formulas, a held trigger after an arm accepted at
                 x + T_FETCH, the single sweep's end, an overrun, an abort in
                 play, the watchdog, a swap applied at the boundary
================ ===============================================================

Testbench
---------

The testbench (``dv/txc/tb``) is plain SystemVerilog classes on a virtual
interface, so the same sources run in the simulator and in Verilator.

- The AXI4-Lite driver presents AW and W together or with a skew of up to two
  cycles either way, and with a chosen percentage delays each VALID and each
  READY by random cycles. The monitor serves each write to the model in the
  cycle after its later AW or W handshake and each read in the cycle after its
  AR handshake, checks that BVALID and RVALID rise in the cycle after that, and
  compares every BRESP, RRESP and read data with the model. A read whose AR
  handshake meets the later handshake of a write is served two cycles after the
  write's B handshake.
- The strobe driver strobes every ``CLK_PER_SAMPLE`` cycles. It can stop, or
  insert one strobe a cycle after a regular one.
- The external trigger is driven high for a few cycles, or placed so that its
  trigger falls in a given model cycle.
- The output checker compares all ``NCH`` words and enables with the model in
  every cycle after the synchronized reset, and ``trig_o`` and ``irq_o`` too.
  It reports the first differing element of a cycle with its expected and seen
  word and enable.
- Concurrent assertions check that every output is quiet while the block is in
  reset, that BVALID and RVALID hold until their READY, that no output or read
  data holds an unknown bit, and that no element has a nonzero word while its
  enable is low.
- Each test ends with the model's own faults and its verdict line, which
  includes the counts of cycles, nonzero words, enables, shots, writes and
  reads checked.

``make test BLOCK=txc`` runs every test at the build given, in both simulators
(``TB_SIMS``), on fixed seeds. The CI builds are the default
(``txc_n64_w12_d1024_v8_l256_c4``) and the corner
(``txc_n16_w8_d256_v2_l32_c2``). A failing test listed in
``dv/known_issues.tsv`` for its build is reported but does not fail the target.

Tests
-----

Unless noted, a test loads one band-limited waveform per descriptor into its
own rows of every element (by broadcast) and gives the first rows of a few
elements their own samples, writes laws with random delays, weights (about one
in ten silent) and waveform indices, and fires from the external trigger.

===================== ==============================================================
Test                  What it covers
===================== ==============================================================
t_txc_regs            every register at reset, random values whole and by byte,
                      read-only writes, CMD reads, unmapped addresses and
                      descriptors past NWAVE, address bits 1:0 ignored
t_txc_data_ports      laws of both banks read back in one stream, law, entry and
                      word wrap, both sequence tables, waveform rows of one
                      element and by broadcast, bits above DAC_W, refused
                      accesses (element past NCH, partial strobes, a broadcast
                      read)
t_txc_single          a single sweep with the strobe alignment on and then off
t_txc_continuous      continuous sweeps from the timer over both banks, then
                      table 1 written while table 0 runs and swapped in
t_txc_golay           a Golay pair per law: three steered laws, six entries whose
                      selects differ in the low bit
t_txc_random          four rounds of random laws, entries, banks, table, lead,
                      tail, alignment and timer or trigger
t_txc_backpressure    register traffic at 40% VALID and READY delays and random
                      AW/W skew while continuous sweeps run
t_txc_errors          refused commits (descriptor past the memory, length 0 and
                      WAVE_DEPTH + 1), refused swaps (SEQ_LEN 0 and 2 NLAW + 1,
                      no bank), arm while armed, an early strobe, table and bank
                      in use refused and the free ones taken, command priorities,
                      CMD without ``wstrb[0]``
t_txc_overrun         triggers while a shot plays, counted and skipped, the
                      position kept, CNT_OVERRUN cleared by a write
t_txc_watchdog        strobes stopped while a shot waits: abandoned at
                      t + T_SETUP + WDOG, the position advances; WDOG 0 waits
                      until an abort
t_txc_wdog_trigger    a timer trigger in the cycle of a watchdog abandon, while
                      the next entry is still fetched, is held until the fetch
                      ends and fires the next entry whole
t_txc_held_arm        a refused arm keeps a held external trigger, which fires
                      when the first entry is ready
t_txc_bank_skip       entries of bank B skipped in a bank A sweep, then bank A
                      entries skipped in continuous bank B sweeps
t_txc_law_in_use      law writes to a bank in use refused while armed and while
                      busy after a disarm, the free bank written
t_txc_wave_armed      waveform writes and reads while armed and busy refused with
                      ERR.WAVE, the memory unchanged
t_txc_reset_alone     every register back at reset after a reset while idle
t_txc_reset_traffic   resets during the first fetch, in play and at random points
                      of a register write, then a sweep
t_txc_reset_first     a write, a strobe and a trigger edge in the first cycle
                      after reset, then a read in the first cycle
t_txc_random_init     reset values and a sweep after a start from random flop
                      values
t_txc_abort_setup     an abort in setup, in the strobe wait and in play; the
t_txc_abort_wait      phase at the abort's action is checked, a shot stopped
t_txc_abort_play      before its fire never fires
t_txc_reset_setup     a reset in setup, in the strobe wait and in play
t_txc_reset_wait
t_txc_reset_play
t_txc_abort_quiet     every enable on, then an abort: every enable low and every
                      word zero from x + 1, checked on the pins
t_txc_max_delay       a delay of 4,095 + 15/16 cycles with a WAVE_DEPTH waveform
                      and EN_LEAD and EN_TAIL at 63
t_txc_phase15         zero delay with phase 15/16 and a full-scale first sample;
                      the model's word -1 is nonzero, and the pins match it
t_txc_one_sample      a one-sample waveform at many phases, with and without the
                      alignment
t_txc_weights         weights 0, -1023, 1023 and -1024 on full-scale samples
t_txc_overshoot       an overshooting full-scale waveform at phase 8: clipped
                      words, ERR.CLIP, CNT_CLIPPED, ``irq_o``; none at phase 0
t_txc_short_shot      shots shorter than the next fetch with the timer at one
                      cycle: overruns while a shot plays, held triggers while the
                      fetch runs
t_txc_trig_at_end     a trigger in the end cycle E of a long shot (accepted at
                      once) and of a one-sample shot (held until the fetch ends)
t_txc_trig_after_arm  a trigger in each cycle x to x + T_FETCH + 1 after an arm:
                      ignored at x, accepted at x + T_FETCH, or at once after it
t_txc_swap_mid        continuous sweeps at the shortest shot period; bank B
                      laws, table 1, new descriptors and EN_LEAD requested in
                      mid-sweep; the first shot of the new sweep checked cycle by
                      cycle and no trigger skipped
t_txc_en_edges        EN_LEAD and EN_TAIL at 0 and 63 with a zero-delay element
                      and the external trigger
t_txc_meet            requests placed in exact cycles: a CNT_SHOTS clear served
                      in the fire cycle, a SWAP served in a boundary cycle (it
                      misses it) and one a cycle earlier (it applies there),
                      ABORT acted on in the fire cycle, a trigger in the cycle
                      of a DISARM, an ERR clear in the cycle of an early strobe,
                      and a write and a read whose handshakes meet
t_txc_stop_edges      a disarm while a shot waits for its strobe (the shot fires,
                      no fetch or sweep end follows), an abort in the cycle of
                      the fire strobe (the shot never fires), and a trigger in
                      the cycle in which a single sweep ends at a skipped entry
                      (ignored)
t_txc_throughput      see below (Verilator only)
===================== ==============================================================

Cover points
------------

The monitor counts cover points from the model's view of each cycle and each
test prints them on its ``cover`` lines. A test named below fails when its own
point is not reached.

==================== ================================================ ====================
Cover point          Reached when                                     Required by
==================== ================================================ ====================
trigger_accepted     a trigger is accepted                            (every sweep test)
trigger_held         a trigger is held while the next entry is        t_txc_short_shot
                     fetched
trigger_overrun      a trigger comes while a shot is in progress      t_txc_short_shot
sweep_end            a sweep ends
fire_aligned         a shot fires on a strobe                         t_txc_single
fire_unaligned       a shot fires with the alignment off              t_txc_single
en_lead_0, _63       a shot fires with EN_LEAD 0 or 63                t_txc_en_edges
en_tail_0, _63       a shot fires with EN_TAIL 0 or 63                t_txc_en_edges
select_odd           a shot fires with an odd waveform select         t_txc_golay
law_bank_a, _b       a shot fires a law of bank A or B                t_txc_continuous (B)
abort_in_phase_N     CMD.ABORT acts in phase N (0 idle, 1 setup,      t_txc_abort_setup,
                     2 wait, 3 play)                                  _wait, _play (phase
                                                                      checked directly)
reset_in_phase_N     the reset is asserted in phase N                 t_txc_reset_setup,
                                                                      _wait, _play
==================== ================================================ ====================

Throughput
----------

``t_txc_throughput`` runs a single sweep of 282 entries over 141 laws, laws in
both banks taken in turn, each law fired by two entries whose selects pick the
two waveforms of a Golay pair. The waveforms are 1,024 samples, every law has
one element at a delay of 2,048 cycles, the alignment is off and the timer runs
at P_min of the specification for W = 3,072. The test checks that every entry
fires, that consecutive ``trig_o`` pulses are exactly one period apart and that
no trigger is counted as an overrun, and prints its ``figure`` line. At a
smaller build the sweep keeps its shape within the build: NLAW / 2 + NLAW / 8
laws, waveforms of half of WAVE_DEPTH and delays up to 256 cycles. At the
default build the sweep runs about 870,000 cycles with 64 elements compared in
every cycle, which only Verilator runs within the time limit of a test, so
this test runs in Verilator alone.

Limits
------

- The model resolves a fetch's words at its issue, from the waveform memory of
  that cycle. The specification forbids waveform writes while the block is
  armed or busy, so the result is the same.
