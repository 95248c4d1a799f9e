Synthesis
=========

The whole block is synthesized flat at full size, with the parameters of the
make call, onto the ASAP7 RVT cells at the slow corner (NLDM libraries). The
RAM wrappers choose fakeram and fakeregfile macros when ``SYNTHESIS`` is
defined, and synthesis keeps the macros as black boxes timed by their Liberty
models. The constraints are ``syn/npa.sdc``. The tool commands and their
reports are described in ``tools/README.rst``.

``make synth`` writes the netlist to ``build/<config>/npa_top_synth.v`` and the
reports to ``build/<config>/synth/``, where ``syn/report.py`` collects the
figures into ``summary.txt``. The target fails when a report is missing, a
figure can't be read, two reports disagree on a count, a constraint line
can't be applied, or synthesis reports the clock missed by its estimate of the
layout. The whole block is built for 97% of the period (see Timing).

Constraints
-----------

==========================  ==============================================
Item                        Value
==========================  ==============================================
``clk_i`` period            2,600 ps (384.6 MHz)
Input delay, max and min    520 ps and 50 ps, every input but ``clk_i``
Output delay, max and min   520 ps and 0 ps, every output
``rst_ni``, ``trig_i``      false path from the port
==========================  ==============================================

- The ADC deframer, the AXI4-Lite interconnect and the stream sinks run on
  ``clk_i`` and get a fifth of the period each, outside the block.
- ``rst_ni`` asserts asynchronously and is released through the reset
  synchronizer, and ``trig_i`` comes from another instrument through a
  two-flop synchronizer. Neither has a timed path into the logic, so both are
  false paths. They keep their port delays so that every port has a minimum
  and a maximum.
- The file holds no clock uncertainty and no derate. The margin is measured
  instead (see Timing).

Results
-------

Both columns are the default build but for ``DLY_DEPTH``, measured on this RTL
by ``make synth`` and ``make synth DLY_DEPTH=512``.

====================================  ===============  ===============
Figure                                DLY_DEPTH 1024   DLY_DEPTH 512
====================================  ===============  ===============
Cells                                 824,730          818,445
Flops                                 162,380          162,242
Cell area (um2)                       578,506          548,322
fakeregfile_64x64                     328              200
fakeram7_256x256                      128              128
fakeram7_128x64                       80               80
fakeram7_256x32                       2                2
Macros in all                         538              410
Worst setup slack, estimate (ps)      +82.0            +116.7
Worst setup slack, unbuffered (ps)    -227.1           -315.5
====================================  ===============  ===============

The macros by RAM are the same in both builds but for the delay RAM.

======================================  ==================  ======  =============================
RAM                                     Macro               Count   Use
======================================  ==================  ======  =============================
``u_chan`` lane ``g_bank[*].u_ram``     fakeregfile_64x64   256     delay RAM, DLY_DEPTH 1024
``u_chan`` lane ``g_bank[*].u_ram``     fakeregfile_64x64   128     delay RAM, DLY_DEPTH 512
``u_post.u_out.u_fifo``                 fakeregfile_64x64   64      output FIFO
``u_gate.u_format.u_gate_fifo``         fakeregfile_64x64   8       gate FIFO
``u_regs.u_lawmem`` ``u_knot_ram``      fakeram7_256x256    128     knots, 64 per bank
``u_regs.u_lawmem`` ``u_txap_ram``      fakeram7_128x64     64      transmit and apodization
``u_regs.u_lawmem`` ``u_hdr_ram``       fakeram7_128x64     16      law headers
``u_regs.u_lawmem`` ``u_seq_ram``       fakeram7_256x32     2       sequence tables
======================================  ==================  ======  =============================

The RAM wrapper no longer offers fakeregfile_128x64. Its M4 supply pins end
level with the signal pins at the macro edge, and the router left about 2,000
spacing faults at those pins in the reduced block and about 4,900 in the echo
processing alone (see ``layout.rst``). The same RAMs now take twice as many
fakeregfile_64x64 macros, 164 more in the default build, for about 30,000 um2
more cell and macro area.

Every lane keeps its delay RAM in macros, four at ``DLY_DEPTH`` 1024 and two at
512. No delay RAM is built from flops. The flop count moves by 138 between the
two builds, where delay RAMs in flops would add about half a million at
``DLY_DEPTH`` 512.

The transmit shot rows, the sequencer's arm wait and last slot, and the TRUNC
bit kept in the gate result after an abort add 14,467 cells and 2,632 flops to
the default build, against 810,263 cells and 159,748 flops before them.

Against the run before the aperture gain, the longer Hilbert FIR and the split
accumulate (757,706 cells and 144,084 flops), the default build gained 24,636
cells and 9,248 flops. Most of the new flops sit in
three places:

- the Hilbert delay line, which holds 249 samples of 22 bits at ``NBEAM`` 4
  instead of 121 (2,816 flops),
- the split accumulate of the 64 delay generator lanes, at 32 flops per lane
  (2,048),
- the weight-sum tree and its delay line in ``npa_sum``, and the aperture-gain
  stage at the head of ``npa_post``.

The split filter products added 27,201 cells and 6,391 flops to the default
build. The coefficient copies take 1,280 flops (64 FIR and 16 Hilbert
coefficients of 16 bits), and the partial products about 5,000.

A run of the default build takes about 4 minutes of CPU (254 s) and 3.0 GB. On
8 lightly loaded cores it took 114 s of wall time, beside the synthesis of a
layout.

Timing
------

Synthesis gives two slack figures, and we judge the clock by the first.

- The estimate times the netlist with the buffers, wires and clock tree that
  layout will add. Synthesis spends any spare time on area, so a met clock
  shows a worst slack a little above zero. Its latest paths are in
  ``estimate.rpt``.
- The unbuffered figure times the netlist as written, with an ideal clock and
  with the high fan-out nets left to layout unbuffered. It ranks paths by
  module in ``endpoints.rpt`` and does not decide whether the clock is met.

Synthesis spends spare time on area until the estimate reaches its aim, so
with the aim at the full period the verdict landed within a few tens of ps of
it, on either side, and moved with small RTL changes: +15.4 ps before the
sequencer fix of the empty sweep, then a miss of 120 ps in the aperture-gain
product, then, with that product split, a miss of 34 ps in the FIR adder
tree. ``make synth`` therefore aims at 97% of the period (78 ps), and the
figures above count against the full period. Both columns meet the clock by the
estimate. The latest paths are single adder-tree levels of the FIR, which
synthesis builds as slow ripple adders for area, and the DC estimate update of
the channel lanes. At ``DLY_DEPTH`` 512 the latest paths are the window
outputs of the channel lanes (+116.7 ps), then the FIR level (+124.0 ps) and
the DC update (+130.6 ps), and the worst unbuffered path is the law memory
address (-315.5 ps). The paths of the default build:

==================================  ==============================================  ==========
Start                               End                                             Slack (ps)
==================================  ==============================================  ==========
``u_post.u_fir.tree_q[43][0]``      ``u_post.u_fir.tree_q[53][40]``                 +82.0
``u_chan.mul_dc_shift_q[3]``        ``u_chan.g_lane[0].u_lane.u_trim.dc_q[31]``     +82.8
``u_chan.mul_dc_shift_q[3]``        ``u_chan.g_lane[29].u_lane.u_trim.dc_q[31]``    +87.4
==================================  ==============================================  ==========

The worst unbuffered endpoint of each module, default build:

============================  ======================================  ==========
Module (instance)             Start                                   Slack (ps)
============================  ======================================  ==========
output FIFO staging buffer    ``u_post.u_out.u_fifo.count_q``         -227.1
npa_post_hilbert              ``u_post.u_hilbert.tree_q``             -150.6
npa_post_fir (``u_fir``)      ``u_post.u_fir.term_q``                 -121.5
npa_sum_lane                  ``coef_q``                              -111.9
npa_post_tcg                  ``u_post.u_tcg.gain_q``                 -13.7
law memory knot RAM address   ``u_regs.sweep_active_q``               +29.8
npa_dgen_lane                 ``slope_top_q``                         +37.1
npa_chan_trim (``u_trim``)    ``gain_q``                              +37.2
============================  ======================================  ==========

With the coefficient copies beside the multipliers, the FIR and Hilbert
figures start inside the filters (the FIR at its product terms) and no longer
at the shadow registers. The others start at a register that drives a
multiplier's recoding logic or a row of macros through a net of 20 to 64
loads, which the estimate counts as buffered. The worst figure runs from the
output FIFO's fill count into its two-entry staging buffer. The unbuffered
figures follow the choices that synthesis made for area and move by up to
250 ps between runs.

Before the RAM wrapper dropped fakeregfile_128x64, we measured the margin with
a copy of ``syn/npa.sdc`` at a shorter period,
given to ``make synth`` as ``SYNTH_SDC``. At 2,450 ps the default build still
closes by the estimate (+33.9 ps, in the gain trim multiply of a channel lane).
At 2,300 ps it misses by 186 ps, in the DC estimate update above, so the block
has between 6% and 11% in hand at synthesis.

Changes for timing
------------------

The first run missed the clock by 74 ps by the estimate. The path ran from
the stage 2 tag of ``npa_dgen`` (``st2_tag_q``) into the delay accumulators
(``delay_q``) of all 64 lanes. The beam, first and load bits of that one
register selected some ten thousand mux inputs, and their buffer tree took
about 290 ps before the 56-bit accumulate add.

- ``npa_dgen_lane`` now registers its own one-hot copy of the accumulate
  controls (hold, knot load and slope load for each beam, and valid) from the
  stage 1 values, and the accumulate muxes are a single AND-OR level on these
  copies. The copies carry the ``keep`` attribute so that synthesis does not
  merge them.
- The lane ports ``acc_valid_i``, ``acc_beam_i``, ``acc_first_i`` and
  ``acc_load_i`` became ``acc_next_*_i`` and are driven one stage earlier.
  ``st2_load_q`` of ``npa_dgen`` went. No latency changed.
- The change costs 13 flops per lane (831 in all, net of ``st2_load_q``) and
  brought the estimate from -74 ps to +2.8 ps.
- The aperture-gain product of a 22-bit sample and a 17-bit reciprocal is
  formed as two partial products, split at bit 9 of the reciprocal, and summed
  in the next stage. The shift, rounding and saturation share the last stage,
  so the latency of six cycles did not change.

That left the delay generator lane as the latest path of the block, from the
select copies through the accumulate adds into the slope accumulators. The
accumulate is now split at bit 22 over two cycles (see
``microarchitecture.rst``), and the growth product of the aperture is formed as
two partial products in stage 1 and summed in stage 2. The lane's worst
unbuffered endpoint went from -222 ps to +93 ps, and the lane no longer
appears among the latest paths by the estimate.

Known issues
------------

- The unbuffered slack is negative in the output FIFO, the post filters, the
  sum lanes' products and the TCG gain (table above).
  Layout has to buffer those nets. An earlier attempt registered the FIR and
  Hilbert coefficients and the TCG table once, at the head of ``npa_post``,
  and still fed whole multiplies from the copies. The estimate then missed by
  36 ps from a copy into a Hilbert product. The copies now sit beside the
  multipliers, one per multiplier pair, and each product is split in two
  stages, which meets the clock by the estimate (+82.0 ps).
- The DC estimate update was the latest path before the 97% aim. Its shift
  select reaches all 64 lanes through a buffer tree of about
  250 ps. Each lane could register its own copy of the select from
  ``dc_shift_q`` instead, which removes that tree and keeps the estimate
  written two cycles after the strobe. The update can't take a third cycle,
  because at ``CLK_PER_SAMPLE`` 2 the next strobe's subtract needs it.

TFM engine
----------

``make synth BLOCK=tfm`` synthesizes ``npa_tfm_top`` the same way, flat at
full size with the same constraints file and the same aim of 97% of the
period, and writes ``build/<config>/npa_tfm_top_synth.v``. The figures below
are the default build (NCH 64, CLK_PER_SAMPLE 4, ADC_W 12, ASCAN_DEPTH 2048,
NPIX_MAX 65536), measured by ``make synth BLOCK=tfm``.

====================================  ==================================
Figure                                Default build
====================================  ==================================
Cells                                 780,885
Flops                                 184,238
Cell area (um2)                       466,940
fakeram_256x128 (A-scan banks)        128
fakeram7_2048x39 (image memory)       48
fakeregfile_64x64 (output FIFO)       16
Macros in all                         192
Worst setup slack, estimate (ps)      +99.0
Worst setup slack, unbuffered (ps)    -54.2
====================================  ==================================

The whole-netlist estimate meets the clock with 183 ps to spare. The latest
paths by the estimate are the delay bank taps of the delay generator, which
select among three pitch positions (+99.0 ps), and its radicand square
(+109.3 ps).

The worst unbuffered endpoint of each unit, among the 5,000 worst endpoints
of ``endpoints.rpt`` (the last at +373.0 ps):

==============================  ===============================================  ==========
Unit (instance)                 Path                                             Slack (ps)
==============================  ===============================================  ==========
capture lane (``u_capture``)    ``mul_dc_shift_q`` to the DC estimate ``dc_q``   -54.2
sum lane (``u_sum``)            ``weight_q`` to the partial product ``low_q``    -6.6
delay generator (``u_dgen``)    the z difference product of ``u_mul_z_diff``     +34.7
output (``u_out``)              ``square_q`` to ``radicand_q``                   +63.1
registers (``u_regs``)          ``u_axi.write_q`` to ``pixels_q``                +116.6
image memory (``u_accum``)      ``group_row_q``, the row address                 +256.4
sequencer (``u_seq``)           not among the 5,000                              above +373
==============================  ===============================================  ==========

- Both negative figures start at a register that drives a multiplier or an
  adder of every bit through a net that the estimate counts as buffered, and
  layout buffers them.
- The receive-weight product of the sum lanes was the worst unbuffered path
  (-341.0 ps) when it multiplied the interpolated sample by the whole 10-bit
  weight in one stage. It is now two partial products, v times the low and the
  high five bits of the weight, added in the rounding stage. The latency of
  the lane did not change. Each lane also keeps one registered copy of its
  weight instead of a delay line of three, because the weights change only at
  a commit with no pixel in flight (see ``tfm_microarchitecture.rst``).
- The abort reached the clock enables of the 48 image memory macros through
  logic (-279.1 ps). The enables now come from the read and write registers
  alone, and the image memory no longer appears among the worst endpoints.
- The build has 3,764 more cells and 2,432 more flops than before these two
  changes (777,121 cells and 181,806 flops), 38 flops per lane. A lane now
  registers two partial products of 26 bits for each of I and Q, where the
  single product took 32 bits, and its weight copy takes 10 flops where the
  delay line took 30.
- The capture lanes hold most of the flops: each keeps a 63-sample Hilbert
  delay line of 16-bit samples, about a quarter of the capture gates.

The layouts of the engine are described in ``layout.rst``.

Coded transmit beamformer
-------------------------

``make synth BLOCK=txc`` synthesizes ``npa_txc_top`` the same way, flat at full
size with the same constraints file and the same aim of 97% of the period. The
figures below are the default build (NCH 64, DAC_W 12, WAVE_DEPTH 1024, NWAVE 8,
NLAW 256, CLK_PER_SAMPLE 4).

====================================  ==================================
Figure                                Default build
====================================  ==================================
Cells                                 281,240
Flops                                 42,450
Cell area (um2)                       110,808
fakeram_256x64 (waveform memories)    64
fakeram_256x128 (law memory banks)    16
fakeregfile_64x64 (sequence tables)   16
Macros in all                         96
Worst setup slack, estimate (ps)      +84.8
Worst setup slack, unbuffered (ps)    -227.7
====================================  ==================================

- The latest paths by the layout estimate and before buffering are all in the
  element interpolators, from the sample window into the products of a sample
  and a folded coefficient (+84.8 ps by the estimate, -227.7 ps unbuffered).
- The row register of an element's waveform read port, into the element
  multiplexer of the register file, follows at +111.8 ps by the estimate. No
  path of the register file or the sequencer is among the latest.
- The whole-netlist estimate meets the clock with 88 ps to spare.

The block has not been placed and routed.
