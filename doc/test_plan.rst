Top-level test plan
===================

The top-level testbench drives ``npa_top`` through its ports only and checks
everything it sees against the transaction-level model, which it reaches over
DPI-C. The model and the testbench are written from the interface
specification. Expected values never come from the design.

Testbench
---------

The testbench top (``npa_tb``) instantiates the block with the build parameters
of the make call, a clock and an active-low reset that starts high and falls a
moment after time zero. Everything else is plain SystemVerilog classes on a
virtual interface, so the same sources run in the simulator and in Verilator.

- The AXI4-Lite master presents AW and W in random order with random gaps and
  delays BREADY and RREADY at random. Every write and read goes to the model as
  well, and BRESP, RRESP and the read data are compared wherever the model can
  know them. Status, error, interrupt and counter registers depend on timing
  that the model does not see, so the tests compare them at quiet points under
  a mask, or against counts that the scoreboards keep.
- The ADC driver strobes every ``CLK_PER_SAMPLE`` cycles with a controllable
  phase. Samples are a per-channel DC offset, uniform noise and, for every
  shot, one echo per receive beam placed on each channel at that law's own
  integer delay, so that it adds up in its beam. Echoes of full scale clip and
  raise the overrange bit. Every accepted strobe also goes to the model.
- One monitor samples all outputs at each rising edge in a fixed order. A rise
  of ``trig_o`` marks a shot fired on the strobe ``T_TX`` cycles earlier, and
  the model is told of it before the strobe of that edge. Every ``fire_o``
  bit is compared in every cycle with the pulse that the model predicts, and
  that pulse is checked against the transmit law that the testbench wrote.
- Both stream sinks drive TREADY at random with a per-test duty and can stall
  for a given number of cycles. The record scoreboard keeps one state per beam,
  checks the framing (START, TLAST, no beat between a closing beat and the next
  START, LAW constant in a record, TUSER TRUNC only on closing beats), skips the
  records that a closing beat reports as LOST, compares whole records beat for
  beat, and for a truncated record compares the delivered prefix and COUNT.
  The gate scoreboard assembles eight-beat results per beam, skips results
  dropped at a full gate FIFO by matching ENTRY and LAW in beat 0, and compares
  every beat. TRUNC in beat 0 of a gate result is checked against whether its
  record lost data beats.
- Every test has a cycle budget, and exceeding it is fatal. At the end the
  streams are drained and every counter is compared with the scoreboards:
  records delivered, truncated and lost, gate results delivered and dropped,
  and shots fired. Each shot must account for ``NBEAM`` records and gate
  results. A test also fails if its shots gave only zero samples, no gate A
  crossing or no fire pulse.

A test passes when the run exits with status 0 and prints its own PASS line.
Any mismatch is an ``$error``, and the final check turns a nonzero error count
into ``$fatal``.

Running
-------

``make test`` runs every test below in the simulator and in Verilator for the
build parameters given to make, one line per test and a closing
``N passed, M failed``. ``TB_SIMS`` selects the simulators. Logs are under
``build/<config>/tb/``. Each test has a fixed seed in ``dv/dv.mk``.

=================== ===========================================================
Test                What it does
=================== ===========================================================
``t_regs``          reset values of every register, a read in the first cycle
                    after reset, read and write with random WSTRB, clamps,
                    RO and WO behaviour, W1C and the error interrupt, overrange
                    bits, counters cleared by a write, SLVERR on unmapped
                    addresses, partial WSTRB on law memory and sequence tables,
                    banks and tables in use, ARM refused and ARM with DISARM,
                    a write and a read of one register presented together
``t_sweep_int``     a bank A sweep with integer delays under random
                    backpressure, writes to the idle bank and refused writes to
                    the live one during the sweep, a swap requested in
                    mid-sweep, then a single bank B sweep; DC removal, gain
                    trims and a clipped full-scale echo
``t_decim_env``     five single sweeps with a commit before each: envelope with
                    decimation 1, 7 and 16, RF with 7 and 16, a TCG ramp, and
                    a reduced ``NORM_SHIFT`` that saturates the beam sum
``t_reset_traffic`` reset asserted between edges during a sweep with records,
                    gate results and strobes in flight; a strobe in the last
                    release cycle (ignored) and a strobe and an AXI write in the
                    first cycle after reset; then a sweep from the laws kept
                    through the reset
``t_random_init``   a short sweep from a random start state of the block
``t_overrun``       single sweeps with the internal timer at ``T_PRF_MIN`` for
                    every strobe phase (no overrun, shots exactly one period
                    apart), at ``T_PRF_MIN - 1`` for every phase (at least one
                    overrun) and at 3/5 of it (every other trigger lost);
                    ``CNT_OVERRUN`` equals the triggers lost, which the gaps
                    between shots give, and the sweep position does not advance
                    on an overrun
``t_stall``         two 2,048-cycle record stalls at the shortest period (no
                    loss), a stall over enough 1,024-sample shots to overfill
                    the output FIFO (truncated and lost records, framing,
                    ``CNT_TRUNC`` cleared by a write), and a gate stream stall
                    over a whole sweep (dropped results, sweep end still
                    signalled)
``t_abort``         ``CMD.ABORT`` in mid-record, then the strobe watchdog in
                    mid-record (records closed with ABORT, zero gate fields,
                    ``IRQ.ABORT_END``, block disarmed), then a clean sweep
``t_skip``          entries with split banks and with a bank that the sweep
                    does not allow, a skipped last entry that still ends the
                    sweep, ``CNT_SKIPPED`` and the skip flags
``t_trig_ext``      external trigger edges: one while disarmed (ignored), the
                    trigger-to-fire latency, one during a shot (overrun), and a
                    transmit law whose late pulses are cut at ``TX_WINDOW``
``t_strobe_err``    two strobes one cycle apart while idle set ``ERR.STROBE``
                    and ``IRQ.ERROR``, and the following sweep is correct
=================== ===========================================================

Coverage of the specification
-----------------------------

The tables follow the sections of the interface specification. A feature marked
"not yet covered" has no test that checks it at the top level.

Clock, reset and time base
~~~~~~~~~~~~~~~~~~~~~~~~~~

============================================================= ==========================================
Feature or corner                                             Test
============================================================= ==========================================
outputs low while reset is asserted, falling without a clock  ``t_reset_traffic``, every test at start
edge
internal reset ends on the second edge, first cycle accepts   ``t_regs`` (read), ``t_reset_traffic``
an AXI transfer and a strobe                                  (write and strobe)
strobe during the release cycles ignored                      ``t_reset_traffic``
reset clears registers, FIFOs and shots, keeps law memory     ``t_reset_traffic``
and sequence tables
fire on the first strobe after T_SETUP, ``trig_o`` T_TX       every sweep test
later and high for 16 cycles
per-channel fire pulse, ``TX_EN``, ``PULSE_WIDTH``            every sweep test
pulse cut at ``TX_WINDOW``, ``ERR.TX_CUT``                    ``t_trig_ext``
busy time and ``T_PRF_MIN`` at the worst strobe phase         ``t_overrun``
============================================================= ==========================================

Channel processing and beamforming
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================================================= ==========================================
Feature or corner                                             Test
============================================================= ==========================================
DC removal bypassed (k = 0) and active (k > 0)                every sweep test, ``t_sweep_int``,
                                                              ``t_reset_traffic``, ``t_random_init``
gain trims and sat16                                          ``t_sweep_int``
positions before the fire read as zero                        ``t_sweep_int`` (delays beyond S - R)
integer delays, knots 1 to 7 out of reach never loaded        every sweep test
second-order knot segments, slopes and fractional phases      not yet covered
delay clamp, ``ERR.CLAMP`` and the record flag                not yet covered
aperture growth, taper and one-element aperture               not yet covered
apodization weights, default and reduced ``NORM_SHIFT``,      every sweep test, ``t_decim_env``
sat22
receive laws wrapping at the end of a bank                    every sweep test (entry 1)
============================================================= ==========================================

Echo processing and gates
~~~~~~~~~~~~~~~~~~~~~~~~~

============================================================= ==========================================
Feature or corner                                             Test
============================================================= ==========================================
reset FIR and Hilbert filters, RF output                      every sweep test
programmed FIR and Hilbert coefficients                       not yet covered
envelope output and magnitude                                 ``t_decim_env``, ``t_reset_traffic``
TCG points and slopes                                         ``t_decim_env``
decimation 1, 2, 3, 7 and 16, zero-padded last beat           ``t_decim_env``, ``t_reset_traffic``,
                                                              ``t_random_init``
gates A to D, follow mode, disabled gate, peak, fit,          every sweep test
crossing and gate A maxima
gate fields of an aborted record                              ``t_abort``
gate posting within 256 cycles                                not yet covered
============================================================= ==========================================

Streams
~~~~~~~

============================================================= ==========================================
Feature or corner                                             Test
============================================================= ==========================================
record framing, interleaved beams, LAW, BEAM, START, TLAST    every sweep test
beats held stable until TREADY                                every sweep test
2,048-cycle record stall loses nothing                        ``t_stall``
truncated record, COUNT, closing beat slot, lost records,     ``t_stall``
LOST count, ``CNT_TRUNC``, ``CNT_LOST``
gate result framing, eight beats, TRUNC on every beat         every sweep test, ``t_stall``
gate FIFO drop, ``CNT_GATE_DROP``, sweep end still signalled  ``t_stall``
============================================================= ==========================================

Shots, sweeps and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================================================= ==========================================
Feature or corner                                             Test
============================================================= ==========================================
internal PRF timer, ``CTRL.SINGLE``, sweep position           every sweep test
overrun counted, position held                                ``t_overrun``
``SWEEP_NEXT``, swap while disarmed, ``SWEEP_ACTIVE``         ``t_regs``, every sweep test
swap requested in mid-sweep applies at the boundary           ``t_sweep_int``
law memory and table writes refused while in use, allowed in  ``t_regs``, ``t_sweep_int``
the idle bank and table
settings shadow, read back and commit                         ``t_regs``, ``t_decim_env``
commit while a trigger is held, ``T_DRAIN``                   not yet covered
skipped entries, ``ERR.SKIP_BANK``, ``ERR.SKIP_SPLIT``,       ``t_skip``
``CNT_SKIPPED``, end marker of a skipped last entry
law numbers taken modulo ``NLAW``                             not yet covered
``CMD.ABORT``, strobe watchdog, ``IRQ.ABORT_END``             ``t_abort``
external trigger (``CTRL.TRIG_EXT``), edge while disarmed     ``t_trig_ext``
disarm in mid-sweep, ARM while a disarm finishes              not yet covered
ARM refused, ARM with DISARM                                  ``t_regs``
strobe too soon while idle, ``ERR.STROBE``                    ``t_strobe_err``
strobe too soon during a shot                                 not yet covered
overrange bits, ``OVR_CH``, ``ERR.OVERRANGE``, record OVR     ``t_regs``, ``t_reset_traffic``,
                                                              ``t_sweep_int``
reset values, RO, WO, RW with WSTRB, clamps, W1C, RC          ``t_regs``
unmapped addresses, partial WSTRB on memories                 ``t_regs``
``irq_o`` as IRQ_STATUS AND IRQ_ENABLE                        ``t_regs``, every sweep test
============================================================= ==========================================

Requests that meet
~~~~~~~~~~~~~~~~~~

============================================================= ==========================================
Case                                                          Test
============================================================= ==========================================
AXI write and read waiting together                           ``t_regs``
counter increment and clearing write in one cycle             not yet covered
W1C clear and a new set of the same bit                       not yet covered
swap and trigger                                              ``t_sweep_int`` (trigger held at the
                                                              boundary), not forced into one cycle
commit and a record tail in the pipeline                      not yet covered
law or sequence write and the live configuration              ``t_sweep_int``
ARM while a shot of a disarm is finishing                     not yet covered
trigger and ``CMD.DISARM`` together                           not yet covered
two triggers held during a commit                             not yet covered
============================================================= ==========================================

Cover points
------------

Each test checks that its own corner happened, so that a passing run cannot
have skipped it.

- Every sweep test: at least one nonzero data beat, one gate A crossing and
  one fire pulse.
- ``t_overrun``: no overrun at ``T_PRF_MIN`` in any phase, at least one at
  ``T_PRF_MIN - 1``, ``SEQ_LEN - 1`` at 3/5 of it.
- ``t_stall``: no truncated or lost record after the 2,048-cycle stalls, at
  least one truncated record after the long stall, at least one LOST count in a
  closing beat, and at least one dropped gate result when the sweep has more
  results than the gate FIFO holds.
- ``t_reset_traffic``: the first-cycle write is taken in that cycle, and only
  the overrange bit of the first-cycle strobe is set.
- ``t_abort``: ``NBEAM`` records closed with ABORT after the command and as
  many again after the watchdog.
- ``t_skip``: the shots use entries 0, 2, 0 and 2 exactly.
- ``t_trig_ext``: no shot from the edge while disarmed, one overrun, and
  ``ERR.TX_CUT`` set.
