Coded transmit beamformer microarchitecture
===========================================

Every element has its own channel (``npa_txc_chan``) with its waveform memory, a
row reader, the start and enable timing of the shot and a weighted 4-tap cubic
interpolator. Between shots the fetch (``npa_txc_fetch``) reads the law of the
next entry from the law memory (``npa_txc_lawmem``), four elements a row, and
loads each channel's next-shot registers over the load bus. A fire then turns
the next-shot entry of every channel into the current one in the same cycle.

::

   regs --> lawmem --rows--> fetch --load bus--> chan x NCH --> tx_data_o, tx_en_o
                               ^                   ^
   seq ------- start ----------+---- fire, abort --+

Shared definitions are in ``rtl/txc/npa_txc_pkg.sv``. The interpolator reads the
16-phase cubic table of ``rtl/npa_interp_pkg.sv``, the table of the beamformer's
fractional sum. Both memories are ``npa_ram_1rw`` wrappers.

The control units and the support modules they use are:

======================== ==============================================================
Unit                     Job
======================== ==============================================================
``npa_txc_regs``         register file, commands, shadowed settings and their commit,
                         sweep configuration and swap, read multiplexer
``npa_txc_regs_events``  ERR, IRQ_STATUS and the five event counters
``npa_txc_regs_mem``     firmware ports of the law memory, the sequence tables and the
                         waveform memories, and the two sequence table RAMs
``npa_axil_slave``       AXI4-Lite slave, shared with the TFM engine
``npa_txc_seq``          triggers, PRF timer, strobe check, fetch issue, shot phases,
                         watchdog, sweep position and boundary, abort
``npa_txc_lawmem``       law memory, two banks of one-port RAM
``npa_txc_fetch``        reads a law row by row and drives the load bus
``npa_txc_chan``         waveform memory, shot timing and interpolation of one element
``npa_txc_top``          reset, load bus register, element flags, output blanking
======================== ==============================================================

Unit contract
-------------

The units meet at the ports below, and the timing that each side relies on is
fixed here.

* The fetch answers every ``start_i`` with one ``done_o`` or one ``skip_o`` within
  ``NCH`` / 4 + 8 cycles, and its ``busy_o`` has fallen by then. The sequencer
  issues no ``start_i`` while a fetch runs.
* The load bus is registered once in the top before it reaches the elements, so a
  load lands on an element one cycle after ``load_valid_o``. The fetch holds
  ``done_o`` back for that cycle.
* The lawmem register port reads with a latency of one cycle (``reg_rvalid_o``
  one cycle after a granted read), and the fetch wins a bank in any cycle it reads
  it.
* An element's waveform port returns a row two cycles after ``wave_req_i``
  (``wave_rdata_o`` is registered behind the RAM). The register file raises
  ``wave_req_i`` only while every element's ``busy_o`` has been low for a cycle.
* ``fire_i`` is a one-cycle pulse in F. ``abort_i`` reaches the elements in x + 1
  of an abort acted on in x, so an element never sees its fire and its abort in
  the same cycle. The element must fall silent within two cycles of ``abort_i``.
* ``busy_o`` of an element is high from F while it plays, and the register file
  uses it only to hold off waveform accesses. The end of a shot is timed by the
  sequencer alone.

Channel
-------

Ports
~~~~~

=================== ====== ======================= ==========================================
Port                Dir    Type                    Meaning
=================== ====== ======================= ==========================================
``next_we_i``       in     1                       loads ``next_i`` into the next-shot registers
``next_i``          in     ``txc_load_t``          delay, weight and resolved descriptor
``fire_i``          in     1                       pulse in the fire cycle F
``en_lead_i``       in     6                       EN_LEAD, taken with ``fire_i``
``en_tail_i``       in     6                       EN_TAIL, taken with ``fire_i``
``abort_i``         in     1                       pulse, ends the shot
``busy_o``          out    1                       shot in progress
``clip_o``          out    1                       high with a saturated word
``tx_data_o``       out    ``DAC_W``               word, two's complement
``tx_en_o``         out    1                       transmit enable
``wave_req_i``      in     1                       waveform memory access
``wave_we_i``       in     1                       write
``wave_row_i``      in     log2(``WAVE_DEPTH``/4)  row
``wave_wdata_i``    in     4 x ``DAC_W``           sample 0 in the low bits
``wave_rdata_o``    out    4 x ``DAC_W``           row read two cycles earlier
=================== ====== ======================= ==========================================

Shot timing
~~~~~~~~~~~

The fire takes the next-shot registers as they are in cycle F, with EN_LEAD and
EN_TAIL. A load in cycle F itself is for the shot after. With D_i the integer
part of the delay, f its phase, L the waveform length and S = D_i + EN_LEAD, one
counter runs from the fire and every event is an equality with a time that is
summed at the fire:

============================== ============================================
Cycle                          Event
============================== ============================================
F                              next-shot entry taken, ``busy_o`` high
F + 1 to F + 4                 coefficient times weight products, one a cycle
F + 11 + D_i                   ``tx_en_o`` high
F + 3 + S + 4r                 row r of the waveform read
F + 5 + S + k                  sample k enters the window, k = 0 to L + 2
F + 12 + S + n                 word n on ``tx_data_o``, n = -1 to L + 1
F + 13 + S + L + EN_TAIL       last cycle of ``tx_en_o`` and ``busy_o``
============================== ============================================

Word 0 of a zero-delay element with EN_LEAD 0 therefore leaves in F + 12, which
is T_TX. The counter is 14 bits wide at a ``WAVE_DEPTH`` of 4,096, enough for
the largest delay (4,095 + 15/16), a full-length waveform and EN_LEAD and EN_TAIL
of 63. An element with weight zero stays idle, so its ``busy_o`` is high in F
only.

``abort_i`` in cycle x clears the counter, the row reader and the word valids,
so ``tx_en_o``, ``tx_data_o``, ``clip_o`` and ``busy_o`` are low from x + 1. An
abort in the fire cycle drops the fire. A fire while the channel is busy and a
waveform access while it is busy are assertion failures.

Row reader
~~~~~~~~~~

The reader holds the row address and the count of rows left, ceil(L / 4). It
reads one row every four cycles into a row register, and a two-bit cycle count
picks the sample of that row for the window. The stream lasts L + 3 cycles for
words -1 to L + 1, and it sends zeros from sample L on, so rows past the
waveform are never read and samples of the last row beyond its length count as
zero. While a shot is in progress the reader owns the memory port, and
firmware accesses are ignored.

Interpolator
~~~~~~~~~~~~

``npa_txc_interp`` folds the weight into the coefficients. In the four cycles
after the fire one 16 x 11 multiplier forms fold[k] = c[f][k] w, and the four
products are ready in F + 5, before the first product stage of any shot. Since
the largest coefficient magnitude is 2^14, fold[k] fits in 25 bits for every
11-bit weight. The folded sum is exactly w a of the specification, so the
result matches the formula bit for bit and each channel needs four multipliers
in the sample path instead of five.

The window shifts every cycle and takes zeros between streams, so every shot
starts with it cleared. Widths at ``DAC_W`` = 14:

===== =========================================== ================
Stage Operation                                   Result
===== =========================================== ================
1     window s[n+1], s[n], s[n-1], s[n-2]         4 x 14
2     fold[k] x s[n-2+k]                          4 x 39
3     pair sums                                   2 x 40
4     sum p = w a                                 40
5     (p + 2^23) >>> 24                           16
6     saturate to -M .. M, M = 2^(DAC_W-1) - 1    14, registered
===== =========================================== ================

Widths scale with ``DAC_W`` (products 25 + ``DAC_W`` bits). The rounding is
half up on the full-precision sum and the saturation is symmetric, so the code
-2^(DAC_W-1) never leaves the channel. ``clip_o`` is high in the cycle of the
saturated word. The output register is cleared outside the word window, so no
word and no clip leaves outside words -1 to L + 1.

Waveform memory
~~~~~~~~~~~~~~~

One ``npa_ram_1rw`` of ``WAVE_DEPTH`` / 4 rows of four ``DAC_W``-bit samples
per channel (at ``WAVE_DEPTH`` 1,024 and ``DAC_W`` 12, 256 x 48 bits). A write
in cycle t takes effect at the end of t. A read in cycle t loads the row
register at the end of t + 1, so ``wave_rdata_o`` holds the row from t + 2 until
the next read of that memory.

Law memory
----------

Two banks, each one ``npa_ram_1rw`` of ``NLAW`` / 2 x ``NCH`` / 4 rows of four
31-bit law entries (124 bits, element 4g + j in bits 31j to 31j + 30). The row of
group g of law l in its bank is (l mod ``NLAW`` / 2) x ``NCH`` / 4 + g. At the
default build a bank is 2,048 x 124 bits.

The fetch port always wins the bank it reads. ``reg_gnt_o`` is high in a cycle
with ``reg_req_i`` unless the fetch reads the same bank in that cycle. A refused
request has no effect and is held by the register side. A granted write takes
effect at the end of its cycle. Both ports have a read latency of one cycle:
``fetch_rvalid_o`` or ``reg_rvalid_o`` and the data are valid in the cycle after
the request, and the data stay only until the next read of that bank.

Fetch
-----

With G = ``NCH`` / 4 and ``start_i`` in cycle s:

================= ==========================================================
Cycle             Step
================= ==========================================================
s                 law, select and bank allowance sampled; first address
                  (law mod ``NLAW`` / 2) x G formed
s + 1             ``skip_o`` if the law's bank is not allowed, then idle
s + 1 to s + G    one row read a cycle, group g in s + 1 + g
s + 2 to s + G+1  rows returned by the law memory
s + 3 to s + G+2  row register
s + 4 to s + G+3  ``load_valid_o`` with group g in s + 4 + g
s + G + 5         ``done_o``
================= ==========================================================

In the resolve stage each entry's waveform index is XORed with the select and
masked to log2(``NWAVE``) bits, and the descriptor of that index is looked up
in ``desc_i``. ``desc_i`` is read from s + 3 on, so it must hold the sweep's
descriptors from s + 1 to ``done_o``. A commit applied at the edge that ends
cycle s is therefore seen. ``busy_o`` is high from s + 1 through the cycle of
``done_o`` or ``skip_o``, and the next ``start_i`` may come in the cycle after.

``done_o`` comes two cycles after the last load, so the top may register the
load bus once. The channel needs nothing between a load and a fire, because the
weight is folded after the fire. The fetch takes G + 5 cycles from ``start_i``
to ``done_o``.

Sequencer
---------

The sequencer keeps the sweep position, the fetch counter and the shot phase in
flops, and all three move in the same cycle.

A fetch is issued in cycle b at an arm, in the fire cycle of the entry before it,
in the cycle a shot is abandoned and at the end of a fetch that skipped. The fetch
counter runs from 1 in b + 1 to T_FETCH (``NCH`` / 4 + 11) in b + T_FETCH. It reads
the active sequence table in b + 1, starts the fetch unit with the table word in
b + 2 and, in b + T_FETCH, either makes the entry ready or consumes it as skipped.
Because the end cycle is counted and does not wait for ``done_o``, every fetch
takes the same time, and a trigger that waits for it is accepted in a cycle that
the specification can state. The margin of three cycles over the fetch unit's
bound covers the table read and the load register.

While a fetch loads, the sequencer watches the load bus and keeps the largest
floor(D) + L over the elements whose weight is not zero. At the fire decision it
loads the play counter with T_TX + EN_LEAD + that span + 1 + EN_TAIL, which is the
distance from F to the last enable of the shot. The shot ends one cycle after the
counter reaches zero. So the next trigger is accepted exactly one cycle after the
last enable, whatever the elements' pipelines hold, and ``busy_o`` of the elements
is needed only for the waveform port. An assertion in the top checks that no
element's enable is high when the play phase ends.

The fire decision is made from the last setup cycle on, with the strobe of that
cycle, and the fire flop gives F one cycle later. ``trig_o`` and the elements'
``fire_i`` are that flop. The watchdog counts the failed strobe checks of the
decision cycles, and the abandon flop gives the cycle a.

============== =====================================================================
Phase          Flops that move
============== =====================================================================
idle           a trigger, held or new, is accepted when the next entry is ready
setup          EN_LEAD, EN_TAIL, ALIGN and WDOG are latched in the first cycle
wait           the watchdog counts down on each cycle without a strobe
play           the play counter counts down to the last enable
============== =====================================================================

An abort sets the blanking flop in the top for the cycles from x + 1 to the next
fire, which forces every word to zero and every enable low while the elements
wind down. It costs one AND gate per output bit.

Register file
-------------

``npa_txc_regs`` decodes one request per served AXI transaction from
``npa_axil_slave`` and answers in the same cycle. Commands leave as registered
pulses, so they act in h + 2. A commit or a swap waits in its pending flop and
applies when the sequencer signals a boundary or when the block is idle. The
descriptor check is formed from the next shadow value and registered, so the
commit cycle sees only a reduction of registered flags.

``npa_txc_regs_mem`` holds the three indirect ports. Each has an address register,
a staging register for the memories without a write mask and a copy of the
addressed row for reads. The copy is refreshed by a read issued in the cycle after
each served access and after the block turns idle. The refresh returns at most two
cycles later, and the read multiplexer bypasses the copy in the cycle the data
returns, so a read served three cycles after the previous transaction already
sees it. A sequence table refresh gives way to the sequencer's own read of the
active table.

The two sequence tables are ``npa_ram_1r1w`` wrappers of 2 ``NLAW`` entries of
log2(``NLAW``) + 4 bits (2 x 512 x 12 bits at the default build). The sequencer
reads the active table through its read port, and firmware writes the other one
through the write port, so neither waits for the other.

Unit tests and synthesis
------------------------

``make BLOCK=txc unit-txc-chan`` runs the channel testbench in the simulator
and in Verilator at the build's ``DAC_W`` and ``WAVE_DEPTH``, at 8 and 256 and
at 14 and 4,096. Expected words, enables, clips and busy come from a function
of the testbench written from the word and enable formulas of the
specification, and are checked in every cycle. The shots are random waveforms,
delays with every phase and random EN_LEAD and EN_TAIL (0 and 63 among them),
a zero delay at phase 15/16 with a full-scale first sample, one-sample
waveforms, weights 0, -1,023 and 1,023, full-scale waveforms that overshoot,
the largest delay with a waveform of ``WAVE_DEPTH`` samples and EN_LEAD and
EN_TAIL at 63, aborts and resets in the lead, in play and in the tail, and back-to-back
shots fired as soon as ``busy_o`` falls, with the next entry loaded during
play or in the fire cycle. The seeds are fixed.

``make BLOCK=txc unit-txc-fetch`` runs the fetch with the law memory at the
build's ``NCH``, ``NWAVE`` and ``NLAW``, at 16, 2 and 32 and at 128, 16 and 256.
It writes every law through the register port, fetches random entries with
every select and every bank allowance, and checks each load against the
entries written, the timing of ``busy_o``, ``done_o`` and ``skip_o``, and
register reads that meet the fetch.

``make BLOCK=txc synth-txc-chan`` synthesizes one channel at ``DAC_W`` 14 and
``WAVE_DEPTH`` 4,096 with ``syn/txc_unit.sdc`` (the port budgets of the block
on every input, ``rst_ni`` included, and no trigger input). The channel takes
``rst_ni`` from the reset synchronizer of the top, so its recovery checks are
timed:

===================================== =======================
Figure                                Value
===================================== =======================
cells                                 4,511
registers                             673
cell area                             3,432 um2
memory                                4 x fakeram_256x64
clock 2,600 ps, layout estimate       met, 3 ps to spare
latest path                           window to product
recovery from ``rst_ni``, ideal clock 2,018 ps to spare
===================================== =======================

Synthesis trades spare time for area, so the met clock shows a small margin.
