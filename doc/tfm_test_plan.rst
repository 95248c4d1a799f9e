TFM engine test plan
====================

The TFM testbench drives ``npa_tfm_top`` through its ports only and checks what
it sees against the TFM model over DPI-C. The model and the testbench are
written from the TFM interface specification, and no expected value comes from
the design.

Model
-----

The model (``model/tfm``) has two layers. The cycle layer
(``npa_tfm_cycle.cpp``) is stepped once per clock cycle with what the ports
show in it: the strobe and its ADC words, the level of ``trig_i``, the image
handshake, and the register write and read that the block serves in that cycle.
It keeps every control and status register as the specification times it:

- the internal timer and the external trigger with its synchronizer, accepted
  triggers, overruns with the transmit position kept, and triggers ignored in
  the cycle of an arm, disarm or abort;
- the fire strobe, the pulse on ``fire_o`` and ``trig_o``, and the end of
  capture, processing and the shot from the processing schedule (g_0, T_ROW and
  the pipeline constants);
- the groups of four pixels of the last transmit, each issued through the
  credit gate on the count of committed beats, with the next row's column 0
  held only by its prefill, and each beat written T_PROC_LAST - 1 cycles after
  its group's last pixel;
- ARM, DISARM and ABORT acted on in h + 2, held arms, commits applied in the
  first cycle with no frame in progress, and the strobe watchdog;
- the output FIFO's count from those beat writes and the transfers seen, for
  OUT_EMPTY, the gate and aborts, which drop a frame with no beat written and
  otherwise keep exactly the beats written up to the abort and take the groups
  behind them off the count;
- every event counted or set at the end of its cycle, with an event winning
  over a clearing write of the same cycle.

From that state it predicts ``fire_o``, ``trig_o`` and ``irq_o`` for the next
cycle and answers a read with the state of the cycle that serves it.

The data layer (``npa_tfm_model.cpp``) holds the shadowed settings and tables
with their reset values, read-back masks, SLVERR cases and grid check. It runs
the channel processing and the Hilbert FIR on every strobe with the settings
active in that strobe's cycle, keeps the analytic samples of the open shot's
capture window, and forms the shot's terms pixel by pixel with the exact square
roots, the single rounding to 1/16 sample, the aperture bits and the zero reads
outside the capture. After the frame's last transmit it forms the magnitudes,
the output shift and the beats with TUSER and TLAST. The scene harness drives
this layer alone, by events.

A frame that ends early (abort, watchdog) with a beat written is marked cut
after the beats written, and the stream check expects that prefix and then a
closing beat. A dropped frame is expected nowhere on the stream.

``make tfm-model-test BLOCK=tfm`` runs the model's self-tests, which are part of
``make test BLOCK=tfm``:

================ ===============================================================
Self-test        What it checks
================ ===============================================================
test_tfm_arith   integer square root over the 60-bit range, rounding of p16 at
                 negative P, lattice entries and aperture edges worked by hand,
                 every pair of an odd grid within 1/32 + 1/512 sample of the
                 double-precision round trip, channel samples and the DC
                 estimate, Hilbert sums and saturation, output rounding and
                 saturation, a coherent full-scale image at NCH 64 with 64
                 transmits (TF4) worked by hand, every grid-check rule
test_tfm_regs    reset values, field masks, byte strobes, SLVERR on unmapped
                 addresses and partial table writes, W1C per byte, RC counters,
                 refused commits, arm with TX_COUNT 0, command priorities
test_tfm_frame   a three-transmit frame at the corner build against a second,
                 plain implementation of the formulas on whole arrays, TUSER and
                 TLAST, the OVERRANGE flag, frames cut in capture and after
                 their pixels were formed, drops in setup
test_tfm_cycle   arm and command timing, a timer shot with its fire and trigger
                 pulses, events against clearing writes, held arms, and the
                 credit gate at the corner build: the shot end with the stream
                 ready, exactly 512 groups against a stalled stream, the issue
                 one cycle after a beat is taken, a pause at a row boundary of
                 a narrow grid, and an abort with groups in flight
================ ===============================================================

Testbench
---------

The testbench (``dv/tfm/tb``) is plain SystemVerilog classes on a virtual
interface, so the same sources run in the simulator and in Verilator.

- The AXI4-Lite driver presents AW and W together or with a skew of up to two
  cycles either way. The monitor steps the model one cycle behind the ports,
  because the write or read that a cycle serves shows only by the BVALID or
  RVALID that rises in the next. It compares BRESP, RRESP and the data of every
  read with the model.
- The ADC driver strobes every ``CLK_PER_SAMPLE`` cycles. Each channel carries
  a DC offset, uniform noise and the echo of one point reflector placed at a
  pixel of the grid, at its round trip for the shot's element. Samples beyond
  full scale clip and raise the overrange bit. It can stop, insert an early
  strobe, or place a strobe in a given cycle.
- ``fire_o``, ``trig_o`` and ``irq_o`` are compared with the model in every
  cycle. The rise of ``fire_o`` also places the echo of the shot in the ADC
  words.
- The stream sink drives TREADY always, at a random duty, through a stall
  window, or by force. During the last transmit it can also hold TREADY low
  until the model's count of committed beats for the next cycle reaches a
  given value, so that beats leave only while the gate is at its limit. Every
  transfer is compared with the model beat for beat, with its TUSER and TLAST.
- Concurrent assertions check that no port is active while the block is in
  reset, that TVALID holds its beat until TREADY, that TLAST is low without
  TVALID, that BVALID and RVALID hold, that at most one element fires, and that
  no control output or offered beat holds an unknown bit.
- The assertion checkers of the formal proofs are bound into the block, so
  their properties run in every test.
- Each test ends with the model's own event faults, the beats still expected,
  and its verdict line.

``make test BLOCK=tfm`` runs every test at the build given, in both simulators
(``TB_SIMS``), on fixed seeds. The CI builds are the default
(``tfm_n64_c4_a12_d2048_p65536``) and the corner
(``tfm_n16_c2_a14_d512_p4096``). A failing test listed in
``dv/known_issues.tsv`` for its build is reported but does not fail the target.

Tests
-----

Unless noted, a test uses a 32 x 8 grid under the middle of the array, a
capture of L = 128, two or three transmits and the timer at a period of one
cycle, so that every shot starts as soon as the last one ends. The tests from
``t_tfm_commit_frames`` on use 16 x 2 to 16 x 4 grids with L = 64 to keep them
short, and most of them read status and counters from a second process at
random cycles while they run.

===================== ==============================================================
Test                  What it covers
===================== ==============================================================
t_tfm_regs            reset values, every register and table entry against the
                      model, masks, byte strobes, AW/W skew, SLVERR cases with
                      read data 0, read-only writes, W1C per byte, IRQ_ENABLE and
                      ``irq_o``, a write and a read waiting together, RC counters
t_tfm_random          four frames with random grid, pitch, S, L, T0, aperture,
                      shifts, DC filter, fire width, transmit list, weights, trims
                      and one Hilbert coefficient, random backpressure
t_tfm_backpressure    two continuous frames at a TREADY duty of 30% with a
                      4,500-cycle stall
t_tfm_errors          an early strobe (ERR.STROBE) and a reset, since the DC
                      estimates are open after it, arm with TX_COUNT 0, SLVERR
                      cases, clipped echoes (OVR_CH, ERR.OVERRANGE and the
                      frame's OVERRANGE flag)
t_tfm_overrun         an external trigger in capture is lost and counted, the
                      frame still covers its list, a trigger while disarmed is
                      ignored
t_tfm_one_tx          frames of one transmit, with and without backpressure
t_tfm_stall_last      a 30,000-cycle stall during the last transmit of a 64 x 40
                      grid, longer than the FIFO holds, with overruns counted,
                      then a frame whose beats leave only in cycles with 512
                      beats committed, one that takes them at random with 511
                      or more, and two continuous frames where the stream
                      stops after the first one's last group, so that the
                      second one's first group waits at the limit; status and
                      counters read every 0 to 12 cycles, every interrupt
                      enabled
t_tfm_slow_stream     continuous frames of one transmit on a 256 x 16 grid at
                      TREADY duties of 10, 22, 25, 26 and 50%, then of two
                      transmits on 128 x 20 at 20%, each run disarmed in
                      mid-frame; a 2,600-cycle stall fills the FIFO in the
                      first frame's last transmit, and in every other run
                      beats leave only at the limit over that transmit's last
                      eight groups and then none until the next frame's last
                      transmit has begun, so its first group waits behind the
                      frame before; every run must hold the gate at its limit
                      and one must hold a first group; then an abort with the
                      FIFO full and a frame armed while the closing beat
                      waits, whose first group is held with 513 and then 512
                      beats committed; status and counters read every 0 to 12
                      cycles
t_tfm_commit_in_frame a commit written in mid-frame stays pending, the frame
                      finishes on the old settings and the next uses the new
t_tfm_reset_alone     every register and table back at its reset value after a
                      reset while idle
t_tfm_reset_traffic   resets in capture, while a beat is offered on a stalled
                      stream, and at random points of a register write
t_tfm_reset_first     a write, a strobe and a trigger edge in the first cycle
                      after reset, the strobe's sample read by the next frame
                      through the Hilbert window, then a read in the first cycle
t_tfm_random_init     reset values and a frame after a start from random flop
                      values
t_tfm_abort_full      TF1: abort with the FIFO full, before and after one beat
                      has left, where exactly 512 beats and a closing beat
                      follow, then an abort while beats leave only at 512
                      committed, with groups in flight
t_tfm_abort_drop      TF1: abort in setup, in the first shot's capture and in the
                      second shot's capture; three frames dropped, none seen
t_tfm_abort_process   aborts at random points of the processing of a first shot
                      and of a last shot with the stream ready, each followed by
                      a whole frame on the same settings
t_tfm_abort_last_beat aborts acted on in the cycle before the last beat of a frame
                      is written, in that cycle and in the cycle after; a closing
                      beat only for the first, the whole frame for the others,
                      no drop counted
t_tfm_period_narrow   TF2: shots back to back on a 16 x 4 grid at M = 2, each
                      within T_SHOT_MIN, then two frames at T_SHOT_MIN with no
                      overrun
t_tfm_period_wide     TF2: the same on 256 x 256 (256 x 16 at NPIX_MAX 4096)
t_tfm_commit_check    TF3: each grid-check rule refused (L of 66, 65, 60 and
                      ASCAN_DEPTH + 4, NX of 18, 12 and 260, NZ of 0, NX NZ over
                      NPIX_MAX, M of 3 and 0, TX_COUNT above NCH, a list past
                      NCH), then a frame on
                      the settings from before
t_tfm_read_edge       TF3: a pair placed by T0 at p = L - 1.5, phase 8
t_tfm_full_scale      TF4: NCH transmits on a constant full-scale input with every
                      gain and weight at its largest, both signs, at output
                      shifts 13 and 0
t_tfm_wdog            TF5: strobes stopped in setup, in the wait for the fire and
                      in capture; each ends with ERR.WDOG, idle and disarmed, and
                      a dropped frame
t_tfm_read_before     read positions wholly and partly before the first sample
t_tfm_read_last       read positions whose window starts at the last sample
t_tfm_phase_limit     a pair at the last sample with phase 15/16
t_tfm_aperture_empty  pixels whose aperture holds no receive element read zero
t_tfm_aperture_tx     pixels outside the transmit element's aperture
t_tfm_throughput      frames of one and three transmits of full-size shots, see
                      below (Verilator only)
t_tfm_commit_frames   five commits, each written at a random cycle of a frame of
                      a continuous run, with a new 16-column grid, transmit list,
                      S, T0, aperture, fire width, DC_SHIFT, output shift and
                      shot period, and 4 to 11 random gain trims, receive and
                      transmit weights and Hilbert coefficients; half of them
                      set the timer to one cycle, so that a later commit meets
                      a trigger in its own cycle
t_tfm_commit_trims    gain trims and DC_SHIFT committed together with an arm,
                      with the commit applying at each phase of the strobes,
                      the timer at one cycle and S = 0, so the Hilbert window
                      of the first capture samples holds strobes from both
                      sides of the commit; a commit one cycle off changes the
                      image
t_tfm_disarm_fire     disarms acted on from two cycles before an accepted trigger
                      to T_SETUP + ``CLK_PER_SAMPLE`` + 3 cycles after it, and in
                      a continuous run around the trigger and fire of the second
                      frame
t_tfm_trigger_period  three timer runs at T_SHOT_MIN - 40 to + 20 cycles, then ten
                      pin triggers of 1 to 6 cycles at T_SHOT_MIN - 50 to + 30
                      apart and three while disarmed; overruns and lost
                      triggers come from the model
t_tfm_status_reads    STATUS, ERR, IRQ_STATUS, OVR_CH0 and the counters read
                      every 0 to 12 cycles through a continuous run with the
                      timer at one cycle, with clearing writes of counters,
                      W1C registers and IRQ_ENABLE at random cycles, a commit,
                      an abort and an arm while armed, after which CNT_OVERRUN
                      is read at once
t_tfm_clear_on_event  a clearing write to ERR served two cycles before to two
                      cycles after an overrange strobe and an early strobe; in
                      the event's own cycle the bit stays set (cover point
                      ``clear_meets_event_c``)
t_tfm_delay_extremes  the extreme delay settings, see below (Verilator only)
===================== ==============================================================

``t_tfm_abort_last_beat`` takes the cycle of the last beat's FIFO write from the
processing schedule of the specification (g_0, T_ROW and T_PROC_LAST, from the
fire it sees) and places each abort by the cycle of its register write.

The corner tests place a chosen pair exactly: they commit the grid with T0 = 0,
ask the model for the pair's p16, and shift T0 by a multiple of 64 so that the
pair lands on the target. Each also counts, over the whole grid, the pairs
that reach the corner, and fails when there are none.

Throughput
----------

``t_tfm_throughput`` runs full-size shots (256 x 256, M = 2, L = 2,048, S = 0)
with the timer at a period of one cycle, so that each shot starts as soon as
the last one has ended. It measures the frame time from the first fire to the
last beat for frames of one and of three transmits, takes the shot time from
the fire-to-fire interval, and checks that the frame time grows by exactly that
shot time per transmit (within two strobes). At the default build it fails when
64 shot times exceed 64 x (8,192 + 65,536 + 1,024) cycles. The figures appear
on the test's ``figure`` line, which ``make tfm-figures BLOCK=tfm`` collects
after running this test and the two period tests.
Full-size shots take about 300,000 cycles, which only Verilator runs within the
time limit of a test, so this test runs in Verilator alone.

Extreme delay settings
----------------------

``t_tfm_delay_extremes`` runs two frames of one transmit on a 16-column grid of
512 rows (256 at the corner, where NPIX_MAX holds no more), with T0 at its most
negative value (-8,192 samples). The first has S = 65,535, Z0 and DZ at their
largest, so Z reaches 24,511 samples at the corner and 40,895 at the default
build. The second has S = 0 and rows from about 4,100
samples, 1/4 sample apart, where the most negative T0 brings the echo into the
window. A point reflector is placed on the first row whose round trip lands in
the middle of the window. At the corner no row of the first frame reaches it,
because the round trip of the deepest row falls short of S, so that frame
checks an image of zero reads. Every beat is compared with the model. The first
frame's capture needs 65,822 strobes, about 132,000 cycles at the corner and
263,000 at the default build, so the test runs in Verilator alone.

Limits
------

- A strobe sooner than ``CLK_PER_SAMPLE`` cycles leaves the DC estimates open
  until a reset, so ``t_tfm_errors`` resets the block after its early strobe
  before it compares a frame.
- An abort acted on while the last beat of a frame is written, or in the shot's
  end cycle, meets a complete frame. The model counts it in ``CNT_FRAMES`` in the
  shot's end cycle, as for a frame that was not aborted. The specification does
  not give that cycle, and no test reads the counter within two cycles of it.
- ``CTRL.TRIG_OUT_EN`` is taken in the fire strobe's cycle. No test changes it
  during a pulse.
