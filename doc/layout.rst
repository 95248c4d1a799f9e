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

========================  =====================================================
Target                    Step
========================  =====================================================
``pnr-synth``             synthesis of each layout, with the inner stages kept
``pnr-layout``            place and route of each layout to GDS
``pnr-check``             ``syn/pnr/check_layout.py`` on the reports of each layout
``pnr-equiv``             equivalence of each routed netlist with its RTL
``pnr-equiv-hier-top``    the proof of the reduced block split by hierarchy
``gls``                   gate-level test of the default build
``gls-rtl``               the same test on the RTL
========================  =====================================================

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
``rst_ni`` of a unit        timed as the other inputs
``rst_ni`` of ``top``       false path from the port
``trig_i``                  false path from the port
==========================  ==============================================

- A unit laid out alone sees the same budgets at its ports, because its
  neighbours in the block start and end their paths at registers.
- In the block, ``rst_ni`` asserts asynchronously and reaches only the two
  flip-flops of the reset synchronizer (``u_reset_sync``), whose output is
  timed to every clear pin. A unit laid out alone takes ``rst_ni`` from that
  output, a ``clk_i`` register, and the port drives every clear pin of the
  unit. The constraints therefore make ``rst_ni`` a false path only where the
  design contains cells named ``u_reset_sync*``, which are the reduced tops
  of both blocks. Synthesis and the router both evaluate that test and print
  their choice (``layout.sdc: ...`` in ``synth/synth.log`` and in the flow's
  ``1_synth.log``).
- ``trig_i`` comes from another instrument through a two-flop synchronizer.
  A unit has no ``trig_i``.
- The reset tree is built at placement. Until then the clear and preset pins of
  every register hang on one unbuffered net, so a floorplan hook
  (``reset_pins_off.tcl``) takes recovery and removal out of the floorplan's
  timing repair, and ``reset_pins_on.tcl`` puts them back before the floorplan
  is saved. From placement on, both are timed and repaired at both corners.
- There is no other timing exception.

Pass criteria
-------------

``check_layout.py`` reads ``signoff.rpt``, which the final-report hook
``signoff.tcl`` writes after extraction, and the router's DRC report. It fails
on a missing file or section, a line it cannot read, or any of these:

- a signal net with two or more pins and no wire,
- a DRC violation left by the detailed router,
- a negative setup, hold, recovery or removal slack, in any path group, at
  WC or BC.

Recovery and removal are the checks of the path group ``asynchronous``, which
``check_layout.py`` lists apart from setup and hold. Every layout has
registers with a clear, so a corner without that group fails. The hook also
writes ``signoff_reset.rpt``, the worst recovery and removal path from
``rst_ni`` at each corner. For ``top`` it finds no path.

The equivalence checks of the next section pass only on a proof. A check that
ends without an answer within ``PNR_EQUIV_TIME_LIMIT`` (3,600 s) fails.

Equivalence
-----------

Each routed netlist (``6_final.v``) is proved equal to its RTL, with the
synthesis stages as hints. The proof starts with ``rst_ni`` held low for three
clock cycles. From then on, every power-up state of the netlist must act as
some power-up state of the RTL, at every output and at every pin of the RAM
macros.

- Registers need not pair one to one, because synthesis removes registers that
  nothing reads or that hold a constant from reset on, and merges equal ones.
  In the reduced block synthesis removes 4,973 unread and 868 constant
  register bits and merges 706 into others, of 52,480.
- An x of the RTL must agree with the netlist in every value. No array read of
  the RTL can pass the end of its array at any build that CI runs: the FIFO
  and RAM wrappers read through tables padded to a power of two whose extra
  entries read zero, and every per-beam read of the delay generator clamps its
  index to ``NBEAM`` - 1. The x that remain in a reference come from
  multiplexers whose unused inputs no state reaches.
- A layout listed in ``PNR_X_OPEN`` (``syn/pnr/pnr.mk``) takes an x of the RTL
  as a value left open instead, so what its netlist does there is not checked.
  No layout is listed.

The reduced block is proved in two steps. Its clears come from the reset
synchronizer (``u_reset_sync``), and the check accepts a register that drives
clears only if it stores the same value as its RTL register. Every ASAP7
flip-flop stores the complement of its D input, so the two synchronizer
flip-flops have no such partner, and a check of the netlist against the RTL
falls back to a search without the synthesis stages, which gave no answer
within 3,600 s. We therefore prove a copy of the synthesized netlist in
between:

- ``syn/pnr/sync_polarity.py`` writes ``sync_true.v``, the synthesized netlist
  in which the registers listed in ``PNR_SYNC_top`` store their true value.
  Each gets an inverter before D and one after QN, and its clear and preset
  pins trade places.
- ``sync_true.v`` is proved equal to the RTL as described above, with the
  stages of the same synthesis run as hints. This step needs no layout, and
  ``make pnr-equiv-synth-top`` runs it alone, beside the layout if memory
  allows.
- The routed netlist is proved equal to ``sync_true.v`` register by register
  from any power-up state. A register may hold the complement of its partner,
  and both netlists must take their clock and clears through buffers,
  inverters and the synchronizer alone.

The layout buffers, resizes and builds the clock and reset trees but keeps
every register of the synthesized netlist, so the second proof can pair them.
It keeps every output and macro pin equal from power-up, so the first proof
holds for the routed netlist too. The units take their clears from ``rst_ni``
and are proved in one step. The results of each step stay in ``equiv/`` (and
``equiv/paired/`` for the second step of ``top``) below the layout's folder.

Proof by hierarchy
~~~~~~~~~~~~~~~~~~

The first step of ``top`` gives no answer within its budget (see the results),
so we split it by hierarchy. ``make pnr-equiv-hier-top`` runs, in
``equiv-hier/`` below the layout's folder:

- a second synthesis of the reduced block (``synth-hier/``) with the same
  cells, libraries, rules and constraints, in which the eight units listed in
  ``PNR_UNITS_top`` stay modules with the names, ports and directions of their
  RTL and no logic crosses their borders. The modules below a unit are
  flattened into it, and the reset synchronizer into the top.
- ``syn/pnr/split_modules.py``, which writes each module to a file of its own;
  the two synchronizer flip-flops of the top are rewritten as in
  ``sync_true.v``.
- each unit against its RTL module at the parameters the top passes on
  (``PNR_UNIT_PARAMS_*``), with every x required to agree and the RAM macros
  compared at their pins, and the top's own glue against the top's RTL with
  the eight units as black boxes, compared at their pins. The stages of this
  synthesis are those of the whole design and a check of one module can't
  read them, so these checks have no hints, except that ``npa_chan`` takes
  the stages of a synthesis of ``npa_chan`` alone (``PNR_UNIT_HINTS_top``).
  The check believes nothing in its hints, so they need not come from the
  netlist that is proved.
- the flat ``sync_true.v``, the copy of the netlist that was laid out,
  against the netlist with the units kept, from the same reset, every power-up state of the first acting as some
  power-up state of the second. The registers do not pair one to one: the flat
  synthesis removes and merges registers over the borders of the units, which
  the other cannot.

Each unit takes its clear from the synchronizer, which is held low from
power-up for at least the three cycles of ``rst_ni`` that every check
assumes, and all units run on ``clk_i``. So if each step holds, the routed
netlist acts as the RTL: routed netlist, ``sync_true.v``, netlist with the
units kept, RTL unit by unit. Not every step holds yet (see the results).

Results
-------

The figures below are of the RTL of this tree, laid out with the settings
above. The rows of ``dgen`` and ``sum`` were measured by ``make pnr-check
PNR_LAYOUTS="dgen sum"`` and ``make pnr-equiv`` on the constraints that time
the units' ``rst_ni``. The rows of ``top`` and ``post`` are from their own
runs described in the bullets, made before ``rst_ni`` of a unit was timed.

=======  ===========  ========  =======  =========  ==========  ==========  ==========  ==========
Layout   Cells        Macros    Open     Router     Setup, WC   Hold, WC    Setup, BC   Hold, BC
         (synthesis)            nets     DRC        (ps)        (ps)        (ps)        (ps)
=======  ===========  ========  =======  =========  ==========  ==========  ==========  ==========
top      282,577      184       0        0          +175.5      +44.7       +1,240.1    +14.5
dgen     243,425      0         0        0          +184.2      +60.8       +1,230.5    +21.9
sum      163,469      0         0        0          +113.9      +37.0       +1,170.6    +8.6
post     158,710      64        0        0          +190.7      +49.9       +1,372.6    +21.0
=======  ===========  ========  =======  =========  ==========  ==========  ==========  ==========

Recovery and removal of the units laid out with ``rst_ni`` timed, from the
path group ``asynchronous``:

=======  =============  ============  =============  ============
Layout   Recovery, WC   Removal, WC   Recovery, BC   Removal, BC
         (ps)           (ps)          (ps)           (ps)
=======  =============  ============  =============  ============
dgen     +785.5         +206.4        +1,479.4       +88.2
sum      +1,576.8       +100.0        +1,868.1       +52.2
=======  =============  ============  =============  ============

- Every layout routes every net with no router DRC violation, meets setup and
  hold at both corners and passes ``check_layout.py``. ``dgen`` and ``sum``
  also meet recovery and removal at both corners, at the first attempt. No
  timing exception was added.
- The run of ``post`` had the false path from ``rst_ni``, which removed the
  recovery and removal checks of its whole reset tree, so they are not yet
  measured for ``post``.
- ``post`` missed setup at WC by 8.1 ps before the FIR and Hilbert products
  were split, on a path from the Hilbert coefficient input into a whole
  multiply. Every multiplier pair now reads its own registered copy of its
  coefficient, and each product is formed as two partial products summed in
  the next stage (see ``microarchitecture.rst``). The first layout after that
  change meets setup at WC by 190.7 ps, and the coefficient copies no longer
  appear among the worst paths. The unit grew by 23,681 cells and the reduced
  block, which contains it at ``NBEAM`` 1, by 26,468.
- ``top`` was laid out again after the DC removal and gain trim of each
  channel moved from ``npa_chan_lane`` into ``npa_chan_trim``, which the TFM
  engine shares. Synthesis gives the same 282,577 cells as before. The worst
  setup path at WC now runs into the echo power register of ``npa_post``
  (+175.5 ps, against +224.7 ps in the FIR adder tree before), and the layout
  holds 846,137 instances with fill and tap cells.
- ``dgen`` and ``sum`` were laid out again with ``rst_ni`` timed.
  Synthesis builds the same cell counts as with the false path. The reset
  tree of ``dgen`` reaches 1,232 clear pins with no buffer in the floorplan,
  through 104 buffers after placement and 134 after clock tree synthesis,
  where hold repair delays its root to meet removal. The other paths moved
  with the new placement. At WC the worst setup slack is +184.2 ps in
  ``dgen`` (+168.8 ps before) and +113.9 ps in ``sum`` (+228.8 ps before),
  and the worst hold slack of ``sum`` at BC is +8.6 ps (+13.8 ps before).
- On 8 cores shared with other jobs at loads of 5 to 22, the layout of
  ``dgen`` took 23 minutes and that of ``sum`` 8 minutes, after synthesis. In
  their earlier runs, at loads of 10 to 30, the units took 10 to 50 minutes
  each. At loads of about 50, ``top`` took 1 hour 40 minutes with its
  synthesis.

The worst paths at WC, from the final report (``signoff_paths.rpt``):

=======  ==========  ==========================================  ================================================
Layout   Check       Start                                       End
=======  ==========  ==========================================  ================================================
top      setup       ``u_post.q_square_q[0]``                    ``u_post.power_q[42]``
top      hold        ``u_post.u_hilbert.side_q[4][16]``          ``u_post.u_hilbert.side_q[5][16]``
dgen     setup       ``slot_tag_i`` (input port)                 ``knot_rd_beam_q[0]``
dgen     hold        ``knot_rd_beam_q[0]``                       ``capture_beam_q[0][0]``
dgen     recovery    ``rst_ni`` (input port)                     ``g_lane[58].u_lane.hold_sel_q[0]``
dgen     removal     ``rst_ni`` (input port)                     ``g_lane[38].u_lane.hold_sel_q[1]``
sum      setup       ``win_i`` (input port)                      ``g_lane[9].u_lane.tap_product_q[2][29]``
sum      hold        ``weight_q[55]``                            ``weight_q[695]``
sum      recovery    ``rst_ni`` (input port)                     ``tag_q[9][6]``
sum      removal     ``rst_ni`` (input port)                     ``tag_q[9][25]``
post     setup       ``u_fir.tree_q[53][0]``                     ``u_fir.tree_q[58][41]``
post     hold        ``u_hilbert.side_q[0][18]``                 ``u_hilbert.side_q[1][18]``
=======  ==========  ==========================================  ================================================

At BC the worst setup paths end at a write enable of an output FIFO macro
(``top``), ``st1_depth_q[16]`` (``dgen``),
``g_lane[9].u_lane.tap_product_q[2][29]`` (``sum``) and ``u_tcg.gain_q[14]``
(``post``). The worst hold paths at BC end at a data pin of a delay RAM macro
(``top``), ``g_lane[53].u_lane.phase_q[3]``, ``weight_q[974]`` and
``u_hilbert.side_q[6][10]``.

Equivalence results:

- The routed netlists of ``dgen`` and ``sum`` with ``rst_ni`` timed are
  proved equal to their RTL in one step with every x required to agree, in
  162 s (5.8 GB) and 182 s (3.8 GB) of wall time.
- The routed netlist of ``post`` is proved equal to its RTL in the same way,
  in 13 minutes of wall time on the loaded machine. It, and the earlier
  netlists of ``dgen`` and ``sum``, were also proved with the x taken as
  open. That proof was not run on the new netlists of ``dgen`` and ``sum``.
- The routed netlist of ``top`` on this RTL is proved equal to
  ``sync_true.v`` register by register in 104 s (1.7 GB).
- The first step of ``top``, ``sync_true.v`` against the RTL with every x
  required to agree, ended without an answer when its 3,600 s budget ran out
  (exit 2, 7.1 GB), so the routed netlist of ``top`` is not proved equal to
  its RTL. This is a listed open check. The machine ran at a load of about 50,
  the search had 1,544 s of CPU time in that hour, and the check reports that
  time ran short while it read the synthesis stages, so the search went on
  without them. The netlist of the previous release was proved with the x
  taken as open in about 12 minutes.
- Split by hierarchy (``make pnr-equiv-hier-top``), seven of the eight units
  of the netlist with the units kept and the top's glue are proved equal to
  their RTL, but ``npa_chan`` is not, and the flat netlist that was laid out
  is not proved equal to that netlist. The routed netlist of ``top`` is still
  not proved equal to its RTL, a listed open check. The checks below ran on
  cores shared with another job, on 2 threads each, or 4 where the table says
  so.

======================================================  =========  =========  =======  ======
Check                                                   Registers  Verdict    Wall     Memory
======================================================  =========  =========  =======  ======
synthesis with the units kept (4 threads)               53,858     written    51 s     1.8 GB
``npa_regs`` against its RTL (80 macros at their pins)  6,925      equal      22 s     0.6 GB
``npa_seq``                                             1,871      equal      3 s      0.2 GB
``npa_tx``                                              655        equal      2 s      0.1 GB
``npa_chan``, no hints (32 macros)                      4,354      no answer  1,795 s  2.0 GB
``npa_chan``, stages of ``npa_chan`` alone as hints     4,354      no answer  1,792 s  1.2 GB
``npa_dgen``                                            5,939      equal      182 s    0.6 GB
``npa_sum``                                             6,188      equal      100 s    0.7 GB
``npa_post`` (64 macros)                                22,743     equal      337 s    1.4 GB
``npa_gate`` (8 macros)                                 5,181      equal      23 s     0.3 GB
top's glue, the units as black boxes                    2          equal      1 s      0.1 GB
flat ``sync_true.v``, register by register              52,259     no answer  535 s    1.6 GB
flat ``sync_true.v``, registers free (4 threads)        52,259     no answer  1,249 s  2.6 GB
the same with a longer search (4 threads)               52,259     no answer  1,660 s  3.2 GB
======================================================  =========  =========  =======  ======

- The last three rows check the flat ``sync_true.v`` against the netlist with
  the units kept. The unit rows and the one with free registers ran from
  ``make pnr-equiv-hier-top`` (1,200 s and 2,400 s budgets). The two
  ``npa_chan`` rows, the register-by-register row and the last ran by hand
  with the jobs of the same macros (1,800 s, 1,800 s, 900 s and 2,100 s
  budgets, the last with a longer share for the search); the first ``npa_chan`` job
  named the whole design's stages as hints, which it could not read, and the
  second took the stages of a synthesis of ``npa_chan`` alone run by hand
  with the options of the target's.
- Every unit check requires every x of the RTL to agree; "equal" is an exit
  with a proof. ``npa_chan`` gives no answer: when the budget ran out, 1,228
  compare points were open without hints and 320 with them, the latter the
  upper 20 bits of each lane's gain trim product (``u_trim.trim_q``, 33
  bits). The low 13 bits of each product have no partner among the netlist's
  registers. ``npa_chan`` is therefore not proved at these
  parameters. Split further, its lanes would be kept as modules too, in a
  synthesis on which the other checks would have to run again.
- Register by register, 1,867 registers have no partner: the flat synthesis
  removed or merged registers over the units' borders (such as
  ``u_seq.fire_q`` and registers of ``u_gate`` and ``u_post``), and keeps some
  that the other does not. With the registers free, the search for a relation
  between them used its share of the budget and found none, in 1,249 s and
  again in 1,660 s.
- Closing the chain needs ``npa_chan`` proved and a netlist laid out from the
  synthesis with the units kept, whose registers the layout keeps, so that the
  routed netlist pairs with it register by register. That layout takes over
  an hour and was not run.
- ``make gls`` passes on the synthesized netlist of the current RTL (810,263
  cells, 538 macros) after 32,477 cycles, the count that ``make gls-rtl``
  gives on the RTL. Every control output, both stream ``tlast`` outputs
  included, is known from the end of reset on. The simulation took 38 minutes
  of wall time on the loaded machine, against about five alone.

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

TFM engine
----------

``make pnr BLOCK=tfm`` lays out the TFM engine with the same settings file,
constraints file, pass criteria and equivalence checks as the beamformer. The
default build is past 40,000 cells (about 780,000), so the engine is laid out
whole at a reduced size, and the units whose longest paths grow with ``NCH`` or
``NPIX_MAX`` are laid out alone at the default sizes. The list is
``syn/pnr/tfm_layouts.mk``, and results go to
``build/<config>/layout/<name>/`` of the default build.

============  ========================  ==============================================
Name          Top                       Parameters
============  ========================  ==============================================
top           ``npa_tfm_top``           NCH 16, CLK_PER_SAMPLE 2, ADC_W 14,
                                        ASCAN_DEPTH 512, NPIX_MAX 4096
dgen          ``npa_tfm_dgen``          NCH 64, ASCAN_DEPTH 2048
sum           ``npa_tfm_sum``           NCH 64
capture_lane  ``npa_tfm_capture_lane``  CLK_PER_SAMPLE 4, ADC_W 12, ASCAN_DEPTH 2048
accum         ``npa_tfm_accum``         NCH 64, NPIX_MAX 65536
out           ``npa_tfm_out``           NCH 64
============  ========================  ==============================================

- The reduced engine contains every unit, the reset synchronizer, the trigger
  synchronizer and every port path, at the smallest clock ratio.
- The delay generator fans its pair tables and bank taps out to ``NCH``
  lanes, the pixel sum adds ``NCH`` lanes in its adder trees and picks the
  transmit weight among ``NCH``, and the output's magnitude widens with the
  image width A, which grows with ``NCH``.
- The image memory has 48 macros at ``NPIX_MAX`` 65536, against three in the
  reduced engine, so its enables and data fan out furthest at the default.
- A capture lane is the same at every ``NCH``, and is laid out at the default
  clock ratio and depth, where its A-scan banks are largest.

Every x of the RTL must agree in every TFM proof (``PNR_X_OPEN`` is empty). The
reduced engine takes its clears from ``u_reset_sync`` and is proved in the two
steps described above, and the units in one.

Results of the TFM engine
~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below are of the RTL of this tree, measured by ``make pnr-check
BLOCK=tfm`` and ``make pnr-equiv BLOCK=tfm`` for each layout, with up to three
layouts at a time on 8 cores shared with other jobs. The five units ran on the
constraints that time their ``rst_ni``, at loads of 5 to 22. The row of
``top`` is from its own run, at loads of 25 to 60, in which ``rst_ni`` was a
false path as it is now.

============  ===========  ======  =====  ======  =========  =========  =========  =========
Layout        Cells        Macros  Open   Router  Setup, WC  Hold, WC   Setup, BC  Hold, BC
              (synthesis)          nets   DRC     (ps)       (ps)       (ps)       (ps)
============  ===========  ======  =====  ======  =========  =========  =========  =========
top           284,352      92      0      0       +331.8     +42.3      +1,299.6   +8.9
dgen          100,442      0       0      0       +143.1     +46.1      +1,166.7   +19.4
sum           125,060      0       0      0       +702.6     +42.7      +1,677.4   +18.7
capture_lane  9,318        2       0      0       +485.4     +57.7      +1,311.7   +21.5
accum         3,507        48      0      0       +193.7     +91.7      +1,054.5   +19.3
out           10,529       16      0      0       +344.4     +54.6      +1,252.2   +25.1
============  ===========  ======  =====  ======  =========  =========  =========  =========

Recovery and removal of the units, from the path group ``asynchronous``:

============  =============  ============  =============  ============
Layout        Recovery, WC   Removal, WC   Recovery, BC   Removal, BC
              (ps)           (ps)          (ps)           (ps)
============  =============  ============  =============  ============
dgen          +1,495.5       +188.8        +1,817.0       +102.1
sum           +1,937.9       +140.8        +2,032.0       +73.6
capture_lane  +1,993.7       +71.3         +2,054.1       +50.8
accum         +1,534.7       +360.3        +1,825.6       +171.0
out           +1,821.6       +140.9        +1,964.2       +84.5
============  =============  ============  =============  ============

- The reduced engine and each of the five units route every net with no
  router DRC violation, meet setup and hold at both corners and pass
  ``check_layout.py`` at the first attempt. The units also meet recovery and
  removal at both corners. No timing exception was added. Every port has its
  own minimum and maximum delay from ``layout.sdc``. The false paths are those
  of ``trig_i`` and of ``rst_ni`` in ``top``.
- Synthesis gives the same cell counts as with the false path from
  ``rst_ni``, except that ``out`` grows from 10,486 to 10,529 cells.
- The image memory unit is mostly macros. Its 48 macros and their halos set
  the die, so the layout holds 641,116 instances, nearly all of them fill and
  tap cells.
- The layouts of the units took 208 s (``capture_lane``), 219 s (``out``),
  295 s (``accum``), 722 s (``dgen``) and 936 s (``sum``) of wall time after
  synthesis.

The worst paths at WC, from the final report (``signoff_paths.rpt``):

============  ======  ============================================  ==========================================
Layout        Check   Start                                         End
============  ======  ============================================  ==========================================
top           setup   ``u_out.square_q[1][2]``                      ``u_out.radicand_q[47]``
top           hold    capture lane 1, ``inphase_tree_q[1][12]``     capture lane 1, ``inphase_tree_q[2][12]``
dgen          setup   ``proc_abort_i`` (input port)                 ``g_pipe[0].u_pipe.x_sq_q[31]``
dgen          hold    ``line_q[3][3]``                              ``line_q[4][3]``
sum           setup   ``tx_weight_q[2]``                            ``tx_prod_q_q[31]``
sum           hold    ``g_lane[8].u_lane.active_q[1]``              ``g_lane[8].u_lane.active_q[2]``
capture_lane  setup   ``trim_mul_valid_i`` (input port)             ``u_trim.dc_q[31]``
capture_lane  hold    ``rd_index_i`` (input port)                   address pin of an A-scan bank macro
accum         setup   ``in_i_i`` (input port)                       ``sum_i_q[3][27]``
accum         hold    ``held_i_q[1][3]``                            ``held_i_q[1][3]``
out           setup   ``out_shift_i`` (input port)                  ``rounded_q[27]``
out           hold    ``low_q[1][0]``                               ``square_q[1][0]``
============  ======  ============================================  ==========================================

- The receive-weight product no longer shows among the worst paths of
  ``sum``. Its latest path is the transmit weight product, with 702.6 ps to
  spare at WC.
- The worst recovery and removal paths of every unit start at ``rst_ni``.
- The abort no longer reaches the macro enables of ``accum`` (the unit's
  enables come from the read and write registers alone), and its latest path
  is the input pixel into the four-pixel sums.

Equivalence of the TFM layouts, each with every x of the RTL required to
agree:

============  =====================  ==========  =======
Layout        Verdict                Wall time   Memory
============  =====================  ==========  =======
dgen          EQUIVALENT (exit 0)    124 s       2.4 GB
sum           EQUIVALENT (exit 0)    121 s       3.0 GB
capture_lane  EQUIVALENT (exit 0)    51 s        0.6 GB
accum         EQUIVALENT (exit 0)    6 s         0.4 GB
out           EQUIVALENT (exit 0)    7 s         0.5 GB
top           EQUIVALENT (exit 0)    2,484 s     7.8 GB
============  =====================  ==========  =======

The macros of ``capture_lane``, ``accum`` and ``out`` are compared at their
pins. The units' rows are of their layouts with ``rst_ni`` timed, and the row
of ``top`` is from its own run.

For the reduced engine (``top``) the table gives the proof of ``sync_true.v``,
the routed netlist with its two reset-synchronizer flip-flops storing their
true value, against the RTL. The routed netlist itself is then proved equal to
that copy register by register (EQUIVALENT, 126 s, 1.8 GB), so the routed
netlist of every TFM layout is proved equal to its RTL. This run took the copy from
the routed netlist. The rules now take it from the synthesized netlist, as for
the beamformer's reduced block, and the TFM engine's proof has not been run
that way. The worst hold slack of ``top`` at BC (+8.9 ps)
ends at a data pin of an A-scan bank macro.

Gate-level test of the TFM engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gls BLOCK=tfm`` runs ``dv/tfm/gls/npa_tfm_gls_tb.sv`` on the netlist of
the reduced engine, synthesized as ``make synth`` does (283,644 cells), with
the ASAP7 cell models and the macro models and with specify blocks and timing
checks off, so every register starts at X. The C++ model is linked through
DPI-C and predicts every beat from the ADC words and the fire strobes that the
testbench sees. The test:

- asserts reset before the first clock edge and checks that ``fire_o``,
  ``trig_o``, ``irq_o``, the AXI4-Lite valid outputs and the stream ``tvalid``
  are low in reset,
- from the end of reset on, checks at every cycle that ``fire_o``, ``trig_o``,
  ``irq_o``, the AXI4-Lite ready and valid outputs and the stream ``tvalid``
  and ``tlast`` outputs are known,
- reads ID and PARAM0, programs a frame of two transmits (elements 3 and 8, a
  grid of 16 x 4, L 64, S 4) with distinct receive and transmit weights,
  commits, runs 200 strobes of random ADC words and arms one frame on the
  internal timer,
- stalls the stream from the second fire for 600 cycles and then makes it
  ready on about two cycles of three, and compares each of the 16 beats with
  the model,
- expects the frame-end interrupt, one frame, two shots, no overrun and no
  error bit.

The netlist passes in 4,282 cycles, and ``make gls-rtl BLOCK=tfm`` passes the
same test on the RTL. No control output is unknown after reset.
