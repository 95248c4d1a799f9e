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
figure can't be read, two reports disagree on a count, or a constraint line
can't be applied.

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

Both columns are the default build but for ``DLY_DEPTH``. The first column is
measured by ``make synth``, the second by ``make synth DLY_DEPTH=512``.

====================================  ===============  ===============
Figure                                DLY_DEPTH 1024   DLY_DEPTH 512
====================================  ===============  ===============
Cells                                 757,706          758,679
Flops                                 144,084          143,959
Cell area (um2)                       537,679          531,895
fakeregfile_128x64                    164              36
fakeregfile_64x64                     0                128
fakeram7_256x256                      128              128
fakeram7_128x64                       80               80
fakeram7_256x32                       2                2
Macros in all                         374              374
Worst setup slack, estimate (ps)      +2.8             +23.6
Worst setup slack, unbuffered (ps)    -273.3           -255.2
====================================  ===============  ===============

The macros by RAM are the same in both builds but for the delay RAM.

====================================  ==================  ======  =============================
RAM                                   Macro               Count   Use
====================================  ==================  ======  =============================
``u_chan`` lane ``g_bank[*].u_ram``   fakeregfile_128x64  128     delay RAM, DLY_DEPTH 1024
``u_chan`` lane ``g_bank[*].u_ram``   fakeregfile_64x64   128     delay RAM, DLY_DEPTH 512
``u_post.u_out.u_fifo``               fakeregfile_128x64  32      output FIFO
``u_gate.u_gate_fifo``                fakeregfile_128x64  4       gate FIFO
``u_regs.u_lawmem`` ``u_knot_ram``    fakeram7_256x256    128     knots, 64 per bank
``u_regs.u_lawmem`` ``u_txap_ram``    fakeram7_128x64     64      transmit and apodization
``u_regs.u_lawmem`` ``u_hdr_ram``     fakeram7_128x64     16      law headers
``u_regs.u_lawmem`` ``u_seq_ram``     fakeram7_256x32     2       sequence tables
====================================  ==================  ======  =============================

Every lane keeps its delay RAM in two macros, one per parity bank, at both
depths. No delay RAM is built from flops. The flop count moves by 125 between
the two builds, where delay RAMs in flops would add about half a million at
``DLY_DEPTH`` 512.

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

The latest paths by the estimate of the default build all lie inside one
delay generator lane.

==============================================  =========================================  ==========
Start                                           End                                        Slack (ps)
==============================================  =========================================  ==========
``u_dgen.g_lane[19].u_lane.hold_sel_q[1]``      ``u_dgen.g_lane[19].u_lane.slope_q[3]``     +2.8
``u_dgen.g_lane[19].u_lane.hold_sel_q[1]``      ``u_dgen.g_lane[19].u_lane.slope_q[2]``     +8.3
``u_dgen.g_lane[19].u_lane.hold_sel_q[1]``      ``u_dgen.g_lane[19].u_lane.slope_q[1]``     +8.4
==============================================  =========================================  ==========

The worst unbuffered endpoint of each module, default build:

===========================  ======================================  ==========
Module (instance)            Start                                   Slack (ps)
===========================  ======================================  ==========
npa_post_fir (``u_fir``)     ``u_regs.fir_b_active_q``               -273.3
npa_post_hilbert             ``u_regs.hilbert_active_q``             -270.7
npa_post_tcg                 ``u_post.u_tcg.gain_q``                 -257.4
npa_dgen_lane                ``slope_sel_q``                         -222.2
npa_chan_lane                ``u_regs.gain_active_q``                -148.1
npa_sum_lane                 ``coef_q``                              -128.9
law memory knot RAM address  ``u_regs.sweep_active_q``               -39.0
===========================  ======================================  ==========

Most of these start at a coefficient or gain register that drives a
multiplier's recoding logic through a net of 20 to 30 loads, which the
estimate counts as buffered. With the period in ``syn/npa.sdc`` set to
2,450 ps, ``make synth`` still closes the default build by the estimate
(+18 ps, again in a delay generator lane), so the block has about 6% in hand at
synthesis.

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

Known issues
------------

- The unbuffered slack is negative in the post filters, TCG, gain trim and
  interpolator (table above). Layout has to buffer those coefficient nets. If
  the routed block misses there, the next step is a local register copy of the
  active coefficients in each of those units, which does not change their
  latency because the coefficients change only at a commit.
- ``npa_gate`` is still being written, and the figures hold its RTL at the time
  of the run.
