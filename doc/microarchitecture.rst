Neenah-PAUT microarchitecture
=============================

The block is eight units on one clock. ``npa_top`` connects them by name, and
the port lists there are the contract between units. Types and fixed numbers
come from ``npa_pkg``. This note gives the timing of every signal between
units. What is seen at the block's ports is in ``interface.rst``.

========== ==================================================================
Unit       Job
========== ==================================================================
npa_regs   AXI4-Lite slave, registers, shadow and commit, sweep configuration
           and swap, law memory in two banks, two sequence tables, interrupt
npa_seq    trigger select and PRF timer, overruns, shot state machine, setup
           fetch, record descriptors, fire, slot issue, watchdog and abort
npa_tx     fire strobes with per-channel delay and programmable width, one
           row per shot whose window is open
npa_chan   DC removal, gain trim, overrange capture, row packing, banked delay
           RAM, four-tap window read, wall sample counter
npa_dgen   per beam and lane knot segments with a two-cycle accumulate, clamp,
           aperture with growth start and taper, tap address, phase, zero
           mask, effective weight, normalize bit of the tag
npa_sum    per lane cubic interpolator and weight multiply, adder tree with
           the ``NORM_SHIFT`` scaling, weight-sum tree
npa_post   aperture gain, FIR, Hilbert FIR, magnitude, TCG, output,
           decimation, beat packing, output FIFO with closing-beat slots,
           record stream
npa_gate   four gates per beam, sample history for the fit span, peak fit,
           crossing, gate A maxima, result formatter, gate FIFO, gate stream,
           end of sweep
========== ==================================================================

Modules
-------

Each unit is its top module and the modules below it. Packages and the
library wrappers in ``rtl/lib`` are shared.

========== ==================================================================
Unit       Files
========== ==================================================================
npa_regs   ``npa_regs``, ``npa_regs_axi`` (AXI4-Lite front end),
           ``npa_regs_shadow`` (shadow and active settings, commit),
           ``npa_regs_events`` (errors, overrange bits, interrupt status,
           counters), ``npa_lawmem``, ``npa_regs_pkg`` (register selects)
npa_seq    ``npa_seq`` (shot state machine), ``npa_seq_trig`` (trigger
           sources, PRF timer, trigger out), ``npa_seq_fetch`` (setup fetch
           and broadcast), ``npa_seq_slot`` (slot issue, markers, shot
           overrange flag)
npa_tx     ``npa_tx``
npa_chan   ``npa_chan``, ``npa_chan_lane``, ``npa_chan_trim`` (DC removal and
           gain trim, shared with the TFM engine)
npa_dgen   ``npa_dgen``, ``npa_dgen_lane``
npa_sum    ``npa_sum``, ``npa_sum_lane``, ``npa_adder_tree``,
           ``npa_interp_pkg``
npa_post   ``npa_post``, ``npa_post_norm`` (aperture gain), ``npa_post_fir``,
           ``npa_post_hilbert``, ``npa_isqrt``, ``npa_post_tcg``,
           ``npa_post_out``, ``npa_hilbert_pkg``, ``npa_recip_pkg``
npa_gate   ``npa_gate``, ``npa_gate_unit`` (one beam), ``npa_gate_format``
           (dividers, fields, gate FIFO, stream), ``npa_gate_div``,
           ``npa_gate_pkg``
shared     ``npa_pkg``, ``npa_ram_1r1w``, ``npa_ram_1rw``, ``npa_fifo``,
           ``npa_sync``, ``npa_reset_sync``
========== ==================================================================

Datapath per beam slot
----------------------

For each strobe of a record window, ``npa_seq`` issues ``NBEAM`` slots in the
cycles after the strobe, beam b in cycle t_W + 1 + b, all for the same record
sample n. Every later unit takes one slot per cycle, so the datapath is busy
``NBEAM`` of every ``CPS`` cycles and never stalls. A slot carries a
``slot_tag_t``. Markers (``SlotAbort``, ``SlotSweepEnd``) are slots without data
that travel the same pipeline, in order with data slots. The record sample
range is -R to L + R - 1, with R = ``roll(CLK_PER_SAMPLE)``.

A strobe that comes early (``ERR.STROBE``) can arrive while the slots of the
sample before it are still being issued. ``npa_seq_slot`` queues such samples
and issues them in order, and ``npa_seq`` goes idle only in the cycle in which
the record's last slot is issued, so the next setup and fire never meet a
queued sample. With strobes at least ``CPS`` apart that cycle is
t_last + ``NBEAM``.

Signals between units
---------------------

Every ``*_valid`` below is a single-cycle qualifier. There is no backpressure
between units. Fixed latencies are in ``npa_pkg``.

Law memory and sequence table (regs)
  ``seq_rd_*``, ``hdr_rd_*``, ``txap_rd_*`` and ``knot_rd_*`` are read ports.
  A request in cycle t returns data in cycle t + ``LawRdLat``, and the data
  holds until the next request on that port. A port reads only a bank or table
  that the active configuration uses. The engine owns such a bank and AXI owns
  the others, so reads never collide with writes.

Setup broadcast (seq to dgen, tx, post, gate)
  ``setup_start`` is a pulse in the first setup cycle, with the receive law of
  every beam on ``setup_rx_law``. ``dgen`` then reads knot 0 of each beam
  itself. ``setup_hdr_valid`` presents the decoded header of the receive law of
  beam ``setup_hdr_beam``. ``setup_txap_valid`` presents a transmit and
  apodization row, of the transmit law when ``setup_txap_tx`` is set, else of
  the receive law of beam ``setup_txap_beam``. With t the cycle the trigger
  is accepted, ``setup_start`` comes in cycle t + 4 after the entry check, the
  rows and headers from t + 6, and the descriptor push in t + 64. A skipped
  entry is back in idle in t + 4. ``desc_valid`` pushes the record
  descriptor into the two-entry queues of post and gate. All of these happen
  before the fire. ``npa_seq`` never pushes a third descriptor while two are
  held.

Fire (seq to tx, dgen)
  ``fire`` is a pulse in cycle t_F + 1, with ``fire_wall`` = F. ``npa_tx`` starts
  channel i's pulse in cycle t_F + 2 + tx_delay(i).

Channel samples (chan)
  In a cycle with ``adc_strobe_i`` high, ``wall`` is the wall index W of that
  strobe. ``ovr_strobe`` is high in the strobe cycle itself when any overrange
  bit is set, and ``ovr_ch`` is a pulse in the cycle after a strobe. A row is
  written in the fourth cycle after the strobe of its last sample.
  A sample is readable at most 8 cycles after its row's last strobe.

Window read (dgen to chan, chan to sum)
  ``rd_addr[i]`` is the wall index, modulo ``DLY_DEPTH``, of tap 0 (position
  m0 - 2) of lane i, and ``rd_zero[i][j]`` forces tap j to zero. ``win[i][j]``
  is valid ``ChanRdLat`` cycles after ``rd_valid``. ``rd_valid`` is only raised
  for data slots.

Delay generator output (dgen to sum)
  ``dg_valid``, ``dg_tag``, ``dg_phase`` and ``dg_weight`` come in the same cycle
  as ``rd_valid``, 5 cycles after the slot, for every slot and marker.
  ``npa_sum`` delays phases and weights by ``ChanRdLat`` to meet the window.
  On the last slot of a beam's record, ``dg_tag.clamp`` carries the record's
  clamp flag. ``dg_tag.norm`` is the normalize bit of the beam's receive law
  on data slots and clear on markers.

Beam samples (sum to post)
  One ``beam_valid`` per slot and marker, in order, with the tag, the 22-bit
  beam sample and the 17-bit weight sum ``beam_wsum``, 8 + ceil(log2 ``NCH``)
  cycles after ``dg_valid``. Markers carry a zero sample and a zero weight sum.

Envelope items (post to gate)
  Per record: a start item (``first``, n = -R), items for n = 0 to L-1 with E
  and U, and an end item (``last``) with the record's flags in the tag.
  ``env_trunc`` is high on the item whose data beat is dropped first and on
  every later item of that record up to its end item. It stays low for a
  record counted as lost, so that record's gate result has TRUNC clear. An
  item leaves ``npa_post`` a fixed time after the beam sample of its chain
  input entered it (see Echo processing). An abort marker follows the closing
  of the aborted shot's records. A sweep-end marker is forwarded as it came.
  The gate pops its descriptor after the end item of beam ``NBEAM`` - 1 or on
  an abort marker. Records closed by an abort get no end item. The abort
  marker closes them at the gates.

Idle (post, gate to regs)
  ``idle`` is high when the unit holds no descriptor, no record in flight and
  no result waiting to be written.

Events
  ``ev_*`` are single-cycle pulses into ``npa_regs``, which sets the error,
  interrupt and counter bits.

Fire strobes
------------

A shot's pulses can run for TX_WINDOW cycles, while the next shot can fire
after 857 cycles at the default build. ``npa_tx`` therefore keeps a ring of
shot rows and fires from every row that is still open.

- The transmit row of the next shot is written during setup into a row of
  its own, and copied into the ring at the fire.
- A ring row holds the 12-bit delay and the enable of every channel, a pulse
  index (``count_q``) and the index minus the pulse width (``low_q``). Both
  count up each cycle, so channel i of the row fires while
  ``low_q`` < tx_delay(i) <= ``count_q``. That is two 12-bit compares per
  channel against values shared by the row, and the rows are ORed into the
  fire register. The width is taken at the fire, so a commit between shots
  does not change pulses that are already due.
- Pulse index 0 comes straight from the next-shot row in the fire cycle, so
  a ring row is busy from the fire for TX_WINDOW - 1 cycles.
- The cut check compares every enabled delay with TX_WINDOW - PULSE_WIDTH
  in the fire cycle, so ``ERR.TX_CUT`` counts in t_F + 2.

The row count comes from the shortest fire spacing that the busy time of a
shot allows, with S = R and L = 64 (``fire_gap_min`` and ``tx_rows`` in
``npa_pkg``):

   gap = T_SETUP + 1 + NBEAM + (2R + 64 + D_MIN - 1) * CPS

   rows = ceil((TX_WINDOW - 1) / gap)

T_TX is the same for both shots and drops out. The gap assumes strobes at
least ``CPS`` apart. An abort does not shorten it, because an arm after an
aborted shot waits until that shot's window has closed (see below).

=================================  =====  ====  =================================
Build                              gap    Rows  Flip-flops at ``NCH``
=================================  =====  ====  =================================
``CPS`` 4, ``NBEAM`` 4 (default)   857    5     5,190 at 64
``CPS`` 2, ``NBEAM`` 1             588    7     1,866 at 16
``CPS`` 2, ``NBEAM`` 1 (largest)   588    7     13,626 at 128
``CPS`` 8, ``NBEAM`` 8             1393   3     6,865 at 128
=================================  =====  ====  =================================

Rows are taken in turn. Every row lives for the same number of cycles, so
the next row in turn is either free or holds the oldest shot. A fire that
finds it open replaces that shot, which then fires nothing from cycle
t_F + T_TX + 1 of the new shot on. This needs fires closer than the gap by
more than the rounding of the row count leaves, which only strobes that came
early (``ERR.STROBE``) can give. The specification leaves the pulses of open
windows unspecified in that case.

The checks in ``npa_tx`` work from the fire input alone:

- ``fire_in_window_a``: a pulse comes at most TX_WINDOW cycles after the
  latest fire.
- ``row_window_a``: a row is open for exactly TX_WINDOW - 1 cycles after
  each load, counted apart from the pulse index.
- ``row_kept_a``: a row is replaced only after a fire closer than the gap,
  and ``row_lost_c`` covers the replacement.

Arm after an abort
~~~~~~~~~~~~~~~~~~

An abort or the watchdog ends a shot but not its pulses. If a new arm took
effect at once, the next shot could fire one setup later and take the row of
a shot whose pulses are still due. ``npa_seq`` therefore holds such an arm
until the aborted shot's window has closed.

- ``tx_left_q`` (12 bits) is loaded at every fire. It reads TX_WINDOW - 1
  in cycle t_F + 1 and counts down to zero, which it reaches in cycle
  t_F + TX_WINDOW.
- ``tx_hold_q`` is set when an abort or the watchdog ends a shot that has
  fired, that is, when one is acted on in the acquire state up to t_last.
  It clears when ``tx_left_q`` is zero.
- An arm, written or pending, takes effect only while ``tx_hold_q`` is clear
  or ``tx_left_q`` is zero. Until then it stays pending, and a disarm or an
  abort drops it as before. A waiting arm therefore takes effect in cycle
  t_F + TX_WINDOW, restarts the PRF timer there, and is refused there if
  ``SEQ_LEN`` is zero. The next trigger is accepted in t_F + TX_WINDOW + 1
  at the earliest.

An abort after t_last ends nothing and sets no hold. It sends the sequencer
idle before t_last + ``NBEAM``, so at ``NBEAM`` 5 to 8 a new arm can bring
the next fire at most ``NBEAM`` - 4 cycles inside the gap. The rounding of
the row count leaves 75 cycles or more at every such build, which covers a
full ring of such fires.

The hold costs 13 flip-flops. ``fire_after_cut_a`` checks that no shot fires
within TX_WINDOW cycles of one that an abort ended, and ``arm_wait_c`` and
``arm_after_wait_c`` cover an arm that waits and the cycle it takes effect.

Delay RAM
---------

Each lane stores processed samples four to a row, rows alternating between
two 1R1W banks by row parity. The rows of a window of four samples lie in one
even and one odd row, so each window read takes one read of each bank, and a
row write touches one bank once every four strobes. Row r of the wall index
w >> 2 goes to bank r mod 2 at address (r >> 1) mod (``DLY_DEPTH`` / 8). Taps
below position zero read zero through the mask. With D_MIN = 8 the newest tap
(W - 7) was written at least four strobes before its read, and with the guard
G = 32 the oldest tap is overwritten at least 22 strobes after its read.

Delay generator
---------------

``npa_dgen`` runs the shared stages of each slot and hands the per-lane work to
``NCH`` copies of ``npa_dgen_lane``.

=====  ==============================================================
Stage  Work
=====  ==============================================================
0      slot decode, knot load and fetch, depth max(n - n_g, 0)
1      growth partial products, tap base, wall address base
2      sum of the partial products, half-width h(n) (lanes accumulate)
3      round and clamp of the delay, taper (lanes)
4      tap address, zero mask, phase and weight (lanes)
=====  ==============================================================

Growth start. The depth n - n_g is formed at slot decode and limited at
zero. The growth is a product rather than an accumulator, because n_g can lie
up to 65,536 samples before the first slot and an accumulator would need that
product as its start value. Stage 1 forms the 17-bit depth times the low and
the high ten bits of the 20-bit growth as two partial products, and stage 2
adds them and shifts by 16. The minimum with h_max is a compare of the growth
against h_max - h0 (held per beam from the fire) beside the add of h0, so the
stage keeps one adder level.

Split accumulate. The delay update d += s (56 bits) and the slope update
s += c (41 bits) are split at bit 22.

- In the slot's accumulate cycle the lane adds the low 22 bits of both,
  writes the low halves back and registers both carries with the upper bits
  of d, s and c.
- In the next cycle the high halves are added with the carries and written to
  the beam's high accumulators, selected by a one-hot copy (``high_sel_q``).
- The split is exact because a beam's next slot comes at least ``CPS`` cycles
  later, and ``CPS`` is at least 2. Only a strobe that comes early (ERR.STROBE)
  can break this, and the specification leaves that record's content open.
- The rounding stage takes d >>> 26 of the slot from a register loaded in the
  accumulate cycle, so no latency changed.

Each lane keeps its own one-hot copies of the accumulate selects with the
``keep`` attribute, because one shared copy fanned out to some ten thousand
mux inputs (see ``synthesis.rst``).

Sum
---

The weight-sum tree is a second ``npa_adder_tree`` of ``NCH`` inputs that
starts in the cycle the weights arrive from ``npa_dgen``, two cycles before the
window. Its 17-bit result waits in a short delay line (7 stages) to meet the
beam sample, which is cheaper than delaying ``NCH`` weights. The beam sample
itself is unchanged: the apodized sum, rounded and saturated with the
``NORM_SHIFT`` scaling.

Echo processing
---------------

``npa_post`` registers the beam sample and its weight sum, then runs the chain
below. Every stage takes one item per cycle with a fixed latency. The
latencies are from ``beam_valid`` at the input of ``npa_post`` to the envelope
item at its output.

========================  ====================  =============================
Stage                     Module                Cycles
========================  ====================  =============================
input register            ``npa_post``          1
aperture gain             ``npa_post_norm``     6
FIR                       ``npa_post_fir``      12
Hilbert FIR               ``npa_post_hilbert``  6 + log2 N_H (10 at N_H = 16)
magnitude squared         ``npa_post``          4
square root               ``npa_isqrt``         22
TCG                       ``npa_post_tcg``      7
envelope item             ``npa_post_out``      2
beam sample to envelope   ``npa_post``          64 at ``CPS`` 4 to 7
========================  ====================  =============================

Aperture gain. ``npa_post_norm`` has six stages: leading one of W, table read
with the interpolation product, reciprocal, product with the sample, shift,
and round, saturate and select. The steps T[j] - T[j+1] of the reciprocal
table are constants, so the interpolation multiply needs no subtract ahead of
it. The shift keeps one bit below the result, so the left shift of s = -1 and
the rounding of s > 0 share one path. With the tag's ``norm`` bit clear the
sample passes unchanged, and with W = 0 it becomes zero, both with the same
latency.

Filter products. Each FIR and Hilbert FIR product is formed as two partial
products in one stage, the 23-bit pair sum or difference times the unsigned low
byte and times the signed high byte of the coefficient, and summed in the next.
Every multiplier pair reads its own registered copy of its coefficient, so the
wires from the shadow registers in ``npa_regs`` end at these copies instead of
at the multipliers. The copies lag the shadow registers by one cycle, which no
sample can see, because a commit waits for the unit to be idle. The split and
the copies cost one cycle per filter.

Hilbert FIR. The filter keeps its length in time, so its size follows
``CPS``. The delay line holds (4 N_H - 2) ``NBEAM`` + 1 samples, and the
in-phase output is its centre tap.

======== ===== ====== ============== =========================== ====
``CPS``  N_H   Taps   Hilbert stage  Beam sample to envelope     R
======== ===== ====== ============== =========================== ====
2, 3     32    127    11             65                          95
4 to 7   16    63     10             64                          63
8        8     31     9              63                          47
======== ===== ====== ============== =========================== ====

Multipliers. The echo processing has 92 multipliers at the default build, 108
at ``CPS`` 2 and 3, and 84 at ``CPS`` 8. The budget of about 50 in the design
review (``design_review.rst``, R2) was set before the FIR gained its 32
antisymmetric coefficients and the Hilbert FIR its constant length in time.

================  ===========  ===============================================
Stage             Multipliers  Size
================  ===========  ===============================================
aperture gain     2            9 by 9 (interpolation), 22 by 18 (sample)
FIR               64           23 by 16, on 32 pair sums and 32 differences,
                               each as 23 by 9 and 23 by 8 partial products
Hilbert FIR       N_H          23 by 16, split as in the FIR
magnitude         6            11 by 11, three partial products per square
TCG               4            22 by 10 and 22 by 11, two halves of the gain
================  ===========  ===============================================

The rest of the block has 5 per lane in ``npa_sum`` (four taps of 16 by 16 and
a 19 by 11 weight multiply), one per lane in ``npa_chan`` (17 by 17 gain trim)
and one per lane in ``npa_dgen`` (10 by 11 taper weight), with two 17 by 10
partial products of the growth shared by all lanes. That is 450 at
``NCH`` = 64.

Gates
-----

Each beam has one ``npa_gate_unit``. It runs the four gates, the fit centre
search and the gate A maxima on the items of its beam, and copies the
outcome into a result buffer on the end item or the abort marker. The unit
holds ``env_trunc`` from the record's sample items, because a record closed
by the abort marker has no end item and its result must still show TRUNC.
``npa_gate_format`` then takes the buffered results in order, one beam at a
time.

Fit span. The span k = 2^``FIT_SPAN`` is latched from ``fit_span_log2_i`` on
the start item, so a record keeps one span. Each unit keeps a history of the
last nine ungained envelope samples (the widest span plus one), whatever k
is. When U has a local maximum at c = n - 1, U[c-k] is read from the history
at once. U[c+k] arrives k samples later, and the candidate of each gate
watches for it until then. A candidate whose U[c+k] has not arrived when the
record closes gets the fit-valid bit clear.

Posting. The formatter takes about 22 cycles per result: selection, three
cycles to prepare the fit and crossing operands, seven steps of the
shift-subtract dividers, a final cycle and eight beats into the gate FIFO. The
worst case is the last beam of a shot at ``NBEAM`` = ``CPS`` = 8 with k = 8,
whose result is posted 171 cycles after its last record sample reaches the
gates. At the default build ``t_gate_latency`` measures 166 cycles from the
strobe of chain input L + R - 1, which includes the pipeline ahead of the
gates. The specification's bound is 256 cycles.
