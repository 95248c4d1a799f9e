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
npa_tx     fire strobes with per-channel delay and programmable width
npa_chan   DC removal, gain trim, overrange capture, row packing, banked delay
           RAM, four-tap window read, wall sample counter
npa_dgen   per beam and lane knot segments, clamp, aperture and taper, tap
           address, phase, zero mask and effective weight
npa_sum    per lane cubic interpolator and weight multiply, adder tree,
           normalize
npa_post   FIR, Hilbert FIR, magnitude, TCG, output, decimation, beat packing,
           output FIFO with closing-beat slots, record stream
npa_gate   four gates per beam, peak fit, crossing, gate A maxima, gate FIFO,
           gate stream, end of sweep
========== ==================================================================

Datapath per beam slot
----------------------

For each strobe of a record window, ``npa_seq`` issues ``NBEAM`` slots in the
cycles after the strobe, beam b in cycle t_W + 1 + b, all for the same record
sample n. Every later unit takes one slot per cycle, so the datapath is busy
``NBEAM`` of every ``CPS`` cycles and never stalls. A slot carries a
``slot_tag_t``. Markers (``SlotAbort``, ``SlotSweepEnd``) are slots without data
that travel the same pipeline, in order with data slots.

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
  as ``rd_valid``, for every slot and marker. ``npa_sum`` delays them by
  ``ChanRdLat`` to meet the window. On the last slot of a beam's record,
  ``dg_tag.clamp`` carries the record's clamp flag. ``dgen`` issues
  ``rd_valid`` between 1 and 8 cycles after the slot.

Beam samples (sum to post)
  One ``beam_valid`` per slot and marker, in order, with the tag and the 22-bit
  beam sample, 8 + ceil(log2 ``NCH``) cycles after ``dg_valid``. The delay
  generator adds 5 cycles from the slot.

Envelope items (post to gate)
  Per record: a start item (``first``, n = -R), items for n = 0 to L-1 with E
  and U, and an end item (``last``) with the record's flags in the tag and
  ``env_trunc``. An abort marker follows the closing of the aborted shot's
  records. A sweep-end marker is forwarded as it came. The gate pops its
  descriptor after the end item of beam ``NBEAM`` - 1 or on an abort marker.
  Records closed by an abort get no end item. The abort marker closes them
  at the gates.

Idle (post, gate to regs)
  ``idle`` is high when the unit holds no descriptor, no record in flight and
  no result waiting to be written.

Events
  ``ev_*`` are single-cycle pulses into ``npa_regs``, which sets the error,
  interrupt and counter bits.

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
