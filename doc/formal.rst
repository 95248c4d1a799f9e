Formal proofs
=============

We prove a small set of properties with SymbiYosys at small sizes: ordering
and loss in the FIFOs, pairing and ordering on the register port, held beats on
both streams, the timing of the first shot after an arm, the record framing
and descriptor queue of the echo processing, and the descriptor queue of the
gates. These are the
properties that random simulation breaks least often by chance, because they
fail only when a full FIFO, a stall or a request meets another one in a
particular cycle.

Every property is written twice from one checker module in ``formal/``. With
``FORMAL`` defined the checker holds immediate assertions, which is the form
that the proofs read. Otherwise it holds the same properties as concurrent
assertions with the ``NPA_ASSERT`` macros, and the testbench binds it into the
design. A checker sees only ports: the FIFO checker those of ``npa_fifo``, the
record checker those of ``npa_post``, the gate queue checker those of
``npa_gate``, and the others those of ``npa_top``. The gate queue checker also
reads the queue's own handshake and the result buffers, because the results
take their descriptor there. The tracking state (word counts, the marked word,
open transactions, the shot phase) is shared by both forms, so the proof and the
simulation check the same thing.

Running
-------

``make formal`` runs every proof as one SymbiYosys task, in parallel under
``make -j``, and prints one line per proof and a closing
``formal: N passed, M failed``. A proof passes only when SymbiYosys exits with
0, so a failed property, an error, a time-out and an undecided proof all fail.
The time-out is 900 s inside SymbiYosys and ``FORMAL_LIMIT`` (1,200 s) around
it, so that a loaded or smaller machine is slower but does not fail. The work
folders and logs are under ``build/<config>/formal``. With ``-j8`` on 8 idle
cores the run without the ``npa_post`` proofs took 3 min 46 s. The top-level
proofs spend about 80 s of that each on building their model. The times in the
table are those that the run prints, the solver time of each task. On 8 cores
shared with other jobs (load 35 to 50) the whole run took 12 to 15 minutes, and
a task can then reach the 900 s limit. With the ``npa_gate`` proofs added, the
whole run took 11 min 14 s with ``-j8`` at a load of 15 to 40.

=============================== ================================================ ================== =====
Proof                           Unit and size                                    Kind               Time
=============================== ================================================ ================== =====
``npa_fifo-flop2``              ``npa_fifo``, flops, depth 2, width 4            full proof (PDR)   1 s
``npa_fifo-flop3``              ``npa_fifo``, flops, depth 3, width 4            full proof (PDR)   1 s
``npa_fifo-ram4``               ``npa_fifo``, RAM, depth 4, width 4              full proof (PDR)   1 s
``npa_fifo-ram5``               ``npa_fifo``, RAM, depth 5, width 4              full proof (PDR)   3 s
``npa_top-axil``                ``npa_top``, register port                       bounded, depth 40  150 s
``npa_top-stream``              ``npa_top``, both streams                        bounded, depth 40  135 s
``npa_top-stream_reach``        ``npa_top``, a record beat with TLAST            reached            85 s
``npa_top-shot``                ``npa_top``, first shot after an arm             bounded, depth 128 220 s
``npa_top-shot_reach``          ``npa_top``, the fire pulse                      reached            160 s
``npa_post-beam1_frame``        ``npa_post``, ``NBEAM`` 1, framing               bounded, depth 36  176 s
``npa_post-beam1_account``      ``npa_post``, ``NBEAM`` 1, accounting            bounded, depth 32  263 s
``npa_post-beam2_frame``        ``npa_post``, ``NBEAM`` 2, framing               bounded, depth 32  122 s
``npa_post-beam2_account``      ``npa_post``, ``NBEAM`` 2, accounting            bounded, depth 28  44 s
``npa_post-beam1_reach``        ``npa_post``, a whole closing beat               reached            4 s
``npa_post-beam1_trunc``        ``npa_post``, a truncated closing beat           reached            6 s
``npa_post-beam1_lost``         ``npa_post``, a lost record reported             reached            5 s
``npa_gate-beam1``              ``npa_gate``, ``NBEAM`` 1, queue                 full proof (PDR)   11 s
``npa_gate-beam2``              ``npa_gate``, ``NBEAM`` 2, queue                 full proof (PDR)   28 s
``npa_gate-beam1_reach``        ``npa_gate``, a popped descriptor                reached            1 s
``npa_gate-beam2_reach``        ``npa_gate``, the same at ``NBEAM`` 2            reached            1 s
``npa_gate-beam1_abort``        ``npa_gate``, a record closed by abort           reached            1 s
``npa_post_commit-beam1``       ``npa_post``, ``NBEAM`` 1, TCG framing           bounded, depth 64  77 s
``npa_post_commit-beam2``       ``npa_post``, ``NBEAM`` 2, TCG framing           bounded, depth 64  230 s
``npa_post_commit-beam1_reach`` ``npa_post``, a commit and the next record start reached            16 s
=============================== ================================================ ================== =====

The ``reach`` tasks, and ``trunc`` and ``lost``, assert that their event never
happens and expect a counterexample. They show that the bounded proofs reach a
delivered record beat (at step 6), a fire pulse (at step 100), and a closing
beat of the marked record that is whole (at step 24) or truncated (at step 29),
or the marked record counted as lost in a later closing beat (at step 22). So
the stream, shot and framing properties are not met only because nothing
happened. The ``npa_gate`` reach tasks run to depth 24 and find the results of
the marked shot compared after its last end item popped its descriptor (at
step 8, and at step 9 with ``NBEAM`` = 2), and a result closed by an abort
marker (at step 5).

Top-level model
~~~~~~~~~~~~~~~

The top-level proofs run at ``NCH`` = 16, ``NBEAM`` = 1, ``CLK_PER_SAMPLE`` = 2,
``ADC_W`` = 10, ``DLY_DEPTH`` = 256 and ``NLAW`` = 32. The register file, the
law memory control, the sequencer, the unit shells and every FIFO are kept. The
datapath leaves (channel lanes, delay generator lanes, interpolator lanes and
adder tree, FIR, Hilbert FIR, TCG, square root, gate units and dividers), the
transmit unit and the RAM macros are replaced by free outputs. A proof over
this model therefore holds for any sample data and any RAM contents.

The environment is kept small:

- reset is asserted in the first cycle, and in ``npa_top-axil`` and
  ``npa_top-stream`` again at any time, so resets in mid-transfer are covered;
- the AXI4-Lite master of ``npa_top-axil`` and ``npa_top-stream`` is free but
  keeps each valid high with a stable payload until it is taken, and drives no
  valid in reset;
- the shot proofs drive the register port from a fixed script (``CTRL`` with
  ``TRIG_EXT`` and ``TRIG_OUT_EN``, entry 0 of table 0 on law 0, ``SWEEP_NEXT``
  with bank A and one entry, ``CMD.SWAP`` polled through ``STATUS`` until it has
  applied, then ``CMD.ARM``), and ADC strobes come at any time but at least
  ``CLK_PER_SAMPLE`` cycles apart;
- ``trig_i`` and both ``tready`` inputs are free.

Echo processing model
~~~~~~~~~~~~~~~~~~~~~

The ``npa_post`` proofs run the unit at ``CLK_PER_SAMPLE`` = 2 (R = 95) with
``NBEAM`` = 1 and 2, fed by a free source of slots and descriptors in
``formal/npa_post_formal.sv``. The output stage, the record stream FIFO, the
magnitude stages and the TCG control are the RTL. We cut away the following:

- The output FIFO holds 2 beats instead of 2,048. ``OutFifoDepth`` is a package
  constant and no parameter of the unit, so the proof reads a copy of
  ``npa_pkg`` with that one number changed. The FIFO itself is proved at depths
  2 to 5 by the ``npa_fifo`` proofs, and a full FIFO is then two beats away.
- The aperture-gain stage, the FIR, the Hilbert FIR and the square root are
  replaced by stand-ins in ``formal/npa_post_stubs.sv`` that delay valid and tag
  by one cycle and leave the data free. In the RTL each of them passes valid
  and tag through a fixed shift register with no stall, so the stand-ins change
  only when a slot reaches the output stage. This shortens the path from input
  to stream by about 45 cycles, to about 15.
- The TCG data outputs (gained and ungained envelope, output sample and its
  decimation key) are free, so the proofs hold for any sample data.

The source follows the slot issue of the sequencer:

- a descriptor is pushed only while the unit holds fewer than two, counted out
  at the items that leave toward the gates, and one descriptor is marked;
- shots issue in the order of their descriptors, as groups of one slot of every
  beam in consecutive cycles, with groups at least ``CLK_PER_SAMPLE`` cycles
  apart;
- a record runs from n = -R to n = L + R - 1. Ahead of slot n = R - 1, whose
  output is record sample 0, the source may skip slots, which covers the leading
  roll at little depth. From there on every slot is issued;
- L is 1 to 6 and D is 1 to 16, held for the whole run;
- an abort marker may come between groups while a descriptor is held, also
  before the first slot of its shot, and a sweep-end marker between shots;
- the ``tready`` input is free, and reset is asserted in the first cycle and
  again at any time.

Gate unit model
~~~~~~~~~~~~~~~

The ``npa_gate`` proofs run the whole unit at ``CLK_PER_SAMPLE`` = 2 with
``NBEAM`` = 1 and 2, fed by a free source of descriptors and envelope items in
``formal/npa_gate_formal.sv``. Nothing in the unit is replaced by a stand-in.
The solver keeps only the logic that the properties read: the input register,
the descriptor queue, the record control of every gate engine (open, complete
and the index of the last sample) and the header of its result buffer. The gate
measurements, the dividers, the result order FIFO, the formatter and the gate
FIFO read the queue's head but never drive it, so they drop out of the model
without a change to the queue. The gate FIFO holds 16 beats in the package copy
that the proof reads (``GateFifoDepth``), so that it stays in flops and needs no
RAM macro.

The source follows what the sequencer and the echo processing deliver at the
unit's ports:

- a descriptor is pushed only while fewer than two entries are taken, and an
  entry is free again two cycles after the item that pops it has arrived.
  One descriptor is marked. Its fields are passed on bit by bit, so one free bit
  of every LAW and of ENTRY is enough to tell it from the others, and
  SWEEP_LAST and the gate settings are free;
- shots follow their descriptors in order, and the first item of a shot comes
  at least one cycle after its descriptor was pushed;
- a shot is a start group (n = -R, ``first``), one group for each record sample
  n = 0 to L - 1 and an end group (n = L + R - 1, ``last``). These are the
  items that the echo processing forwards, because it drops the roll slots. A
  group is one item of every beam in consecutive cycles, and groups start at
  least ``CLK_PER_SAMPLE`` cycles apart;
- L is 1 to 16, and it and the fit span are held for the whole run;
- an abort marker may come between groups while a shot is pending and its end
  group has not begun, also before its start group. A sweep-end marker may come
  between groups while no shot has begun;
- the envelope data and the ``tready`` input are free, and reset is asserted in
  the first cycle and again at any time.

Properties
----------

Each name is the label of the immediate assertion in the proof and of the
concurrent assertion in simulation.

FIFO (``npa_fifo_check``)
~~~~~~~~~~~~~~~~~~~~~~~~~

The checker follows one marked word from its push to its pop and counts the
words held. In the proofs the solver chooses the marked word, so the order
property covers every word. In simulation the next pushed word is marked as soon
as the last one has left.

==================== =================================================================
Property             Statement
==================== =================================================================
``fifo_order``       the marked word leaves with its own data after exactly the words
                     pushed before it, so nothing is lost, duplicated or reordered
``fifo_no_invent``   ``out_valid_o`` is never high while no word is held
``fifo_count``       ``count_o`` equals the words held, never above ``DEPTH``
``fifo_accept``      ``in_ready_o`` is high exactly when fewer than ``DEPTH`` words
                     are held (outside a flush cycle)
``fifo_progress``    ``out_valid_o`` is high whenever a word is held
``fifo_marked``      the tracking state is consistent (an aid to the full proof)
==================== =================================================================

Register port (``npa_axil_check``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================= ==============================================================
Property                Statement
======================= ==============================================================
``axil_b_requested``    a write response only follows a write whose AW and W were
                        both taken, so every write gets exactly one response
``axil_r_requested``    the same for reads
``axil_single``         at most one transaction is taken and unanswered, and AW or W
                        is never taken twice for one write
``axil_write_first``    when a whole write and a read wait together at an idle
                        slave, the read response does not come before the write
                        response
``axil_b_latency``      a taken write is answered within 32 cycles
``axil_r_latency``      a taken read is answered within 32 cycles
``axil_b_stable``       BVALID and BRESP hold until BREADY
``axil_r_stable``       RVALID, RDATA and RRESP hold until RREADY
``axil_reset_quiet``    no ready is high in reset and for the two rising edges of
                        the reset synchronizer
``axil_reset_read``     in the first cycle after the internal reset a read offered
                        alone is taken
``axil_reset_write``    in that cycle a write offered alone, AW and W together, is
                        taken
======================= ==============================================================

Streams (``npa_axis_check``, bound to both streams)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================== =================================================================
Property             Statement
==================== =================================================================
``axis_hold``        a beat not taken stays valid with the same TDATA, TUSER and TLAST
``axis_reset_quiet`` TVALID is low in reset and for the two synchronizer edges
==================== =================================================================

First shot (``npa_shot_check``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checker reads ``CTRL``, ``CMD`` and ``STATUS`` traffic on the register port
and follows the first arm after reset, when the sequencer is known to be idle.
It follows the shot only if ``TRIG_EXT`` and ``TRIG_OUT_EN`` are set, no swap or
commit is pending, and no trigger edge falls between the first handshake of the
arm write and its response. With the edge in cycle c the trigger is accepted in
cycle t = c + 3, and the fire strobe is the first strobe in a cycle
t_F >= t + T_SETUP + 1.

==================== =================================================================
Property             Statement
==================== =================================================================
``shot_on_time``     ``trig_o`` stays low from reset until t_F + T_TX and in the cycle
                     after the pulse, and does not rise later without a new edge
``shot_width``       once high, ``trig_o`` stays high for 16 cycles
``shot_fires``       ``trig_o`` is high in cycle t_F + T_TX (proof only, because the
                     script makes the entry valid; in simulation an entry may be
                     skipped)
==================== =================================================================

Record framing (``npa_rec_check``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checker counts, per beam, the records that entered the unit (a slot with
``first``) and the records accounted at the stream, each by its own closing
beat or by the LOST field of the next closing beat of its beam. It also follows
one marked shot from its descriptor push. The record of that shot on the marked
beam is the marked record. At its entry the checker notes how many records of
the beam are still unaccounted, and so knows which later closing beat of the
beam is its own, or that it was counted as lost. In the proofs the solver
chooses the shot and the beam. In simulation the next descriptor is marked once
the last marked record has been accounted, on beam ENTRY mod ``NBEAM``.

======================= ==============================================================
Property                Statement
======================= ==============================================================
``desc_no_overflow``    a descriptor is pushed only while fewer than two are held
``desc_no_underflow``   the queue is popped only while a descriptor is held, at the
                        input and at the items toward the gates
``desc_slot_owner``     a data slot comes only while its shot's descriptor is held
``desc_marker_shape``   an abort or sweep-end marker has neither ``first`` nor
                        ``last`` set
``rec_beam``            the BEAM of every beat is below ``NBEAM``
``rec_start_once``      START is set exactly on the first beat of a beam after its
                        previous closing beat, so a beam never has two starts
                        without a closing beat between them
``rec_one_law``         every beat of a record carries the LAW of its first beat
``rec_flags``           ``tuser`` TRUNC is clear on data beats and equals TRUNC or
                        ABORT of ``tdata`` on closing beats, and the zero fields
                        are zero
``rec_count_beats``     a closing beat follows exactly ceil(COUNT / 4) data beats
``rec_no_invent``       a closing beat and its LOST count never account more
                        records of the beam than have entered
``rec_lost_counted``    the LOST fields delivered never add up to more than the
                        ``ev_lost`` pulses
``rec_trunc_counted``   the same for TRUNC closing beats and ``ev_trunc``
``rec_mark_order``      the closing beat and the data beats of the marked record
                        carry LAW and ENTRY of the marked descriptor, so the
                        descriptor used is the oldest one held
``rec_mark_ended``      the closing beat of the marked record comes only after
                        its last slot or the abort marker of its shot
``rec_mark_abort``      ABORT is set exactly when an abort marker ended the record
``rec_mark_flags``      OVR and CLAMP come from the last slot, and are clear when
                        the record was aborted
``rec_mark_whole``      a closing beat without TRUNC or ABORT has COUNT =
                        ceil(L / D)
``rec_mark_progress``   the marked record is accounted within ``PROGRESS_LAT``
                        cycles of ``tready`` after it ended, unless a lost record
                        is still waiting to be reported
``env_pop_once``        every end item of the last beam and every abort marker
                        toward the gates follows a queue pop at the input, so the
                        gates pop once per descriptor
``env_pop_latency``     and it comes within ``ENV_LAT`` cycles, as does every
                        sweep-end marker
``env_end_forward``     a sweep-end marker toward the gates follows one at the
                        input
======================= ==============================================================

The proofs hold these properties in two tasks per size, because one task with
all of them took several times longer than both together. The framing task has
the ``desc_`` and ``env_`` properties and ``rec_beam`` to ``rec_count_beats``,
and the accounting task the others.

Together these say that every record that enters leaves exactly once: whole
(START on its first beat, all its data beats, a closing beat with TRUNC clear),
truncated with its closing beat, or counted as lost, and never twice.
``PROGRESS_LAT`` is 24 and ``ENV_LAT`` 20 in the proofs, where the stand-ins
shorten the path. In simulation they are 4,096 and 255.

The descriptor queue of ``npa_post`` is covered by these properties as follows.
``desc_no_overflow`` and ``desc_no_underflow`` state the contract at the ports.
A slip of the queue itself, such as a lost, extra or late pop or a head read
from the wrong entry, gives the marked record the LAW and ENTRY of another
descriptor and fails ``rec_mark_order``. ``env_pop_once`` and
``env_pop_latency`` give exactly one pop item toward the gates for every pop at
the input, ``rec_mark_abort`` covers the abort marker, and ``env_end_forward``
the sweep-end marker. We checked this on copies of ``npa_post_out`` with four
one-line faults: a pop also on the sweep-end marker, no pop on the abort marker,
a pop on the last slot of every beam (``NBEAM`` = 2), and the head read from the
newest entry. The accounting task failed on ``rec_mark_order`` for each within
its own depth, in 15 to 60 s. The same four faults in ``npa_gate``, and a queue
of depth 1, failed the ``npa_gate`` proofs on ``gate_queue_pop_once``,
``gate_queue_order`` and ``gate_queue_accept``.

Gate queue (``npa_gate_queue_check``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gate unit keeps its descriptors in an ``npa_fifo`` of depth 2 and pops it
one cycle after the end item of the last beam or an abort marker arrives. A
record's result takes LAW and ENTRY from the head of the queue when the record
closes, and is in the result buffer two cycles after the closing item arrived.
The checker follows one marked shot from its descriptor push, as the record
checker does, and compares the result of every record that the shot closes. In
the proofs the solver chooses the shot. In simulation the next descriptor is
marked once the results of the last marked shot have been compared.

=========================== ==========================================================
Property                    Statement
=========================== ==========================================================
``gate_queue_no_overflow``  a descriptor is pushed only while fewer than two entries
                            are taken, counting an entry free two cycles after the
                            item that pops it arrives
``gate_queue_no_underflow`` an end item of the last beam or an abort marker arrives
                            only while a descriptor is held
``gate_queue_owner``        a record item arrives only while a descriptor is held
``gate_queue_marker``       a sweep-end marker arrives only while no record is open
``gate_queue_accept``       the queue takes every push
``gate_queue_pop_once``     the queue pops exactly in the cycle after an end item of
                            the last beam or an abort marker arrives, and never
                            otherwise, so once per shot and never on a sweep-end
                            marker
``gate_queue_order``        every result of the marked shot carries LAW and ENTRY of
                            the marked descriptor, so the descriptor used is the
                            oldest one held
``gate_queue_abort``        such a result has ABORT set exactly when an abort marker
                            closed its record
=========================== ==========================================================

The first four are the contract that the sequencer and the echo processing keep
at the unit's ports. In the proofs the source keeps them by construction, and
the simulation checks them against the real neighbours. The last four are
proved of the unit.

Readings of the specification
-----------------------------

The specification leaves a few points open that the checkers need. We chose:

- a word offered to a FIFO in a flush cycle is discarded with the rest;
- a register response comes within 32 cycles of the request. The specification
  sets no latency, so this is a hang check. The slowest response we have seen,
  a law memory read while a swap applies, took 17 cycles;
- a command takes effect no later than the response of its write;
- the register slave takes a lone read, or a write with AW and W together, in
  the first cycle after the internal reset;
- a record enters ``npa_post`` with its slot that has ``first`` set, and a
  record lost at the output stage is counted by ``ev_lost`` when it would have
  started, before the LOST field of a later closing beat reports it;
- the echo processing pops its queue where the tag leaves toward the gates, so a
  descriptor is held there until the end item of the last beam or the abort
  marker of its shot has left;
- a sweep-end marker carries no descriptor, because the skipped entry that sends
  it is never set up, so it pops neither queue;
- the closing beat of an aborted record carries LAW and ENTRY of its own shot,
  like every other closing beat.

Simulation
----------

``formal/sva.f`` lists the checkers and ``formal/npa_bind.sv``, which binds the
FIFO checker into every ``npa_fifo``, the record checker into ``npa_post``, the
gate queue checker into ``npa_gate`` and the other three into ``npa_top``. The
testbench file list includes it, so every top-level test runs the checkers in
the simulator and in Verilator. All 32 top-level tests passed with the checkers
bound, in both simulators at ``NCH`` = 16, ``NBEAM`` = 1, ``CLK_PER_SAMPLE`` =
2, ``ADC_W`` = 14 and in the simulator at the default build. With the response
bound lowered to 2 cycles the ``t_regs`` test failed on ``axil_b_latency`` and
``axil_r_latency``, as it should. With the record and gate queue checkers
bound, ``t_stall``, ``t_abort`` and ``t_gate_stall_end`` passed in the simulator
at the default build and at ``NCH`` = 16, ``NBEAM`` = 1, ``CLK_PER_SAMPLE`` = 2,
``ADC_W`` = 14. With ``ENV_LAT`` lowered to 10 and ``PROGRESS_LAT`` to 8 the
``t_abort`` test failed on ``env_pop_latency`` and ``rec_mark_progress``.

With the gate queue checker in its present form, ``t_abort``, ``t_abort_idle``,
``t_abort_setup``, ``t_gate_stall_end``, ``t_gates_edges``, ``t_skip_last`` and
``t_sweep_int`` passed in the simulator at the default build. ``t_abort``,
``t_gate_stall_end``, ``t_gates_edges``, ``t_skip_last`` and ``t_sweep_int``
passed in both simulators at ``NCH`` = 16, ``NBEAM`` = 1, ``CLK_PER_SAMPLE`` =
2, ``ADC_W`` = 14. With ``gate_queue_order`` made to fail on every result of a
record that was not aborted, ``t_abort`` failed on it, as it should.

What the proofs leave out
-------------------------

- The record framing is proved to depth 36 and the accounting to depth 32 only
  (32 and 28 at ``NBEAM`` = 2), at a record length of 1 to 6 samples and an
  output FIFO of 2 beats. The reach tasks show whole, truncated and lost
  records within that depth (a whole record at step 24 also at ``NBEAM`` = 2),
  but a LOST count above a few records or a long stall lies beyond it. A
  full proof with PDR did not finish in 15 minutes.
- The latency bounds ``env_pop_latency`` and ``rec_mark_progress`` are proved
  for the shortened path only. The real bounds are checked in simulation.
- The gate queue is proved for records of 1 to 16 samples. Only the compare
  with the last sample index depends on L. At up to 64 samples the proof took
  190 s at ``NBEAM`` = 1 and did not finish in 15 minutes at ``NBEAM`` = 2.
- The gate queue proofs end at the result buffers. The order FIFO, the
  formatter and the gate FIFO behind them are checked in simulation, where the
  gate results are compared with the model, and their FIFOs by the
  ``npa_fifo`` proofs.
- That the sequencer and the echo processing keep the contract at the gate
  ports is checked in simulation only. The sequencer pushes 64 cycles after a
  trigger and at least a record after the previous shot, far later than the two
  cycles that the gate queue needs.
- The sequencer's own descriptor pushes and slot issue are checked against the
  queue contract in simulation only.
- At depth 40 the response bound is proved only for requests taken in the first
  8 cycles after reset. The simulation checks it for every request.
- A second trigger during the busy window is not proved to be dropped, because
  that window is about 400 cycles long at these sizes.

Mutants
-------

A surviving mutant is closed here by a proof that the mutated unit cannot be
told apart from the original at its ports. For each survivor the build writes a
copy of the unit with the row of ``dv/mutants/mutants.tsv`` applied and the
module renamed (``npa_regs_shadow_m07``, for example), into the build folder and
never into ``rtl/``. A miter in ``formal/mutants/`` instantiates the original and
the copy on shared inputs, holds reset low in the first cycle and asserts that
every output is equal in every cycle. SymbiYosys builds the model, and ABC's
``dprove`` proves it by register correspondence, induction and PDR. A model
without an assertion stops the proof, so a miter that compares nothing cannot
pass. A proof script may name an ``.eqy`` file in place of the ``.sby``, and
eqy then proves the copies equal partition by partition. The transmit
beamformer uses that for one row.

Every miter is also checked against a faulty copy, so that a miter that
compares too little, or whose assumptions leave nothing to compare, fails the
target instead of proving a mutant. A check applies one more row on top of the
proof's own row, keeps the proof's module and file names, and runs the proof's
script and miter unchanged. It passes only on a counterexample. The two miters
that compare two copies of a unit that the proof's row leaves alone
(``m01_tcg`` and ``m01_gain``, and ``m19_lane``) take their second copy from
``NPA_MUTANT``, which only the checks set. We use a row of the block's table
that its test kills wherever one lies in the miter's unit. Otherwise we use one
of our own deliberate test bugs in ``dv/mutants/miter_checks.tsv``, which serve
the checks alone (in ``npa_regs_shadow``, ``npa_post_tcg``, ``npa_seq``,
``npa_adder_tree`` and ``npa_tfm_sum_lane``). The pairs are listed in
``MUTANT_PROOF_CHECKS`` of each block's make include, and a miter script that no
check runs counts as missed.

``make mutant-proofs`` prints one line per mutant (PROVED, DIFFERS or
UNDECIDED) and ``mutant proofs: N passed, M failed``, then ``CAUGHT <row> by
<proof> (cycle N)`` for each check and ``miter checks: N caught, M missed``, and
fails on anything but PROVED and CAUGHT. The counterexamples of the checks come
within 12 cycles, except for m25 against the two TFM miters of the output unit
(cycles 36 and 43). Each proof has 300 s (``MUTANT_PROOF_LIMIT``, 900 s for the
transmit block) and its PDR step 200 s. When ABC finds the networks unequal,
SymbiYosys replays the miter for 24 cycles and keeps the trace. With ``-j3`` the 29 proofs of the ten mutants and their
14 checks took 2 min 14 s on a busy machine. The work folders are under
``build/<config>/mutant_proofs``.

Registers without a reset and memory arrays start at zero in both copies, and
registers with a reset start from it. Undefined values are taken as zero in
both copies. The proof therefore covers every input sequence from that one
start state, and not a start in which a register without a reset holds some
other value. That is a limit of every mutant proof here. A proof at unit level
is stronger than the top level needs, because it also covers inputs that the
neighbouring units never drive.

Every script reads the design with ``prep -memx``. A write past the end of an
array is then dropped and a read past it gives an undefined value, as the
language defines them. Without the option, Yosys narrows the address of an
array to the array's size, so such a write lands on a real element. That made
row m28 of the TFM engine differ in its first proof, and it matters wherever a
mutant moves a loop bound (m07 and m20 here). Every proof passed again with
the option.

The full sizes do not fit in the limit, so the miters are built at small
parameters, given in the table below. Every miter except m06 uses the smallest
legal ones (NCH 16, NBEAM 1, CLK_PER_SAMPLE 2, DLY_DEPTH 256, NLAW 32, as far as
the unit has them), and m06 keeps NBEAM 2.

Memories are cut where both copies share them identically. In ``npa_lawmem``
(the knot, transmit, header and sequence RAMs of both banks) and in the output
FIFO of ``npa_post_out``, the RAM wrappers are black boxes that the proof script
removes. The read data of both copies then come from one free input, which
stands for any memory contents, and the miter also asserts that the two copies
send the same requests in every cycle (enable, write enable, address, and write
data on a write). Because the requests never differ, the two memories would
hold the same contents, so the cut loses nothing that tells the copies apart.
As a check of the cut, the same miter finds the difference of m12, a mutant of
``npa_lawmem`` that its test kills, within three cycles.

Mutant m01 changes only the reset positions of the active TCG table, so the
output ``tcg_o`` of ``npa_regs_shadow`` does differ after reset. The reset table
has unity gain and zero slope at every point, so the TCG stage
(``npa_post_tcg``), the only reader of the table, applies unity gain whatever
the positions are, and the first commit replaces the whole table. A miter
through both units did not decide in 10 min, so we split the proof into three
parts:

- ``m01`` compares the two copies of ``npa_regs_shadow``. It asserts every
  output equal except ``tcg_o``, and for ``tcg_o`` that each copy holds its own
  reset table until the first commit after a reset and that both hold the same
  table from then on.
- ``m01_tcg`` runs two TCG stages. Until the first commit after a reset one
  reads the original reset table and the other the mutant's, and from then on
  both read one shared free table that may change in any cycle. The record
  length and the output mode are shared free inputs. The miter assumes the
  record framing that the sequencer guarantees: after a reset or a settings
  commit, the next sample slot is the first slot of a record.
- ``m01_gain`` is the same miter with the register equalities that
  ``m01_tcg`` proves taken as assumptions, and it asserts every output equal.
  ABC's signal correspondence uses these assumptions as constraints
  (``scorr -c``) and matches the two multiply pipelines register by register.

The point state of the gain accumulator (next point, loaded flag and slope
point) differs between the two TCG stages until the first record start after
the first commit, so signal correspondence alone cannot match them. ``m01_tcg``
is therefore proved by SymbiYosys's k-induction (depth 4) with an invariant
that states this:

- every register of the stage ahead of the multiply is equal in both copies,
  also during reset;
- from the first record start until the first commit the gain is unity;
- between a commit and the next record start no sample reaches the gain
  accumulator;
- after that record start the point states are equal (the slope point only
  while the loaded flag is set).

It also compares the outputs that do not pass the multiply. The parts are
joined by the same induction over the cycles as the halves of m19 below. The
table rule that ``m01`` proves is what ``m01_tcg``
assumes, and the equalities that ``m01_tcg`` proves are what ``m01_gain``
assumes, so no part relies on its own result. Both miters read the two reset
tables from one package (``formal/mutants/npa_m01_pkg.sv``). As checks, a false
assertion (a gained envelope that is never 5) fails under the constraints of
``m01_gain`` within 7 cycles, so the constraints are not contradictory, and a
mutant reset table with a different gain at point 0 fails the base case of
``m01_tcg`` in the fourth cycle.

The record framing that ``m01_tcg`` and ``m01_gain`` assume is checked in the
real design by ``npa_tcg_frame_check``. After a reset or a settings commit, the
next data slot at the input of ``npa_post_tcg`` must have ``first`` set, and a
commit in the cycle of that slot counts as ahead of it, as in the miter. The
testbench binds the checker into ``npa_top``, where it reads the register
file's commit strobe and the TCG stage's ``valid_i`` and ``tag_i``, so every
top-level test checks the assumption against the real sequencer and echo
processing. ``npa_post_commit-beam1`` and ``npa_post_commit-beam2`` prove both
properties to depth 64 at ``NBEAM`` 1 and 2, with a free commit allowed only
while ``npa_post`` is idle, which is weaker than the real condition (the gate
unit idle and a sequencer boundary too). The reach task finds a record start,
a commit and the next data slot at the TCG stage at step 31. A full proof with
PDR did not finish in 15 minutes, and the proofs take from the harness that
every record enters ``npa_post`` with its first slot. A checker fault that
clears ``first`` after a commit fails five top-level tests in both simulators.

====== ==================== =========== ===================================== ==============================
Mutant Unit                 Result      Proof                                 Parameters
====== ==================== =========== ===================================== ==============================
m01    ``npa_regs_shadow``  proved      full, three parts with the TCG stage  NCH 16, CLK_PER_SAMPLE 2
m06    ``npa_seq``          proved      full                                  NCH 16, NBEAM 2, NLAW 32
m07    ``npa_regs_shadow``  proved      full                                  NCH 16, CLK_PER_SAMPLE 2
m08    ``npa_regs_shadow``  proved      full                                  NCH 16, CLK_PER_SAMPLE 2
m13    ``npa_lawmem``       proved      full, RAMs cut                        NCH 16, NLAW 32
m14    ``npa_lawmem``       proved      full, RAMs cut                        NCH 16, NLAW 32
m19    ``npa_dgen``         proved      full, lanes cut, one proof per lane   NCH 16, NBEAM 1, NLAW 32, DLY 256
m20    ``npa_adder_tree``   proved      full, both trees of ``npa_sum``       N 16, widths 29/36 and 11/15
m25    ``npa_post_out``     proved      full, FIFO RAM cut                    NBEAM 1
m27    ``npa_gate_unit``    proved      full (PDR)                            no parameters
====== ==================== =========== ===================================== ==============================

No mutant is waived, so ``dv/mutants/waivers.tsv`` holds only its header. Both
former waivers, m01 and m19, change a reset value that no output can show. In
m19 the data flag of the address stage resets high, but every reader of that
flag also requires the valid flag, which resets low, and the flag is reloaded
in the first cycle after reset.

The miter of the whole delay generator did not decide in 15 min, so we split the
m19 proof at the lane ports into two halves:

- ``m19`` replaces the lanes of both copies by a cut module whose outputs come
  from one free input per lane index, shared by both copies. It asserts every
  output of the unit equal, and every lane input equal except that the data
  flag only has to match while the valid flag is high. Comparing the data flag
  unconditionally instead fails in the first cycle, which checks that the lane
  inputs are really compared.
- ``m19_lane0`` to ``m19_lane15`` each pair two real lanes of one lane index
  (``LANE``), give them shared free inputs except for two data flags that may
  differ only while the valid flag is low, and assert equal lane outputs.
  Without that assumption the miter fails in the first cycle. The lanes differ
  only in ``LANE``, which places the lane for the taper, so every lane index
  at NCH 16 gets its own proof. All 16 lanes in one miter did not decide in
  300 s, and one lane takes under 10 s.

Together the halves prove the whole unit equal at NCH 16, NBEAM 1, DLY_DEPTH 256
and NLAW 32. The argument is an induction over the cycles. Every lane output
is a register, so the lane outputs in a cycle depend only on the lane inputs of
earlier cycles. If the lane inputs of both copies have met the relation in
every earlier cycle, the lane proofs give equal lane outputs in this cycle. The
cut half holds for any lane outputs that both copies share, so it holds for
these, and gives equal unit outputs and related lane inputs in this cycle. In
the first cycle reset is asserted in every miter, and both halves start from the
same state rule as the other proofs.

TFM engine
----------

``make formal BLOCK=tfm`` runs the proofs of the TFM engine from
``formal/tfm/`` in the same way and with the same rules: one SymbiYosys task a
proof, a pass only on exit 0, and every property written once as an immediate
assertion for the proof and once as a concurrent assertion that
``formal/tfm/npa_tfm_bind.sv`` binds into the design for the testbench
(``formal/tfm/sva.f``). The register port reuses ``npa_axil_check``. We prove
what random frames reach least often: the one-port schedule of the image
memory, the hand-off of the last transmit, the framing of the image stream when
a frame is cut short, and the handshakes of the register slave.

Each proof takes one unit with a free environment written from the interface
specification:

- ``npa_tfm_accum`` at ``NCH`` = 16 and ``NPIX_MAX`` = 16 and 32 (four and
  eight image rows). Pixels come in groups of four consecutive cycles with free
  gaps between groups, over a free number of groups, with free first and last
  transmit flags. An abort may come at any time and may be followed by seven
  cycles of stray pixels. A new shot starts only after the last one has ended
  and twelve quiet cycles have passed. The pixel data are free.
- ``npa_tfm_out`` at ``NCH`` = 16 with frames of one and of three beats. The
  output FIFO holds 2 beats in the package copy that the proof reads
  (``OutFifoDepth``), and the square root is replaced by a two-stage stand-in
  (``formal/tfm/npa_tfm_out_stubs.sv``) that delays valid and tag and leaves
  the root free. Beats are issued against ``issue_ok_o`` and their four pixels
  arrive later in four consecutive cycles. Both aborts come together, as the
  sequencer drives them, at any time until the unit reports the frame done.
  ``tready`` is free.
- ``npa_axil_slave`` with a free register file behind it, a free master that
  holds each valid and its payload until it is taken, and two flops in front of
  its reset that stand in for the reset synchronizer of the top.

================================ ============================================================
Property                         Statement
================================ ============================================================
``accum_one_request``            the image memory never gets a read and a write in one cycle
``accum_read_first``,            the first transmit never reads the image, the last never
``accum_write_last``             writes it
``accum_write_read``,            every write of a later transmit goes to the row read three
``accum_read_write``             cycles earlier, and every such read is written back
``accum_read_row``,              rows are read and written in order from row 0, once a shot
``accum_write_row``
``accum_out_shot``,              pixels leave only during the last transmit, at most eight
``accum_out_pending``,           behind the input, and the grid's last pixel leaves last
``accum_out_end``
``accum_done_shot``,             ``done_o`` comes once a shot, after every pixel was written
``accum_done_bound``             or handed on, within eight cycles of the grid's last pixel
``img_hold``                     an offered beat stays with the same payload until taken
``img_start``                    a beat carries the frame start exactly when no frame is open,
                                 so TLAST closes every frame exactly once
``img_closing``, ``img_flags``   a truncated beat is a TLAST beat of zero pixels inside a
                                 frame, and the flags appear on TLAST beats only
``img_last_count``,              every TLAST beat on the stream follows a frame end of the
``img_drained``                  unit, and all have left once the FIFO and slot are empty
``img_shape``                    (proof only) a whole frame has exactly its beats, a cut
                                 frame fewer and a closing beat
``img_drop_close``,              a frame aborted before a beat was written is dropped, one
``img_drop_only``,               aborted after it is closed, one whose last beat was written
``img_whole``                    one or two cycles before the abort arrives stays whole, and
                                 nothing else is dropped
``regs_req_once``,               the register file sees exactly one access a transaction
``regs_resp_owed``,              and each access gets one response
``regs_resp_single``
``axil_ready_alone``             (proof only) AWREADY, WREADY and ARREADY do not depend on any
                                 VALID in the same cycle
``axil_*``                       the checks of ``npa_axil_check`` above
================================ ============================================================

``axil_ready_alone`` compares the slave with a second copy that sees the same
inputs until a free cycle in which its valids are free. The readies of both
copies must still be equal in that cycle. A single design gives no concurrent
form of this comparison, so it runs in the proof only. ``img_shape`` needs the
frame length of the environment, so the bound checker leaves it off
(``FRAME_BEATS`` = 0). In simulation the comparison with the model checks the
beats of every frame.

The ``reach``, ``close`` and ``whole`` tasks expect a counterexample, which
shows that the proofs reach a last-transmit shot of more than one group, a read
completed on the register port, a whole frame on the stream, a closing beat and
an abort that meets a frame already whole.

TFM results
~~~~~~~~~~~

``make -j3 formal BLOCK=tfm`` passed all ten proofs on the merged design. The
times are the solver times that the run prints, on 8 cores shared with other
jobs (load about 30).

=============================== ============================================ ================== =====
Proof                           Unit and size                                Kind               Time
=============================== ============================================ ================== =====
``npa_tfm_accum-pix16``         ``npa_tfm_accum``, 16 pixels, ``NCH`` 16     full proof (PDR)   8 s
``npa_tfm_accum-pix32``         ``npa_tfm_accum``, 32 pixels, ``NCH`` 16     full proof (PDR)   26 s
``npa_tfm_accum-pix16_reach``   a last transmit of more than one group       reached            2 s
``npa_tfm_regs-axil``           ``npa_axil_slave``                           full proof (PDR)   1 s
``npa_tfm_regs-axil_reach``     a read completed on the register port        reached            1 s
``npa_tfm_out-beats1``          ``npa_tfm_out``, frames of 1 beat            full proof (PDR)   11 s
``npa_tfm_out-beats3``          ``npa_tfm_out``, frames of 3 beats           full proof (PDR)   138 s
``npa_tfm_out-beats3_reach``    a whole frame taken from the stream          reached            8 s
``npa_tfm_out-beats3_close``    a closing beat taken from the stream         reached            2 s
``npa_tfm_out-beats3_whole``    an abort that meets a whole frame            reached            10 s
=============================== ============================================ ================== =====

The reach tasks run to depth 40 (20 on the register port) and find their event
at step 26, 5, 29, 17 and 30. As a check of the checkers, a copy of the image
memory that writes the row back during the last transmit fails
``accum_write_last``, a copy of the slave whose ARREADY waits for AWVALID to
fall fails ``axil_ready_alone``, and a copy of the output unit whose closing
beat ignores a full FIFO fails ``out_credit``, an assertion of the output
harness that repeats the unit's own ``fifo_room_a``.

The bound checkers run in every top-level test, because the testbench reads
``formal/tfm/sva.f``. At ``NCH`` 16, ``CLK_PER_SAMPLE`` 2, ``ADC_W`` 14,
``ASCAN_DEPTH`` 512 and ``NPIX_MAX`` 4096 all 27 tests passed in Verilator with
them bound (``make test BLOCK=tfm TB_SIMS=verilator`` at that build).

TFM mutants
~~~~~~~~~~~

The engine's 30 mutants are in ``dv/mutants/tfm_mutants.tsv``, drawn once by
``MUTANT_BLOCK=tfm dv/mutants/draw.sh`` after every unit was in place, and
committed before the first run. ``make mutants BLOCK=tfm`` applies each row to
a copy at ``NCH`` 16, ``CLK_PER_SAMPLE`` 2, ``ADC_W`` 14, ``ASCAN_DEPTH`` 512
and ``NPIX_MAX`` 4096 and runs its test in the simulator. Every row runs. The
rows fall into the units as follows: regs 9, seq 6, capture 9, sum 1, accum 2
and out 3, and none in the delay generator.

The first run killed 15 rows with the drawn tests (``t_tfm_regs`` and
``t_tfm_random``). Six survivors are killed by the test that reaches their
line, which is now in the test column: m01 (``t_tfm_overrun``), m07
(``t_tfm_errors``), m11 (``t_tfm_commit_check``), m15 (``t_tfm_wdog``), m22
(``t_tfm_abort_process``) and m25 (``t_tfm_stall_last``). m22 makes the image
memory keep taking pixels after an abort, and only ``t_tfm_abort_process``
aborts a shot while pixels are in the sum pipeline. The last full run,
``make mutants BLOCK=tfm TFM_MUTANT_JOBS=3``, gave 21 killed and 9 proved
equivalent, with no row waived.

``make mutant-proofs BLOCK=tfm`` proves the nine equivalent rows with the rule
of the beamformer's proofs above and the miters in ``formal/tfm/mutants/``.
Every miter is built at ``NCH`` 16 and ``CLK_PER_SAMPLE`` 2, with ``ADC_W`` 14
and ``ASCAN_DEPTH`` 512 where the unit has them, and the output FIFO at its
real depth of 512 beats. With ``-j3`` on the shared machine the nine proofs took
1 s to 31 s each, and the whole target with its nine checks 2 min 4 s:

====== ==================================== ==================================================
Mutant Unit                                 Proof
====== ==================================== ==================================================
m06    ``npa_tfm_seq``                      full, every output
m18    ``npa_tfm_seq`` and ``npa_tfm_out``  full, the other units and the FIFO RAM cut
m19    ``npa_tfm_out``                      full, both abort inputs equal, FIFO RAM cut
m20    ``npa_tfm_capture``                  full, lanes cut, every output and lane input
m21    ``npa_tfm_capture_lane``             full, A-scan banks cut
m24    ``npa_tfm_capture_lane``             full, A-scan banks cut
m26    ``npa_tfm_capture_lane``             full, A-scan banks cut
m28    ``npa_tfm_sum_lane``                 full, every output
m29    ``npa_tfm_capture_lane``             full, A-scan banks cut
====== ==================================== ==================================================

The miter of m19 ties ``proc_abort_i`` and ``frame_abort_i`` together, because
``npa_tfm_seq`` drives both from one flop, and the mutant changes only how the
two are combined. The output FIFO's RAM is cut as in the beamformer's m25
proof, with its requests compared. The capture lane miter compares the bank
writes only, because the bank read address depends on shared inputs alone.

m18 removes the done pulse that the output unit gives after a frame abort. The
output unit alone shows the change at ``done_o``, and the only reader of that
pulse is the sequencer, which has left the processing phase by then. So m18
is proved on a miter of the sequencer and the output unit together
(``npa_tfm_seq_out_miter.sv``), against the pair with the mutated output unit.
The other units of the engine are cut, and everything they or the engine's
ports drive into the pair is a free input shared by both pairs. The miter ties
only what the top ties (``out_shift_i`` is the ``out_shift`` field of the
settings that the sequencer reads). Every output of the pair and every FIFO RAM
request is compared in every cycle, except the done pulse, which stays inside
the pair. This is sound by induction over the cycles, because the rest of the
engine is the same in both designs and sees equal inputs.

m28 adds a loop pass in ``npa_tfm_sum_lane`` that reads ``window_q`` past its
end and writes ``near_q`` and ``far_q`` past their two elements. The language
drops such a write and gives X for such a read, so the simulator runs the
mutant as the original. Its first proof read the design with a plain
``prep``, whose address narrowing put the extra write on element 0, and it
found a difference, so the row was waived. With ``prep -memx`` the write is
dropped and the row is proved. Under that setting the miter still finds sum
lane faults that reach an output, including a read and a write past the end of
an array. Yosys's plain ``synth`` narrows the address in the same way and
builds the mutant as different hardware, which is one more reason the design
keeps every index in range.

The checks of the miters are m08 against the sequencer miter, m25 against the
output miter and the pair miter, m27 against the capture miter, m30 against the
lane miter and c04 against the sum lane miter. By hand, m12 in the sequencer
also gives a counterexample against the pair miter. ``dv/mutants/tfm_waivers.tsv``
holds only its header.

Coded transmit beamformer
-------------------------

``make formal BLOCK=txc`` runs the proofs of the transmit block from
``formal/txc/`` with the rules of the TFM engine: one SymbiYosys task a proof, a
pass only on exit 0, and every property written once as an immediate assertion
for the proof and once as a concurrent assertion that
``formal/txc/npa_txc_bind.sv`` binds into the design for the testbench
(``formal/txc/sva.f``, which ``dv/txc/tb/tb.mk`` reads). A failing proof that is
listed in ``dv/known_issues.tsv`` is reported and does not fail the target.

Each proof takes one unit with a free environment. The proofs read the design
with ``SYNTHESIS`` defined, so the unit's own assertions on its environment are
left out and every input is free in every cycle. This admits more behaviour
than the top can show, which keeps a passed proof sound.

- ``npa_txc_seq`` at ``NCH`` = 8, ``NLAW`` = 4 and ``CLK_PER_SAMPLE`` = 2.
  Triggers, strobes, commands, settings, ``SEQ_LEN``, the table data and the
  fetch results are free.
- ``npa_txc_chan`` at ``DAC_W`` = 8 and ``WAVE_DEPTH`` = 256. The waveform
  memory is replaced by a stand-in whose read data are free
  (``formal/txc/npa_txc_chan_stubs.sv``). Loads, fires, aborts, the enable lead
  and tail and the memory port are free.

The checker of the sequencer keeps its own copy of the next entry of the
sweep, a flag for a fetched entry that has not been used up, and a flag for an
accepted trigger whose shot has not fired. An entry is used up by its fire, its
abandon or its skip while the block is armed. A disarmed block holds no entry.

======================= ================================================================
Property                Statement
======================= ================================================================
``seq_entry_order``     every table read takes the entry after the last one read, and
                        entry 0 after a sweep boundary
``seq_entry_once``      an entry is used up only once, and only after it was read
``seq_entry_kept``      no entry is read while an earlier one of the sweep is unused
``seq_sweep_whole``     a sweep boundary, where a swap and a commit apply, comes only
                        when no read entry is unused, so one sweep runs one
                        configuration
``seq_shot_once``       every fire or abandon follows exactly one accepted trigger
``seq_shot_kept``       no trigger is accepted while an accepted one has not fired or
                        been abandoned
``seq_trigger_kept``    a trigger of an armed block that is neither accepted nor
                        counted as an overrun is held in the next cycle
``seq_abort_chan``      the elements get the abort in the cycle after the sequencer
                        acts on it
``chan_abort_quiet``    from the cycle after an element's abort to its next fire, its
                        enable is low and its word is zero
======================= ================================================================

Together ``seq_abort_chan`` and ``chan_abort_quiet`` give the abort bound of the
specification: every enable is low and every word is zero within two cycles of
the cycle in which the sequencer acts on ``CMD.ABORT``.

The ``reach`` tasks expect a counterexample, which shows that the proofs reach
a sweep boundary at the end of a continuous sweep and an element with its
enable high and a word that is not zero. They run to depth 30 and 24 and find
their event at step 14 and 13.

Transmit results
~~~~~~~~~~~~~~~~

``make -j2 formal BLOCK=txc`` under ``taskset -c 2-3`` took 1 min 54 s on the
shared machine (load about 46). The times are the clock times that SymbiYosys
prints.

=========================== ============================================== ================== =====
Proof                       Unit and size                                  Kind               Time
=========================== ============================================== ================== =====
``npa_txc_seq-nch8``        ``npa_txc_seq``, ``NCH`` 8, ``NLAW`` 4         full proof (PDR)   5 s
``npa_txc_seq-nch8_reach``  a continuous sweep that wraps                  reached            22 s
``npa_txc_chan-dac8``       ``npa_txc_chan``, ``DAC_W`` 8, 256 samples     full proof (PDR)   54 s
``npa_txc_chan-dac8_reach`` an element that sends a word                   reached            40 s
=========================== ============================================== ================== =====

The first run of ``npa_txc_seq-nch8`` failed ``seq_shot_kept`` at step 19. The
watchdog abandoned a shot, and the phase was back to idle in the next cycle
while the abandoned entry still read as ready, so a trigger in that cycle was
accepted and the shot went to setup while the next entry was fetched. The
sequencer now accepts a trigger in the abandon cycle only on an entry whose
fetch ends in that cycle, and holds it otherwise (``t_txc_wdog_trigger``). The
proof passes on that RTL, and its time above is from the run after the change.

Transmit mutants
~~~~~~~~~~~~~~~~

The block's 30 mutants are in ``dv/mutants/txc_mutants.tsv``, drawn once by
``MUTANT_BLOCK=txc dv/mutants/draw.sh`` on the seed ``neenah-paut-txc-mutants``
and committed before the first run. They are deliberate test bugs, applied to a
copy of the design in the build folder. The 15 control rows come from the
registers, the sequencer and the law fetch (``npa_txc_regs*``,
``npa_txc_seq*``, ``npa_txc_fetch*``), which decide what fires and when. The 15
data rows come from the channel, its interpolator and the law memory
(``npa_txc_chan*``, ``npa_txc_interp*``, ``npa_txc_lawmem*``), which carry the
samples and the laws. The rows fall into the units as follows: regs_mem 7,
regs 3, regs_events 1, fetch 3, seq 1, chan 9, interp 2 and lawmem 4.

``make mutants BLOCK=txc`` applies each row to a copy at ``NCH`` 16, ``NLAW``
32, ``WAVE_DEPTH`` 256, ``NWAVE`` 2 and ``CLK_PER_SAMPLE`` 2 and runs the tests
that ``TXC_MUTANT_TESTS`` in ``dv/mutants/txc_mutants.mk`` names for it in the
simulator. A row may name several top-level tests joined by ``+`` and is
killed when any of them fails, or ``unit-txc-chan`` for the channel unit
testbench. The first run with the drawn tests and our first choices killed 20
rows. ``t_txc_law_readback`` (``dv/txc/tb/npa_txc_tests_signoff.svh``), which
writes two laws in one stream across the law boundary and reads them back,
kills m05, m08 and m27, which break the read-ahead, the law step at the last
element and the read of the law memory. m13 is killed by ``t_txc_regs`` and m21
by ``t_txc_abort_play``, which are now in their rows.

The five survivors of those runs are proved or waived. ``make mutants
BLOCK=txc TXC_MUTANT_JOBS=3`` now gives 25 killed, 4 proved equivalent and 1
waived, in 9 s. ``make mutant-proofs BLOCK=txc`` proves the four rows:

====== ==================== ======================================= ==========================================
Mutant Unit                 Proof                                   Parameters
====== ==================== ======================================= ==========================================
m03    ``npa_txc_regs_mem`` full, sequence tables cut               NCH 16, DAC_W 12, WAVE_DEPTH 256, NLAW 32
m06    ``npa_txc_regs_mem`` full, sequence tables cut               NCH 16, DAC_W 12, WAVE_DEPTH 256, NLAW 32
m07    ``npa_txc_seq``      eqy, every partition by induction       NCH 16, NLAW 32, CLK_PER_SAMPLE 2
m20    ``npa_txc_chan``     full, waveform memory cut               DAC_W 12, WAVE_DEPTH 256
====== ==================== ======================================= ==========================================

m07 replaces ``>`` by ``>=`` in a maximum, and eqy with its ``sby`` strategy
proves every partition (``formal/txc/mutants/m07.eqy``, 32 s). The other three
use the rule of the beamformer's proofs. m03 and m20 had eqy scripts first,
which split their units into about 2,400 and 1,800 partitions and did not
finish, so both were listed as known issues until the miters proved them.

- m20 writes ``ph_q + 2`` in place of ``ph_q - 2`` for the sample slot, and
  the two are equal in two bits. The miter of ``npa_txc_chan`` removes the
  waveform memory, feeds the read data of both copies from one free input and
  compares the memory requests (enable, and write enable and address while
  enabled) with every output. ABC's register correspondence closes it in 5 s.
- m03 builds a third sequence table whose read data go to an element of
  ``table_rdata`` that does not exist. read_slang connects that port to a dummy
  net, so the data are dropped as the language defines, and the third table is
  removed as dead logic. The miter of ``npa_txc_regs_mem`` removes the read
  register of each table, gives both copies one free input per table and
  compares the requests at the tables' ports.
- m06 resets the read select of the sequence table to 1. The same miter proves
  it by one induction step after register correspondence, because the select
  is loaded in every cycle that starts a read and its data are used only from
  the next cycle.

m18 is the one waived row (``dv/mutants/txc_waivers.tsv``). It grants the
register port of the law memory in every cycle in which the fetch leaves the
bank free, and the data that port returns load the copy that ``LAW_DATA``
reads. After a reset the original copy holds 0 until the first access to
``LAW_ADDR`` or ``LAW_DATA`` refreshes it, while the mutant copy takes the entry
of law 0, element 0 at once. The miter of the register file, the law memory and
the fetch (``npa_txc_lawport_m18_miter.sv``, ``make mutant-proofs BLOCK=txc
MUTANT_PROOF_IDS=m18``), with one law memory model whose contents start free,
finds this difference in the third cycle. The interface leaves the law memory
undefined after a reset, so no test can expect either value and no proof can
pass. The waiver first said that no port shows the change, which the miter
disproved. That the fetch holds off a refresh only for a bank that
``LAW_DATA`` refuses anyway rests on reading the RTL and is not proved. A
bounded run with that assumption found no other difference in 10 cycles.

History of the mutant tables
----------------------------

Each block's table was drawn once by ``dv/mutants/draw.sh`` and committed
before its first run. We read the history of the three
tables, their proved and waiver lists and ``dv/known_issues.tsv`` from those
commits on. No row was ever redrawn, removed or given another fault, so no
row had to come back, and every table still holds the 30 rows of its draw.
What did change is listed below.

- Lines moved with edits above them. ``make mutants-check`` finds the old text
  of every row on its line, and a row whose text is gone is reported, never
  dropped.
- Rows moved with their logic when a unit was split. Beamformer m01, m07 and
  m08 moved from ``npa_regs.sv`` to ``npa_regs_shadow.sv``, m03 from
  ``npa_seq.sv`` to ``npa_seq_slot.sv`` and m09 to ``npa_seq_trig.sv``. TFM m03,
  m04 and m10 moved from the engine's register slave to the shared
  ``rtl/lib/npa_axil_slave.sv``.
- The text of three beamformer rows was rewritten to match the new line, with
  the same operator change. In m09 the strobe is the port ``fire_i`` of the
  trigger module (``fire_q`` before). In m22 the per-beam read became
  ``clamp_q[beam_index(st4_beam)]`` when every array index was kept in range.
  In m27 only the alignment spaces changed.
- The test column names the test that reaches a row's line in place of the
  drawn default: beamformer m06, m11, m22, m29 and m30, TFM m01, m07, m11, m15,
  m22 and m25. The transmit table keeps the drawn default, and
  ``TXC_MUTANT_TESTS`` names the tests that run.
- Survivors left their lists only by a kill or a proof. The beamformer's first
  run left ten survivors, listed as known issues. Eight were proved, and m01
  and m19 were waived until their split proofs passed. TFM m22 was a known
  issue until ``t_tfm_abort_process`` killed it. Transmit m03 and m20 were
  known issues and m06 a waiver until their miters proved them. TFM m28 was
  waived until its proof read out-of-range accesses as the language does, and
  TFM m18 until the miter of the sequencer and the output unit proved it.
  Transmit m18 is still waived, and its reason was rewritten when its miter
  found the difference after a reset that the first reason ruled out.

``make mutants`` now counts every row of the table and prints, for each block,
``mutants of the <block> (<table>, 30 rows): ...`` with the killed, proved,
waived, known and missing rows. A row left out of a run counts as missing and
fails the target, more than two waived rows fail it, and a row counts as proved
only when ``make mutant-proofs`` of its block runs its proof.
