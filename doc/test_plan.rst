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
  the model is told of it before the strobe of that edge. The model's pulse
  of each channel is checked against the transmit law that the testbench
  wrote and kept until its last cycle has passed. Shot windows overlap at
  ``T_PRF_MIN``, so every ``fire_o`` bit is compared in every cycle with the
  union of the pulses of all shots whose window is still open, and a pulse
  outside the window of every shot is an error.
- Both stream sinks drive TREADY at random with a per-test duty and can stall
  for a given number of cycles. The record scoreboard keeps one state per beam,
  checks the framing (START, TLAST, no beat between a closing beat and the next
  START, LAW constant in a record, TUSER TRUNC only on closing beats), skips the
  records that a closing beat reports as LOST, compares whole records beat for
  beat, and for a truncated record compares the delivered prefix and COUNT.
  The gate scoreboard assembles eight-beat results per beam, skips results
  dropped at a full gate FIFO by matching ENTRY and LAW in beat 0, and compares
  every beat. TRUNC in beat 0 of a gate result must equal TRUNC in the closing
  beat of its record, for aborted records too.
- Every test has a cycle budget, and exceeding it is fatal. At the end the
  streams are drained and every counter is compared with the scoreboards:
  records delivered, truncated and lost, gate results delivered and dropped,
  and shots fired. Each shot must account for ``NBEAM`` records and gate
  results. A test also fails if its shots gave only zero samples, no gate A
  crossing or no fire pulse.

A test passes when the run exits with status 0, prints its own PASS line and
logs no error. Any mismatch is an ``$error``, and the final check turns a
nonzero error count into ``$fatal``. A failed assertion ends the simulator's
run with status 1, while Verilator logs it as an ``%Error`` line and goes on
under the raised error limit, so the rules fail a Verilator run on any such
line.

Running
-------

``make test`` runs every test below in the simulator and in Verilator for the
build parameters given to make, one line per test and a closing
``N passed, M failed``. ``TB_SIMS`` selects the simulators. Logs are under
``build/<config>/tb/``. Each test has a fixed seed in ``dv/dv.mk``.

``t_throughput`` runs about 820,000 cycles at the default build, nearly twice
as many as the next longest test, and took 107 s in the simulator on two cores
against 54 s for that test and about 30 s for most others.
It therefore runs in Verilator alone (``TB_VERILATOR_ONLY`` in ``dv/dv.mk``)
whenever Verilator is among ``TB_SIMS``. A call with ``TB_SIMS=sim`` still
runs it in the simulator.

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
``t_gates_edges``   twelve gate cases, one per shot, with zero Hilbert
                    coefficients so that the envelope is exactly ``|I|``:
                    windows from sample 0 and to L-1, longer than the record,
                    past it and past 16 bits, a gate that never crosses,
                    followers of a crossed, an uncrossed and a disabled gate A
                    with start offsets 0 and above, seven maxima with ties,
                    flat tops, windows on falling edges with and without an
                    earlier maximum, and maxima on the window edges; then RF
                    with decimation 2 over doublets of equal magnitude, and
                    bursts under the reset Hilbert filter
``t_decim_len``     decimation 1, 7 and 16 in RF and envelope at L = 64, then
                    single-shot sweeps at L = 16,384 with decimation 1 (RF),
                    7 (envelope) and 16 (RF); echoes at both record ends;
                    COUNT, data beats and zero padding checked against
                    ceil(L / D)
``t_fir_bandpass``  a symmetric 6 to 14 MHz band-pass FIR (``b_j`` = 0) over
                    10 MHz bursts and a 1.5 MHz burst, in RF and envelope; gate
                    A and B fits land within 1/8 sample of the echo centre
                    plus the 0.5-sample group delay, and the 1.5 MHz burst
                    stays below 2 % of its amplitude
``t_fir_chirp``     raw 2 to 8 MHz chirps of 64 samples, then the matched filter
                    (time-reversed chirp, antisymmetric ``b_j``) in RF and
                    envelope; the compressed -6 dB width is at most 25 samples
                    and at most 1/2.5 of the raw width, and two chirps 24
                    samples apart give gate A maxima at s + 32 and s + 56
``t_tcg_steep``     eight echoes, each under a TCG ramp of 3.5 % per sample
                    (29 dB/us at 96 MSPS) rising or falling through unity at
                    the echo; the gained peak moves about two samples the way
                    of the ramp, and the gate A fit stays within 1/8 sample of
                    the echo centre, in envelope and RF sweeps
``t_weak_echo``     an echo 40 dB below full scale on every channel, 100
                    samples behind a strong one; the gate A fit stays within
                    1/8 sample of the echo centre
``t_hilbert``       zero Hilbert coefficients (the envelope record matches the
                    RF record of the same stimulus within one LSB), a
                    Blackman-tapered set, and extreme values that saturate Q
``t_gate_latency``  every gate result of sweeps at ``T_PRF_MIN`` with L = 64
                    and L = 200 at fit span 8, gates closing on the last
                    sample, the gate stream always ready, the last sweep with
                    the record stream stalled; beat 0 must be valid within 256
                    cycles of the strobe of n = L + R - 1 (see below)
=================== ===========================================================

``t_gate_latency`` cannot see when the last record sample reaches the gates.
It measures from the strobe that forms n = L + R - 1, one strobe after the
strobe of chain input L + 45 that the last record sample needs, so the sample
reaches the gates after the reference. The measured figure is therefore an
upper bound on the latency that the specification limits. The worst figure is
printed. At fit span 8, which keeps the most samples behind the last one, the
worst figure is 166 cycles at the default build.

The echo tests build their own echoes on the ADC: Gaussian bursts, linear
chirps, triangles and trapezoids, placed on every channel at the law's own
integer delay and rounded per channel after a uniform dither of up to half an
LSB. A test that needs one beam free of the others places echoes on beam 0 of
each shot only. Fit positions are compared with the centre the test placed.

The sweep, swap, commit and error tests follow the design review cases and the
rows of the error table that the tests above leave open.

====================== =========================================================
Test                   What it does
====================== =========================================================
``t_throughput``       two 256-entry sweeps over every law of both banks, with
                       external triggers exactly ``T_PRF_MIN`` apart at the
                       worst strobe phase; every shot fires ``T_SETUP + CPS``
                       cycles after its trigger, no record is truncated or lost,
                       no trigger is lost, and the measured period is printed;
                       then a trigger one cycle before the last shot is done is
                       an overrun, and its entry fires on the next trigger
``t_swap_stall``       a swap requested in mid-sweep while record beats wait on
                       a stalled stream applies at the boundary only and costs
                       no trigger; then a 40,000-cycle stall over about 50 shots
                       with a swap inside it
``t_swap_disarm``      a disarm, a swap and a commit in the middle of a
                       16,384-sample record whose laws load knots late in the
                       record: the shot ends on its own bank, and that bank and
                       its table refuse AXI access until the swap applies; then
                       an ARM while a disarmed shot finishes
``t_swap_trigger``     ``CMD.SWAP`` with an external trigger from 7 cycles
                       before to 8 cycles after the write's handshake, then a
                       swap left pending by a shot with a trigger in the shot's
                       first idle cycle
``t_commit_boundary``  a commit of decimation, mode, FIR and TCG requested in
                       mid-sweep at ``T_PRF_MIN``, then two trigger edges during
                       one drain
``t_sector``           a 141-entry sector over laws 0 to 143 as one sweep of
                       both banks, with law and table writes refused while armed
``t_abort_setup``      ``CMD.ABORT`` in setup behind the previous record's tail
                       and just before the fire strobe, then a sweep
``t_strobe_stop``      strobes that stop before the first formed sample, in
                       mid-record with a disarm pending and the record stream
                       stalled, and in the last shot of a sweep; a strobe gap of
                       exactly ``WDOG`` cycles; then a sweep
``t_split_bank``       split entries in both directions, first and last in the
                       sweep, with both banks allowed, over two sweeps at the
                       shortest period
``t_skip_last``        a last entry in a bank that the sweep does not allow,
                       with a commit requested in mid-sweep
``t_gate_stall_end``   the gate stream stalled from before the first shot to
                       after the sweep end
``t_errors``           delays clamped above ``DLY_MAX`` and below zero, a delay
                       at the buffer limit with phase 15/16, a strobe one cycle
                       after another during a shot, and overrange bits at both
                       edges of the record OVR window
``t_reset_ports``      three resets in mid-traffic on every port, and an AXI
                       write, an AXI read, a strobe and a trigger edge in the
                       first cycle after reset
``t_aperture_gain``    sweeps with the normalize bit at ``NORM_SHIFT`` 0, the
                       default and 7, then in envelope mode; with one sample on
                       every active channel each RF record equals that sample
``t_growth_start``     depth zero before the record, at its first sample,
                       inside it and after it, at both ends of the signed field,
                       with half the laws normalized
``t_fit_span``         every fit span on the same echoes, with narrow echoes
                       six samples from either record edge and a weak echo
                       beside a stronger one
``t_reg_timing``       commits of ``DC_SHIFT`` and the gain trims while strobes
                       run, one per strobe phase, each followed by a shot whose
                       records must match the model; ``irq_o`` after
                       ``IRQ_ENABLE`` and a W1C clear of ``IRQ_STATUS``;
                       ``CTRL.TRIG_EXT`` against a trigger in cycles h + 1 to
                       h + 4; a read presented while a write waits for its data
``t_reg_races``        W1C clears of ``OVR_CH0``, ``ERR.OVERRANGE`` and
                       ``IRQ.OVERRUN``, clearing writes and reads of
                       ``CNT_OVERRUN``, each against its event from a few
                       cycles before to a few cycles after the write or read
``t_event_timing``     for every row of the status event table but
                       ``CNT_GATE_DROP``, a W1C or RC write with h = e - 1 and
                       h = e and a read with AR in e - 1 and e around the event
                       cycle e, and the STATUS timeline of a shot
``t_swap_empty``       a swap to an active ``SEQ_LEN`` of zero while a trigger
                       is held for a pending commit, then a swap back to one
                       entry: the block disarms and the held trigger is dropped
``t_abort_tail``       ``CMD.ABORT`` acted on in each cycle from a few cycles
                       before to ``NBEAM`` cycles after the strobe of the last
                       formed sample, and once in a shot with an overrange bit
                       and a clamped delay
``t_tx_overlap``       transmit delays up to 4,093 cycles with the internal
                       timer at ``T_PRF_MIN``, so the windows of up to five
                       shots (seven at ``CPS`` 2) are open at once; two
                       transmit laws alternate, the later shot's pulse comes
                       first on some channels, pulses of two shots meet on
                       one, and every second shot cuts a pulse, with
                       ``ERR.TX_CUT`` read and cleared after each shot
``t_abort_trunc_gate`` ``CMD.ABORT``, then the strobe watchdog, while the
                       records of a shot drop beats at a full output FIFO;
                       every record of that shot closes with ABORT and TRUNC,
                       and its gate result has TRUNC in beat 0
``t_tx_abort_overlap`` one complete shot with pulses 3,000 and 4,000 cycles
                       after its fire, then three shots, each armed at once
                       and ended by ``CMD.ABORT`` 16 samples into the record;
                       the first fires inside the complete shot's window,
                       whose pulses must still fire, and each later one no
                       earlier than the aborted shot's window allows
``t_tx_arm_wait``      ARM after a shot ended by ``CMD.ABORT`` and by the
                       watchdog, acted on at once, in t_F + ``TX_WINDOW`` - 1
                       and in t_F + ``TX_WINDOW``, all taking effect in
                       t_F + ``TX_WINDOW``; ARM in t_last + 1, waiting for
                       t_last + ``NBEAM``, and ARM after an abort past t_last
                       and after an abort in setup, neither waiting for a
                       window or for the sequencer; each arm is
                       read in STATUS in the cycle of its effect and its first
                       timer trigger must fire on the strobe after
                       effect + period + ``T_SETUP``
``t_cover_corners``    a strobe burst inside a record, an aperture gain past
                       full scale, a swap over a held response, and bank B
                       writes stepped across the sweep boundary while a swap
                       is pending
``t_cover_swap_read``  bank B reads stepped across the sweep boundary while a
                       swap is pending
====================== =========================================================

The register timing tests name each cycle as the specification does. A write
is placed by cycle h, the cycle of its later AW or W handshake, and a read by
cycle a of its AR handshake. An overrange bit is caused by its strobe, and a
lost trigger by cycle r + 3 for ``trig_i`` first high in cycle r. Both count
one cycle after their cause, as the status event table of the specification
gives. The model gets every write, read and strobe
with its cycle. A commit on an idle block is given to the model as cycle h + 2, and
``t_reg_timing`` checks that ``irq_o`` rises in cycle h + 3.

A record whose data beats have stopped for a ``CMD.ABORT`` or the watchdog is
compared on its beat count, COUNT and flags, not on the content of its data
beats. We read "records of the shot that have started" as the records whose
first roll sample (n = -R) has been formed, so a shot stopped before that
gives no beat at all.

Coverage of the specification
-----------------------------

The tables follow the sections of the interface specification. A feature marked
"not yet covered" has no test that checks it at the top level.

Clock, reset and time base
~~~~~~~~~~~~~~~~~~~~~~~~~~

============================================================= ==========================================
Feature or corner                                             Test
============================================================= ==========================================
outputs low while reset is asserted, falling without a clock  ``t_reset_traffic``, ``t_reset_ports``,
edge, BVALID and RVALID low in reset                          every test at start
internal reset ends on the second edge, first cycle accepts   ``t_regs`` (read), ``t_reset_traffic``
an AXI transfer and a strobe                                  (write and strobe), ``t_reset_ports`` (all)
strobe during the release cycles ignored                      ``t_reset_traffic``
reset clears registers, FIFOs and shots, keeps law memory     ``t_reset_traffic``, ``t_reset_ports``
and sequence tables
fire on the first strobe after T_SETUP, ``trig_o`` T_TX       every sweep test
later and high for 16 cycles
per-channel fire pulse, ``TX_EN``, ``PULSE_WIDTH``            every sweep test
pulse cut at ``TX_WINDOW``, ``ERR.TX_CUT``                    ``t_trig_ext``, ``t_tx_overlap``
pulses of several shots pending at once, later shot first     ``t_tx_overlap``, ``t_tx_abort_overlap``
pulses of a shot ended by an abort or the watchdog            ``t_tx_abort_overlap``, ``t_tx_arm_wait``
busy time and ``T_PRF_MIN`` at the worst strobe phase         ``t_overrun``, ``t_throughput``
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
second-order knot segments, slopes and fractional phases      ``t_knots``
knots 1 to 7 inside the record, one sample apart, beams       ``t_knots``
loading knots in adjacent samples
delay clamp, ``ERR.CLAMP`` and the record flag                ``t_errors`` (above ``DLY_MAX``, below
                                                              zero, and 15/16 at the limit unclamped)
aperture growth, taper and one-element aperture               ``t_taper`` (taper 1, 4, 16 and 64)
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
programmed FIR and Hilbert coefficients                       ``t_fir_bandpass``, ``t_fir_chirp``,
                                                              ``t_hilbert``
Hilbert coefficients at zero and at the extremes, Q saturated ``t_hilbert``
envelope output and magnitude                                 ``t_decim_env``, ``t_reset_traffic``
TCG points and slopes                                         ``t_decim_env``, ``t_tcg_steep``
TCG gain saturated at the top and held at zero, RF and        ``t_tcg_saturate``
envelope output at the ends of their range
fit within 1/8 sample under a steep TCG and for a weak echo   ``t_tcg_steep``, ``t_weak_echo``
decimation 1, 2, 3, 7 and 16, zero-padded last beat           ``t_decim_env``, ``t_reset_traffic``,
                                                              ``t_random_init``, ``t_decim_len``
record lengths 64 and 16,384                                  ``t_decim_len``
RF decimation ties between +x and -x                          ``t_gates_edges``
gates A to D, follow mode, disabled gate, peak, fit,          every sweep test, ``t_gates_edges``
crossing and gate A maxima
gate windows at and past the record edges, ties, flat tops,   ``t_gates_edges``
more than four maxima, fit without a local maximum
gate fields of an aborted record                              ``t_abort``
TRUNC of an aborted record that dropped beats, in its closing ``t_abort_trunc_gate``
beat and gate result
gate posting within 256 cycles                                ``t_gate_latency``
============================================================= ==========================================

Streams
~~~~~~~

============================================================= ==========================================
Feature or corner                                             Test
============================================================= ==========================================
record framing, interleaved beams, LAW, BEAM, START, TLAST    every sweep test
beats held stable until TREADY                                every sweep test
2,048-cycle record stall loses nothing                        ``t_stall``
truncated record, COUNT, closing beat slot, lost records,     ``t_stall``, ``t_swap_stall``
LOST count, ``CNT_TRUNC``, ``CNT_LOST``
gate result framing, eight beats, TRUNC on every beat         every sweep test, ``t_stall``
gate FIFO drop, ``CNT_GATE_DROP``, sweep end still signalled  ``t_stall``, ``t_gate_stall_end``
============================================================= ==========================================

Shots, sweeps and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================================================= ==========================================
Feature or corner                                             Test
============================================================= ==========================================
internal PRF timer, ``CTRL.SINGLE``, sweep position           every sweep test
overrun counted, position held                                ``t_overrun``
``SWEEP_NEXT``, swap while disarmed, ``SWEEP_ACTIVE``         ``t_regs``, every sweep test
swap requested in mid-sweep applies at the boundary           ``t_sweep_int``, ``t_swap_stall``,
                                                              ``t_swap_disarm``
law memory and table writes refused while in use, allowed in  ``t_regs``, ``t_sweep_int``,
the idle bank and table                                       ``t_swap_stall``, ``t_swap_disarm``,
                                                              ``t_sector``
settings shadow, read back and commit                         ``t_regs``, ``t_decim_env``
commit while a trigger is held, ``T_DRAIN``                   ``t_commit_boundary``, ``t_skip_last``
skipped entries, ``ERR.SKIP_BANK``, ``ERR.SKIP_SPLIT``,       ``t_skip``, ``t_split_bank``,
``CNT_SKIPPED``, end marker of a skipped last entry           ``t_skip_last``
law numbers taken modulo ``NLAW``                             ``t_axi_corners`` (builds with NLAW < 256)
``CMD.ABORT``, strobe watchdog, ``IRQ.ABORT_END``             ``t_abort``, ``t_abort_setup``,
                                                              ``t_strobe_stop``
``CMD.ABORT`` as the first command, with the block idle       ``t_abort_idle``
external trigger (``CTRL.TRIG_EXT``), edge while disarmed     ``t_trig_ext``
disarm in mid-sweep, ARM while a disarm finishes              ``t_swap_disarm``, ``t_strobe_stop``
ARM after an aborted shot, timer start at the arm's effect    ``t_tx_arm_wait``, ``t_tx_abort_overlap``
ARM refused, ARM with DISARM                                  ``t_regs``
strobe too soon while idle, ``ERR.STROBE``                    ``t_strobe_err``
strobe too soon during a shot                                 ``t_errors``, ``t_strobe_early``
overrange bits, ``OVR_CH``, ``ERR.OVERRANGE``, record OVR     ``t_regs``, ``t_reset_traffic``,
                                                              ``t_sweep_int``, ``t_errors`` (window)
reset values, RO, WO, RW with WSTRB, clamps, W1C, RC          ``t_regs``
unmapped addresses, partial WSTRB on memories                 ``t_regs``
``irq_o`` as IRQ_STATUS AND IRQ_ENABLE                        ``t_regs``, every sweep test
the cycle in which each kind of write takes effect            ``t_reg_timing``, ``t_reg_races``
============================================================= ==========================================

Errors
~~~~~~

=============================================== ==========================================
Case                                            Test
=============================================== ==========================================
trigger while a shot is busy                    ``t_overrun``, ``t_trig_ext``,
                                                ``t_commit_boundary``
strobe fewer than ``CPS`` cycles after the last ``t_strobe_err`` (idle), ``t_errors``
                                                (during a shot)
no strobe for ``WDOG`` cycles in a shot         ``t_abort``, ``t_strobe_stop``
entry with a law in a bank that is not allowed  ``t_skip``, ``t_skip_last``
entry with tx and rx laws in different banks    ``t_skip``, ``t_split_bank``
delay outside 0 .. DLY_MAX                      ``t_errors``
fire pulse past the shot window                 ``t_trig_ext``, ``t_tx_overlap``
output FIFO full                                ``t_stall``, ``t_swap_stall``
gate FIFO short of eight entries                ``t_stall``, ``t_gate_stall_end``
unmapped address                                ``t_regs``
partial ``wstrb`` on law memory or sequence     ``t_regs``
table
write or read of law memory in a bank in use,   ``t_regs``, ``t_sweep_int``,
or of a sequence table in use                   ``t_swap_disarm``, ``t_sector``
arm with an active ``SEQ_LEN`` of zero          ``t_regs``
ADC overrange bit                               ``t_regs``, ``t_sweep_int``, ``t_errors``
=============================================== ==========================================

Requests that meet
~~~~~~~~~~~~~~~~~~

============================================================= ==========================================
Case                                                          Test
============================================================= ==========================================
AXI write and read waiting together                           ``t_regs``, ``t_axi_corners`` (W late),
                                                              ``t_reg_timing`` (W late)
counter increment and clearing write in one cycle             ``t_axi_corners``, ``t_reg_races``
W1C clear and a new set of the same bit                       ``t_axi_corners``, ``t_reg_races``
swap and trigger                                              ``t_swap_trigger``, ``t_sweep_int``
commit and a record tail in the pipeline                      ``t_commit_boundary``
law or sequence write and the live configuration              ``t_sweep_int``, ``t_swap_disarm``,
                                                              ``t_axi_corners`` (write across a swap)
ARM while a shot of a disarm is finishing                     ``t_swap_disarm``, ``t_tx_arm_wait``
ARM within ``TX_WINDOW`` of an aborted shot's fire            ``t_tx_arm_wait``, ``t_tx_abort_overlap``
trigger and ``CMD.DISARM`` together                           ``t_axi_corners``
two triggers held during a commit                             ``t_commit_boundary``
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
- ``t_tx_overlap``: at least (``TX_WINDOW`` - 1 - ``CPS``) / ``T_PRF_MIN`` + 1
  shot windows open at once.
- ``t_tx_abort_overlap``: exactly two shot windows open at once, the complete
  shot's and the first aborted shot's, and four shots in all.
- ``t_tx_arm_wait``: every ARM and abort served in the cycle it aims at, and
  eight shots, none from the trigger aborted in setup.
- ``t_abort_trunc_gate``: ``NBEAM`` records closed with ABORT and TRUNC after
  the command and as many again after the watchdog, each with a gate result.
- ``t_skip``: the shots use entries 0, 2, 0 and 2 exactly.
- ``t_trig_ext``: no shot from the edge while disarmed, one overrun, and
  ``ERR.TX_CUT`` set.
- ``t_gates_edges``, ``t_fir_bandpass``, ``t_fir_chirp``, ``t_tcg_steep`` and
  ``t_weak_echo``: every expectation on the captured results was checked, and
  the test fails if fewer were reached than its cases hold.
- ``t_gates_edges``: each case shows its corner (crossing on sample 0, peak at
  L-1 without a fit, unopened windows with zero fields, four of seven maxima in
  order with ties, plateau fits with q = 8, RF doublet ties).
- ``t_decim_len``: every record has ceil(L / D) samples in ceil(K / 4) beats.
- ``t_tcg_steep``: the gained peak moved 1.5 samples or more in at least half
  of the results.
- ``t_hilbert``: an envelope sample above 32,768 with the extreme set.
- ``t_gate_latency``: one latency per shot and beam.
- ``t_abort_idle``: ``IRQ.ABORT_END`` and ``irq_o`` after the idle abort, no
  stream beat from it, and every record of the sweep after it whole.
- ``t_knots``: ``ERR.CLAMP`` stays clear, so every fitted delay was in range.
- ``t_tcg_saturate``: output samples at 65,535 in envelope mode and at both
  ends in RF mode, and at least 16 zero samples per record where the gain is
  held at zero.
- ``t_axi_corners``: each scan (ARM and DISARM against a trigger, a
  ``CNT_SHOTS`` clear against a fire, an ``ERR.STROBE`` clear against a set)
  switches exactly once inside its window. Because no port shows when a write
  takes effect, the same-cycle outcome is checked only for the trigger rules:
  with one latency for ARM and DISARM, the last ARM offset that fires and the
  first DISARM offset that fires must lie two cycles apart. The table entries
  at or above ``NLAW`` run only in a build with ``NLAW`` below 256.
- ``t_strobe_early``: ``ERR.STROBE`` and ``IRQ.ERROR`` set, and every record
  of both sweeps whole. The shot with the early strobe is silent, so its
  unspecified content can only be zero and the compare checks its framing.
- ``t_throughput``: 512 shots, each ``T_SETUP + CPS`` cycles after its trigger
  and ``T_PRF_MIN`` after the one before, with no truncated, lost or aborted
  record.
- ``t_swap_stall``: record beats wait on the stalled stream when the swap is
  requested, and the long stall gives truncated and lost records.
- ``t_swap_disarm``: STATUS shows the disarmed shot acquiring with the swap and
  commit pending, and the swap applies only after the shot's last strobe.
- ``t_swap_trigger``: the offsets give both outcomes, the old configuration
  only ahead of the new one, and the new one no later than BVALID of the swap
  write.
- ``t_commit_boundary``: the first trigger after the boundary waits for the
  drain, and so does the first of the two edges in one drain.
- ``t_abort_setup``: each abort is taken between the trigger and the fire
  strobe.
- ``t_strobe_stop``: the long strobe gap is driven, and ``NBEAM`` records close
  with ABORT at each stop after the first formed sample.
- ``t_split_bank``: shots come on triggers 1, 3, 4, 7, 9 and 10 of the timer
  exactly.
- ``t_skip_last``: exactly one trigger gives no shot, and the commit applies
  before the next sweep's first shot.
- ``t_gate_stall_end``: no gate beat passes during the stall, and exactly 32
  results come after it.
- ``t_errors``: CLAMP on exactly the two clamped records and OVR on exactly the
  two shots whose window holds an overrange bit.
- ``t_reset_ports``: each reset meets the traffic it is meant to cut (fire
  pulses, held stream beats, a write response, a read request or response),
  and the first-cycle transfers are taken in that cycle.
- ``t_reg_timing``: the commit passes put a strobe in cycle c and, on another
  pass, in cycle c + 1, and the CTRL writes put a trigger in cycle h + 1 and in
  cycle h + 2.
- ``t_reg_races``: each race puts its event in cycle h (or a) and in cycle
  h + 1 (or a + 1) at least once, and the record of lost triggers stays in
  acquisition throughout.

SciPy reference
---------------

``make scipy-test`` builds a small driver that runs shots through the
transaction model (one law, every channel alike, per-channel noise) and prints
the beam samples and the records. A script then compares the RF record with
``scipy.signal.correlate`` of the beam samples with the programmed taps, and
the envelope record with the magnitude of ``scipy.signal.hilbert`` of that
correlation, both in double precision, over the record without 64 samples at
either end. Each case runs on three seeds and the worst figure counts.

============ ================ ================ ==========================
Case         Compression RMS  Envelope RMS     Limits
============ ================ ================ ==========================
chirp        0.27 LSB         -39.8 dB         0.35 LSB, -36 dB
bandpass     0.28 LSB         -70.4 dB         0.35 LSB, -55 dB
burst        0.29 LSB         -64.2 dB         0.35 LSB, -55 dB
burst 5 MHz  0.30 LSB         -40.5 dB         0.35 LSB, none
============ ================ ================ ==========================

The chirp is 2 to 8 MHz over 64 samples with the matched filter at 1/8 of full
coefficient scale. The band-pass case has 10 MHz bursts through the 6 to 14 MHz
filter of ``t_fir_bandpass``. The burst cases are Gaussian bursts of 8 to 16
MHz (sigma 4 to 8 samples) and of 5 MHz (sigma 12) with the delay FIR.
Compression errors are in LSB of the 16-bit output, envelope errors in dB below
the envelope peak. The compressed -6 dB width is 23 samples, as from SciPy,
against a chirp of 64 samples.
