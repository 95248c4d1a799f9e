Layout and sign-off
===================

The full block is about 780,000 cells, so we do not lay it out whole. The block
is laid out at a reduced size inside the tested ranges, and the units whose
widest logic grows with ``NCH`` and ``NBEAM`` are laid out alone at the default
sizes. Every layout is synthesized flat onto the ASAP7 RVT cells, placed and
routed by OpenROAD-flow-scripts from one settings file and one constraints
file, checked from its reports, and proved equal to its RTL. The synthesized
netlist of the default build also runs a short gate-level test. The tools behind
each step are listed in ``tools/README.rst``.

Running
-------

``make pnr`` runs every layout, checks it, runs the equivalence checks and the
gate-level test, and prints one table per layout. It is not part of the
per-landing CI. The steps can be run alone.

===================  ==========================================================
Target               Step
===================  ==========================================================
``pnr-synth``        synthesis of each layout, with the inner stages kept
``pnr-layout``       place and route of each layout to GDS
``pnr-check``        ``syn/pnr/check_layout.py`` on the reports of each layout
``pnr-equiv``        equivalence of each routed netlist with its RTL
``gls``              gate-level test of the default build
``gls-rtl``          the same test on the RTL
===================  ==========================================================

``PNR_LAYOUTS`` picks layouts by name (``make pnr-check PNR_LAYOUTS=top``).
Results go to ``build/<config>/layout/<name>/`` and ``build/<config>/gls/``.

Layouts
-------

=======  ============  ======================================================
Name     Top           Parameters
=======  ============  ======================================================
top      ``npa_top``   NCH 16, NBEAM 1, CLK_PER_SAMPLE 4, ADC_W 12,
                       DLY_DEPTH 256, NLAW 32
dgen     ``npa_dgen``  NCH 64, NBEAM 4, DLY_DEPTH 1024, NLAW 256
sum      ``npa_sum``   NCH 64
post     ``npa_post``  NBEAM 4 (CLK_PER_SAMPLE 4)
=======  ============  ======================================================

- The reduced block contains every unit and every path between units, the reset
  synchronizer and all port paths, at the default clock ratio.
- The delay generator selects its accumulators among ``NBEAM`` beams and fans
  its knot reads out to ``NCH`` lanes, so its longest paths are only present
  at the default sizes.
- The sum's adder tree and weight-sum tree grow by two levels, and two bits,
  from 16 to 64 lanes.
- The echo processing keeps per-beam delay lines and closing slots, which grow
  with ``NBEAM``.

Settings
--------

``syn/pnr/config.mk`` takes the top module, the layout name and the netlist from
the make call. It reads the LEF and Liberty views of exactly the macros that the
netlist instantiates.

======================  =====================================================
Setting                 Value
======================  =====================================================
Timing corners          WC (slow) and BC (fast), WC for placement and repair
Core utilization        45 %
Placement density       0.60
Macro halo              5 um
Routing layers          M2 to M7, the platform's own
======================  =====================================================

The constraints are ``syn/pnr/layout.sdc``. They carry the clock and port budgets
of ``syn/npa.sdc`` and serve a unit laid out alone as well.

==========================  ==============================================
Item                        Value
==========================  ==============================================
``clk_i`` period            2,600 ps
Input delay, max and min    520 ps and 50 ps, every input but ``clk_i``
Output delay, max and min   520 ps and 0 ps, every output
``rst_ni``, ``trig_i``      false path from the port
==========================  ==============================================

- A unit laid out alone sees the same budgets at its ports, because its
  neighbours in the block start and end their paths at registers.
- The reset tree is built at placement. Until then the clear and preset pins of
  every register hang on one unbuffered net, so a floorplan hook
  (``reset_pins_off.tcl``) takes recovery and removal out of the floorplan's
  timing repair, and ``reset_pins_on.tcl`` puts them back before the floorplan
  is saved. From placement on, both are timed at both corners.
- There is no other timing exception.

Pass criteria
-------------

``check_layout.py`` reads ``signoff.rpt``, which the final-report hook
``signoff.tcl`` writes after extraction, and the router's DRC report. It fails
on a missing file or section, a line it cannot read, or any of these:

- a signal net with two or more pins and no wire,
- a DRC violation left by the detailed router,
- a negative setup or hold slack, in any path group (recovery and removal
  included), at WC or BC.

The equivalence check runs on the netlist that layout writes after routing,
with the synthesis stages as hints, and passes only on a proof.

Results
-------

The figures below are of the RTL with the Hilbert, fit-span, growth-start and
aperture-gain changes, laid out with the settings above, by ``make pnr``.

=======  ===========  ========  =======  =========  ==========  ==========  ==========  ==========
Layout   Cells        Macros    Open     Router     Setup, WC   Hold, WC    Setup, BC   Hold, BC
         (synthesis)            nets     DRC        (ps)        (ps)        (ps)        (ps)
=======  ===========  ========  =======  =========  ==========  ==========  ==========  ==========
top      255,311      184       0        0          +236.4      +43.7       +1,247.2    +13.9
dgen     243,425      0         0        0          +168.8      +59.8       +1,200.1    +22.3
sum      163,469      0         0        0          +228.8      +42.5       +1,215.4    +13.8
post     133,754      64        0        0          +12.8       +38.1       +1,127.5    +13.8
=======  ===========  ========  =======  =========  ==========  ==========  ==========  ==========

- Every layout routes every net with no router DRC violation and meets setup
  and hold at both corners, and ``check_layout.py`` passes on each.
- The worst setup path of ``post`` ends at the TCG gain register
  (``u_tcg.gain_q``), and its worst hold path at BC is on the FIR delay line.
  The worst hold path of ``top`` at BC ends at a data pin of a delay RAM
  macro.
- ``dgen`` and ``sum`` were laid out from the RTL before the 1R1W RAM wrapper
  dropped ``fakeregfile_128x64``. Neither unit instantiates that wrapper, so
  their netlists do not change with it. ``top`` and ``post`` were laid out from
  the RTL of this tree. On 8 shared cores ``top`` took about 12 minutes and the
  units 6 to 13 minutes each.
- The equivalence check proved the routed netlists of ``dgen``, ``sum`` and
  ``post`` equal to their RTL, in 2 to 5 minutes each, starting from
  ``rst_ni`` low for three cycles. On ``top`` it gave no answer: after its
  3,600 s budget it reported 6,662 registers without a partner and ended
  inconclusive (exit 2), so the routed netlist of the reduced block is not
  proved equal to its RTL.
- ``make gls`` passes on the default build (782,342 cells, 538 macros). The
  netlist runs 32,475 cycles in about five minutes, and ``make gls-rtl`` passes
  on the same test. Both stream ``tlast`` outputs are known from the end of
  reset on.

RAM macro pin access
~~~~~~~~~~~~~~~~~~~~

The ``fakeregfile_128x64`` abstract places its VDD and VSS pins on M4 from
0.048 um inside the pin edge, while the signal pins end at 0.024 um and the
M4 obstruction starts only at 0.1 um. A signal pin level with a supply pin
cannot be reached without a spacing, end-of-line or short violation against
it. With that macro in the output and gate FIFOs, the reduced block ended
detailed routing with unrouted nets and 1,982 violations, and ``post`` with
4,935, nearly all on M4 at those pin edges. Neither more channel room (a 2 or
5 um halo), vias kept inside the pins nor off-track routing cleared it:

=====================================  ==========================
Settings of the reduced block          Router DRC violations
=====================================  ==========================
2 um halo, vias inside M4 pins         4,180
5 um halo, vias inside M4 pins         1,982
5 um halo, off-track routing           1,971
5 um halo                              1,982
=====================================  ==========================

The ``fakeregfile_64x64`` abstract leaves 0.072 um between the two pin kinds,
and its instances routed without a violation in every run. The 1R1W RAM
wrapper therefore offers only ``fakeregfile_64x64`` and ``fakeregfile_32x46``.
The same RAMs take twice as many macros (184 instead of 148 in the reduced
block, 538 instead of 374 in the default build).

Gate-level test
---------------

``dv/gls/npa_gls_tb.sv`` runs the synthesized netlist of the default build with
the ASAP7 cell models and the macro models of ``syn/macros``, with specify
blocks and timing checks off, so every register starts at X. The test:

- asserts reset before the first clock edge and checks that every output that
  must be low in reset is low,
- from the end of reset on, checks at every cycle that ``fire_o``, ``trig_o``,
  ``irq_o``, the AXI4-Lite ready and valid outputs and the stream ``tvalid``
  and ``tlast`` outputs are known,
- reads ID, PARAM0 and PARAM1, writes and reads back ``PRF_PERIOD``, and reads
  an unmapped address (SLVERR, data 0),
- writes receive laws 0 to 3 (knots, transmit and apodization words, header)
  with zero delays and the aperture and gates off, fills sequence entry 0,
  swaps, and arms one single sweep of one entry on the internal timer,
- with zero ADC samples, expects four records of 16 zero data beats and a
  closing beat of COUNT 64, and four gate results whose only nonzero fields are
  LAW, BEAM and the record length, then the end-of-sweep interrupt, one shot
  counted and the sequencer idle.

``make gls-rtl`` runs the same testbench on the RTL.
