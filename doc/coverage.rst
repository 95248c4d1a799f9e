Coverage
========

We measure line and branch coverage of the RTL with Verilator on the top-level
testbench. ``make coverage`` builds the testbench a second time with line and
user coverage counters, runs every test of ``TB_TESTS`` on its fixed seed,
merges the data of the tests that passed and writes a summary. The build takes
the parameters of the make call, as ``make test`` does. On 8 cores the run
takes about six minutes, of which the build is a minute and a half and the
longest test (``t_throughput``) about four.

With ``TB_VL_COVERAGE=1`` the Verilator half of ``make test`` takes its
results from these coverage runs instead of a build of its own, so that
``make test coverage TB_VL_COVERAGE=1`` builds and runs the testbench in
Verilator once. A test checks the same with or without the counters. CI runs
the default build this way.

The results are placed in ``build/<config>/coverage/``:

- ``summary.txt`` holds the figures per file, the exclusions in use, every
  cover property with its count and every point that was never reached.
- ``annotated/`` holds each source with the count of every point beside its
  line.
- ``run/`` holds the log and the data of each test, and ``merged.dat`` the
  merged data.

Counting
--------

Only the sources listed in ``rtl/npa.f`` are measured. The testbench, the
model and the DPI layer are left out. Verilator places two kinds of points in
procedural code, and we report them separately:

- A line point stands for a block of statements that run together, for each
  case item and for each arm of an if-else-if chain.
- A branch point stands for each arm of an ``if`` that has an ``else``, written
  or implied, and for each arm of a ``?:``.

Continuous assignments carry no point apart from their ``?:`` arms. Most of
the datapath is therefore checked by the bit-exact comparison with the model
rather than by these figures.

Verilator keeps one counter per parameterization of a module rather than one
per instance. We merge all counters of one source position, and a point counts
as reached when any instance reached it. Each ``NPA_COVER`` property counts once
in the same way, however many instances carry it.

The run fails when any of the following holds:

- a test fails (its data is dropped, and the other tests are still merged and
  summarized),
- line or branch coverage of the whole RTL is below 90%,
- a cover property was never reached,
- an exclusion matches no point, or a line of the exclusion file or of the
  coverage data cannot be read,
- a source changed after the coverage build started, which would shift the
  line numbers.

The cover points listed in the test plan are checked inside their own tests,
so they have been reached whenever every test passes.

Exclusions
----------

``dv/coverage/exclusions.txt`` gives every exclusion with its reason. An entry
names its files and a pattern of source text rather than a line number, so it
follows the code through edits. A line entry drops the points that start on a
matching line. A region entry drops every point from a matching ```ifndef`` or
``function`` line to its ```else``, ```endif`` or ``endfunction``. The default
build excludes 64 points:

================================================================= ======
Group                                                             Points
================================================================= ======
checkers and models under ```ifndef SYNTHESIS``                       20
macro shape functions of the RAM wrappers, adder tree level count     30
flush arms of the FIFO, whose instances all tie ``flush_i`` low        5
build constants (``WindowStage`` loop, ``NBEAM == 1``)                 3
default arms of states that use every code of their width              2
saturation of the 32-bit strobe gap and the 16-bit LOST count          4
================================================================= ======

Measured figures
----------------

The figures were measured on the default build (``NCH=64 NBEAM=4
CLK_PER_SAMPLE=4 ADC_W=12 DLY_DEPTH=1024 NLAW=256``) with all 52 tests of
``TB_TESTS`` passing and merged, after the transmit shot rows, the arm wait
after an aborted shot and the TRUNC bit kept by the gates. Both totals are
above the 90% bar (662 of 667 lines, 710 of 714 branches), and 58 of the 59
cover properties were reached. ``row_lost_c`` of ``npa_tx`` is not, because a
transmit row is replaced only when strobes come early, and it is listed as a
known issue. Five line points and four branch points were never reached: the
negative saturation of the FIR output and of the RF output after TCG, the
branch of the reciprocal table check in the aperture gain (a constant
function, which never fails), the clamp of a beam index at or above ``NBEAM``
in ``npa_dgen`` and ``npa_dgen_lane`` (no beam index reaches it at NBEAM 4,
and it keeps reads in range at other builds), the counter of fires closer
than the shortest spacing in the assertion logic of ``npa_tx`` (lines 174 and
176, for the same reason as ``row_lost_c``), and the line points of the two
empty-sweep disarms of the sequencer (``npa_seq.sv`` lines 289 and 301).
Verilator reports both arms of those two branches taken but their line points
not; we did not find out why.
``t_swap_empty`` checks the disarm at the ports.

=========================== ================= =================
File                        Lines             Branches
=========================== ================= =================
``lib/npa_ram_1r1w.sv``     4/4 (100%)        4/4 (100%)
``lib/npa_ram_1rw.sv``      4/4 (100%)        4/4 (100%)
``lib/npa_fifo.sv``         10/10 (100%)      32/32 (100%)
``lib/npa_sync.sv``         3/3 (100%)        2/2 (100%)
``lib/npa_reset_sync.sv``   1/1 (100%)        2/2 (100%)
``npa_regs_axi.sv``         8/8 (100%)        24/24 (100%)
``npa_lawmem.sv``           23/23 (100%)      40/40 (100%)
``npa_regs_shadow.sv``      42/42 (100%)      10/10 (100%)
``npa_regs_events.sv``      14/14 (100%)      10/10 (100%)
``npa_regs.sv``             61/61 (100%)      26/26 (100%)
``npa_seq_trig.sv``         11/11 (100%)      8/8 (100%)
``npa_seq_fetch.sv``        7/7 (100%)        8/8 (100%)
``npa_seq_slot.sv``         7/7 (100%)        10/10 (100%)
``npa_seq.sv``              36/38 (94.7%)     54/54 (100%)
``npa_tx.sv``               25/26 (96.2%)     21/22 (95.5%)
``npa_chan_trim.sv``        11/11 (100%)      12/12 (100%)
``npa_chan_lane.sv``        9/9 (100%)        14/14 (100%)
``npa_chan.sv``             19/19 (100%)      18/18 (100%)
``npa_dgen_lane.sv``        30/30 (100%)      29/30 (96.7%)
``npa_dgen.sv``             46/46 (100%)      49/50 (98.0%)
``npa_sum_lane.sv``         8/8 (100%)        none
``npa_adder_tree.sv``       3/3 (100%)        none
``npa_sum.sv``              22/22 (100%)      6/6 (100%)
``npa_post_fir.sv``         27/28 (96.4%)     18/18 (100%)
``npa_post_hilbert.sv``     32/32 (100%)      22/22 (100%)
``npa_isqrt.sv``            5/5 (100%)        8/8 (100%)
``npa_post_tcg.sv``         31/32 (96.9%)     38/38 (100%)
``npa_post_out.sv``         32/32 (100%)      74/74 (100%)
``npa_post_norm.sv``        28/28 (100%)      25/26 (96.2%)
``npa_post.sv``             12/12 (100%)      24/24 (100%)
``npa_gate_div.sv``         6/6 (100%)        8/8 (100%)
``npa_gate_unit.sv``        29/29 (100%)      60/60 (100%)
``npa_gate_format.sv``      34/34 (100%)      42/42 (100%)
``npa_gate.sv``             10/10 (100%)      8/8 (100%)
``npa_top.sv``              12/12 (100%)      none
**Total**                   662/667 (99.3%)   710/714 (99.4%)
=========================== ================= =================

The package files carry no points.

Seven of the reached points were reached only in ``t_random_init``, where the
logic evaluates a random start state before reset, and count for little. They
are the default arms of the sequencer and AXI states, the positive saturation
of the FIR and of the RF output after TCG, the envelope clip before TCG, the
far side of the taper edge in ``npa_dgen_lane`` and a ``taper_log2`` of 6 or
more in ``npa_dgen``. These figures are from the run with every test of the
suite, the corner tests included.

Holes
-----

The points below were never reached in the first full run, and the last
column gives the stimulus that would reach them. The corner tests added since
reach some of them. The summary that ``make coverage`` writes lists the points
still missed.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - File
     - Point
     - Stimulus
   * - ``npa_dgen.sv``
     - ``st1_half`` below ``half_max``
     - a receive law whose aperture starts below its maximum and grows with
       depth
   * - ``npa_dgen_lane.sv``
     - partial and full taper cut (``taper_edge_c``)
     - the same law with the taper enabled, so that elements lie inside and
       beyond the tapered edge
   * - ``npa_gate.sv``
     - ``amp16`` clip to all ones
     - an envelope peak within 32 LSB of full scale inside a gate
   * - ``npa_post_fir.sv``
     - negative saturation
     - programmed FIR coefficients with gain above one and a negative
       full-scale echo
   * - ``npa_post_tcg.sv``
     - gain above its maximum (``tcg_saturate_high_c``)
     - a TCG slope that carries the gain past its maximum
   * - ``npa_post_tcg.sv``
     - envelope clip and RF negative clip after TCG
     - a high TCG gain on a strong echo, once with envelope output and once
       with RF output
   * - ``npa_seq.sv``
     - armed sweep stopped by an empty table
     - a swap to a sweep table with ``SEQ_LEN`` of zero while the block is
       armed
   * - ``npa_seq.sv``
     - ``CMD.DISARM`` in the hold state
     - a trigger held by a commit, then a disarm before the commit applies

The other cover properties that were never reached need these stimuli:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover property
     - Stimulus
   * - ``knot_adjacent_c``, ``knot_last_c``
     - receive laws whose depth knots fall inside the record up to knot 7,
       with two beams crossing knots in adjacent slots
   * - ``c_full_quot``
     - none as written, because in the step that the property samples the top
       quotient bit still holds the zero loaded at the start
   * - ``swap_waits_access_c``
     - a law memory access in progress when a pending swap reaches the sweep
       boundary
   * - ``counter_clear_and_inc_c``
     - a clearing write to a counter in the cycle in which it counts
   * - ``write_then_read_c``
     - an AXI write address taken without its data while a read address
       waits
   * - ``early_strobe_c``
     - a strobe too soon during a shot

TFM engine
----------

``make coverage BLOCK=tfm`` measures the TFM engine in the same way on its own
top-level testbench (``dv/tfm/tb/``). ``dv/coverage/tfm_coverage.mk`` hands the
testbench's source lists to the rule above and points it at
``dv/coverage/tfm_exclusions.txt``. The measured files are those of
``rtl/npa_tfm.f``, that is ``rtl/tfm/`` and the shared modules the engine uses
(RAM and FIFO wrappers, synchronizers, the channel trim, the square root and
the adder tree). Every test of the testbench runs except ``t_tfm_throughput``,
whose full-size shots of 65,536 pixels the coverage counters slow past the time
limit. Every line it reaches is reached by the small grids of the other tests.

On the default build (``NCH=64 CLK_PER_SAMPLE=4 ADC_W=12 ASCAN_DEPTH=2048
NPIX_MAX=65536``) all 26 tests passed and were merged, with the proof
checkers of ``formal/tfm/sva.f`` bound. The run took about eight
minutes with ``-j2`` on a shared machine, of which most is the build.

=================================== ================= =================
File                                Lines             Branches
=================================== ================= =================
``lib/npa_ram_1r1w.sv``             4/4 (100%)        4/4 (100%)
``lib/npa_ram_1rw.sv``              4/4 (100%)        4/4 (100%)
``lib/npa_fifo.sv``                 7/7 (100%)        22/22 (100%)
``lib/npa_sync.sv``                 3/3 (100%)        2/2 (100%)
``lib/npa_reset_sync.sv``           1/1 (100%)        2/2 (100%)
``npa_chan_trim.sv``                11/11 (100%)      12/12 (100%)
``npa_isqrt.sv``                    5/5 (100%)        8/8 (100%)
``npa_adder_tree.sv``               3/3 (100%)        none
``lib/npa_axil_slave.sv``           7/8 (87.5%)       21/22 (95.5%)
``tfm/npa_tfm_regs_table.sv``       6/6 (100%)        6/6 (100%)
``tfm/npa_tfm_regs_events.sv``      9/9 (100%)        10/10 (100%)
``tfm/npa_tfm_regs.sv``             36/36 (100%)      45/46 (97.8%)
``tfm/npa_tfm_seq.sv``              34/36 (94.4%)     36/36 (100%)
``tfm/npa_tfm_capture_lane.sv``     28/28 (100%)      40/40 (100%)
``tfm/npa_tfm_capture.sv``          37/37 (100%)      38/38 (100%)
``tfm/npa_tfm_dgen_mul.sv``         8/8 (100%)        4/4 (100%)
``tfm/npa_tfm_dgen_pipe.sv``        14/14 (100%)      14/14 (100%)
``tfm/npa_tfm_dgen.sv``             54/54 (100%)      39/40 (97.5%)
``tfm/npa_tfm_sum_lane.sv``         14/14 (100%)      2/2 (100%)
``tfm/npa_tfm_sum.sv``              10/10 (100%)      4/4 (100%)
``tfm/npa_tfm_accum.sv``            26/26 (100%)      26/26 (100%)
``tfm/npa_tfm_out.sv``              29/29 (100%)      32/32 (100%)
**Total**                           350/353 (99.2%)   371/374 (99.2%)
=================================== ================= =================

The exclusions remove 45 points: the checkers under ```ifndef SYNTHESIS``
(10), the macro shape functions of the RAM wrappers and the level count of the
adder tree (30), the function that forms the reset table of the Hilbert
coefficients at elaboration (2) and the flush arms of the FIFO (3).

Six points were never reached, in the run with ``t_tfm_abort_last_beat``,
which reaches the abort at a frame's last beat. The default arms of the slave state and the
shot phase need a code that no state uses. The others need these stimuli:

- ``npa_axil_slave.sv`` line 127, a response held for a cycle by a low
  BREADY or RREADY;
- ``npa_tfm_regs.sv`` line 510, a write to an overrange register;
- ``npa_tfm_seq.sv`` line 219, a frame found empty in setup;
- ``npa_tfm_dgen.sv`` line 199, a grid whose first lattice position is right of
  element 0 (``X_OFF`` of at least m (NCH - 1) dx).

All 18 cover properties were reached in the run of the CI step with the tests
of the cycle model added (``.ci/run`` on a clone of this tree, 115 s on 6
cores): 350 of 353 lines (99.2%) and 371 of 374 branches (99.2%), with the same
six points unreached. ``t_tfm_clear_on_event`` reaches ``clear_meets_event_c``
(a clearing write to ``ERR`` in the cycle of an event of the same bit). The
per-file table above is of the run before those tests.

Coded transmit beamformer
-------------------------

``make coverage BLOCK=txc`` measures the transmit block in the same way on its
own top-level testbench (``dv/txc/tb/``). ``dv/coverage/txc_coverage.mk``
hands the testbench's source lists to the rule above and points it at
``dv/coverage/txc_exclusions.txt``. The measured files are those of
``rtl/npa_txc.f``. Every test of the testbench runs except
``t_txc_throughput``, whose full-length sweep the coverage counters slow past
the time limit. The channel unit testbench (``dv/txc/unit/chan``) is built a
second time with the counters at the build's ``DAC_W`` and ``WAVE_DEPTH`` and
its data join the merge as one more run, because it drives weights, phases and
lengths that the top-level tests reach only in part.

The target also checks the cover points of the test plan
(``doc/txc_test_plan.rst``). Each point must appear on a ``cover`` line of at
least one passing test, and a point that never does fails the run.

We measure at ``NCH=16 NLAW=32 WAVE_DEPTH=256 NWAVE=2 CLK_PER_SAMPLE=2``
(``DAC_W`` 12), the build of the mutant runs, because the default build of 64
elements makes the instrumented model several times larger and slower to
compile while it adds no logic that the small build lacks. The proof checkers of
``formal/txc/sva.f`` are bound.

With the merged testbench all 37 top-level runs and the unit run passed and were
merged. ``make coverage BLOCK=txc NCH=16 NLAW=32 WAVE_DEPTH=256 NWAVE=2
CLK_PER_SAMPLE=2 -j2`` took 2 min 40 s under ``taskset -c 2-3``, with the
top-level model built again and the unit model already built. The first run,
with both builds, took about 10 min on a machine at a load of about 46.

=================================== ================= =================
File                                Lines             Branches
=================================== ================= =================
``lib/npa_ram_1r1w.sv``             4/4 (100%)        4/4 (100%)
``lib/npa_ram_1rw.sv``              4/4 (100%)        4/4 (100%)
``lib/npa_sync.sv``                 3/3 (100%)        2/2 (100%)
``lib/npa_reset_sync.sv``           1/1 (100%)        2/2 (100%)
``lib/npa_axil_slave.sv``           8/8 (100%)        22/22 (100%)
``txc/npa_txc_regs_events.sv``      5/5 (100%)        6/6 (100%)
``txc/npa_txc_regs_mem.sv``         15/16 (93.8%)     55/58 (94.8%)
``txc/npa_txc_regs.sv``             37/37 (100%)      46/46 (100%)
``txc/npa_txc_seq.sv``              24/24 (100%)      68/68 (100%)
``txc/npa_txc_lawmem.sv``           3/3 (100%)        8/8 (100%)
``txc/npa_txc_fetch.sv``            13/13 (100%)      16/16 (100%)
``txc/npa_txc_interp.sv``           24/24 (100%)      8/8 (100%)
``txc/npa_txc_chan.sv``             19/19 (100%)      30/30 (100%)
``txc/npa_txc_top.sv``              4/4 (100%)        8/8 (100%)
**Total**                           164/165 (99.4%)   279/282 (98.9%)
=================================== ================= =================

The exclusions in ``dv/coverage/txc_exclusions.txt`` remove 31 points: the
checkers under ```ifndef SYNTHESIS`` (2) and the macro shape functions of the
RAM wrappers (29).

The four points never reached belong to one case: a waveform row write that
must wait because an element is still busy while the block is disarmed and
idle. The write is then held and placed when the port is free. Its cover
property ``wave_write_waits_c`` is the one of nine that no test reaches, and it
is listed in ``dv/known_issues.tsv``. We have not yet found a sequence at the
ports that leaves an element busy once the block reports itself idle, so the
case may be unreachable from the ports.

All 21 cover points of the test plan were reached.
