TFM engine test plan
====================

The TFM testbench drives ``npa_tfm_top`` through its ports only and checks what
it sees against the TFM transaction-level model over DPI-C. The model and the
testbench are written from the TFM interface specification, and no expected
value comes from the design.

Model
-----

The model (``model/tfm``) holds the registers and tables with their reset
values, read-back masks, SLVERR cases, W1C and RC bits, the shadow and its
commit with the grid check, and the ARM, DISARM and ABORT priorities. It runs
the channel processing and the Hilbert FIR on every strobe it is given, keeps
the analytic samples of the open shot's capture window, and forms the shot's
terms pixel by pixel with the exact square roots, the single rounding to 1/16
sample, the aperture bits and the zero reads outside the capture. After the
frame's last transmit it forms the magnitudes, the output shift and the beats
with TUSER and TLAST. It is timed by events, not cycles: the testbench gives it
every accepted strobe and every register access in cycle order, and each shot's
fire index F as seen on ``fire_o``.

A frame that ends early (abort, watchdog) is marked cut. The stream check then
accepts a prefix of the frame's beats followed by a closing beat, or nothing at
all when no beat was seen, and counts the frame as closed or dropped. A cut
frame whose capture was not complete must be dropped.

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
================ ===============================================================

Testbench
---------

The testbench (``dv/tfm/tb``) is plain SystemVerilog classes on a virtual
interface, so the same sources run in the simulator and in Verilator.

- The AXI4-Lite driver presents AW and W together or with a skew of up to two
  cycles either way. One monitor hands each write to the model in the cycle its
  BVALID rises and each read in the cycle its RVALID rises, and compares BRESP
  and RRESP every time. Read data is compared with the model only at quiet
  points, because status, error and counter bits depend on timing that the
  model does not keep.
- The ADC driver strobes every ``CLK_PER_SAMPLE`` cycles. Each channel carries
  a DC offset, uniform noise and the echo of one point reflector placed at a
  pixel of the grid, at its round trip for the shot's element. Samples beyond
  full scale clip and raise the overrange bit. It can stop, insert an early
  strobe, or place a strobe in a given cycle.
- The pulser monitor takes the rise of ``fire_o`` as the shot's fire, two
  cycles after the strobe it fired on, and gives the element and F to the
  model. It checks one element at a time, the pulse width against
  ``FIRE_WIDTH`` and ``trig_o`` against the 16 cycles that follow the fire.
- The stream sink drives TREADY always, at a random duty, through a stall
  window, or by force. Every transfer is compared with the model beat for beat,
  with its TUSER and TLAST.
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
cycle, so that every shot starts as soon as the last one ends.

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
t_tfm_errors          an early strobe (ERR.STROBE), arm with TX_COUNT 0, SLVERR
                      cases, clipped echoes (OVR_CH, ERR.OVERRANGE and the
                      frame's OVERRANGE flag)
t_tfm_overrun         an external trigger in capture is lost and counted, the
                      frame still covers its list, a trigger while disarmed is
                      ignored
t_tfm_one_tx          frames of one transmit, with and without backpressure
t_tfm_stall_last      a 30,000-cycle stall during the last transmit of a 64 x 40
                      grid, longer than the FIFO holds, with overruns counted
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
                      has left; exactly 512 beats and a closing beat follow
t_tfm_abort_drop      TF1: abort in setup, in the first shot's capture and in the
                      second shot's capture; three frames dropped, none seen
t_tfm_abort_process   aborts at random points of the processing of a first shot
                      and of a last shot with the stream ready, each followed by
                      a whole frame on the same settings
t_tfm_period_narrow   TF2: shots back to back on a 16 x 4 grid at M = 2, each
                      within T_SHOT_MIN, then two frames at T_SHOT_MIN with no
                      overrun
t_tfm_period_wide     TF2: the same on 256 x 256 (256 x 16 at NPIX_MAX 4096)
t_tfm_commit_check    TF3: each grid-check rule refused (L of 66, 65, 60 and
                      ASCAN_DEPTH + 4, NX of 18, 12 and 260, NZ of 0, NX NZ over
                      NPIX_MAX, M of 3 and 0, a list past NCH), then a frame on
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
===================== ==============================================================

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
on the test's ``figure`` line, which ``make tfm-figures BLOCK=tfm`` collects.
Full-size shots take about 300,000 cycles, which only Verilator runs within the
time limit of a test, so this test runs in Verilator alone.

Limits
------

- The model applies a commit written in mid-frame when the last capture of the
  frame ends, where the block applies it after the frame's last beat. A trim,
  DC filter or Hilbert change in such a commit would reach the model a few
  strobes early, so no test changes channel settings in mid-frame.
- A strobe sooner than ``CLK_PER_SAMPLE`` cycles leaves the frame's content
  open, so the early strobe of ``t_tfm_errors`` comes while idle, more than 63
  strobes before the next fire, with the DC filter off.
- The model is not told of triggers from the timer, so a frame whose
  committed ``TX_COUNT`` becomes zero while armed is not predicted, and
  ``CNT_OVERRUN`` is compared only in ``t_tfm_overrun``, where the testbench
  places each trigger itself. For the same reason a fire that comes within
  T_SETUP + ``CLK_PER_SAMPLE`` cycles (counted in strobes) of a DISARM acted on
  between frames is taken as the first shot of a frame triggered before the
  DISARM, which then ends the run.
- An abort that lands just after the last beat of a frame was written leaves
  that frame whole on the stream. The model accepts either the whole frame or
  a prefix and a closing beat for a frame it saw complete, so a design that
  closed such a frame early would pass.
