Formal proofs
=============

We prove a small set of properties with SymbiYosys at small sizes: ordering
and loss in the FIFOs, pairing and ordering on the register port, held beats on
both streams, and the timing of the first shot after an arm. These are the
properties that random simulation breaks least often by chance, because they
fail only when a full FIFO, a stall or a request meets another one in a
particular cycle.

Every property is written twice from one checker module in ``formal/``. With
``FORMAL`` defined the checker holds immediate assertions, which is the form
that the proofs read. Otherwise it holds the same properties as concurrent
assertions with the ``NPA_ASSERT`` macros, and the testbench binds it into the
design. A checker sees only ports: the FIFO checker those of ``npa_fifo``, the
others those of ``npa_top``. The tracking state (word counts, the marked word,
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
cores the whole run took 3 min 46 s. The top-level proofs spend about 80 s of
that each on building their model.

========================= ======================================== =================== ========
Proof                     Unit and size                            Kind                Time
========================= ======================================== =================== ========
``npa_fifo-flop2``        ``npa_fifo``, flops, depth 2, width 4    full proof (PDR)    1 s
``npa_fifo-flop3``        ``npa_fifo``, flops, depth 3, width 4    full proof (PDR)    1 s
``npa_fifo-ram4``         ``npa_fifo``, RAM, depth 4, width 4      full proof (PDR)    1 s
``npa_fifo-ram5``         ``npa_fifo``, RAM, depth 5, width 4      full proof (PDR)    3 s
``npa_top-axil``          ``npa_top``, register port               bounded, depth 40   150 s
``npa_top-stream``        ``npa_top``, both streams                bounded, depth 40   135 s
``npa_top-stream_reach``  ``npa_top``, a record beat with TLAST    reached             85 s
``npa_top-shot``          ``npa_top``, first shot after an arm     bounded, depth 128  220 s
``npa_top-shot_reach``    ``npa_top``, the fire pulse              reached             160 s
========================= ======================================== =================== ========

The two ``reach`` tasks assert that their event never happens and expect a
counterexample. They show that the bounded proofs reach a delivered record beat
(at step 6) and a fire pulse (at step 100), so that the stream and shot
properties are not met only because nothing happened.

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

Readings of the specification
-----------------------------

The specification leaves a few points open that the checkers need. We chose:

- a word offered to a FIFO in a flush cycle is discarded with the rest;
- a register response comes within 32 cycles of the request. The specification
  sets no latency, so this is a hang check. The slowest response we have seen,
  a law memory read while a swap applies, took 17 cycles;
- a command takes effect no later than the response of its write;
- the register slave takes a lone read, or a write with AW and W together, in
  the first cycle after the internal reset.

Simulation
----------

``formal/sva.f`` lists the checkers and ``formal/npa_bind.sv``, which binds the
FIFO checker into every ``npa_fifo`` and the other three into ``npa_top``. The
testbench file list includes it, so every top-level test runs the checkers in
the simulator and in Verilator. All 32 top-level tests passed with the checkers
bound, in both simulators at ``NCH`` = 16, ``NBEAM`` = 1, ``CLK_PER_SAMPLE`` =
2, ``ADC_W`` = 14 and in the simulator at the default build. With the response
bound lowered to 2 cycles the ``t_regs`` test failed on ``axil_b_latency`` and
``axil_r_latency``, as it should.

What the proofs leave out
-------------------------

- The record framing of the output stage (closing beats, the per-beam closing
  slot and the lost-record count) and the descriptor queues are checked only by
  the testbench scoreboards. Their ports carry internal conventions that the
  interface specification does not define.
- At depth 40 the response bound is proved only for requests taken in the first
  8 cycles after reset. The simulation checks it for every request.
- A second trigger during the busy window is not proved to be dropped, because
  that window is about 400 cycles long at these sizes.

Mutants
-------

A surviving mutant is closed here by a proof that the mutated unit cannot be
told apart from the original at its ports. For each survivor the build writes a
copy of the unit with the row of ``dv/mutants/mutants.tsv`` applied and the
module renamed (``npa_seq_m06``, for example), into the build folder and never
into ``rtl/``. A miter in ``formal/mutants/`` instantiates the original and the
copy on shared inputs, holds reset low in the first cycle and asserts that every
output is equal in every cycle. SymbiYosys builds the model, and ABC's
``dprove`` proves it by register correspondence, induction and PDR.

``make mutant-proofs`` prints one line per mutant (PROVED, DIFFERS or
UNDECIDED) and ``mutant proofs: N passed, M failed``, and fails on anything but
PROVED. Each proof has 240 s (``MUTANT_PROOF_LIMIT``). When ABC finds the
networks unequal, SymbiYosys replays the miter for 24 cycles and keeps the
trace. With ``-j8`` the run takes about 4 min. The work folders are under
``build/<config>/mutant_proofs``.

Registers without a reset and memory arrays start at zero in both copies, and
registers with a reset start from it. The proof therefore covers every input
sequence from that one start state. A proof at unit level is stronger than the
top level needs, because it also covers inputs that the neighbouring units never
drive.

====== ================== =========== ================================ ==================================
Mutant Unit               Result      Proof                            Parameters
====== ================== =========== ================================ ==================================
m01    ``npa_regs``       undecided   model not built in 240 s         NCH 16, NBEAM 2, NLAW 32, DLY 256
m06    ``npa_seq``        proved      full (correspondence, 1-step)    NCH 16, NBEAM 2, NLAW 32
m07    ``npa_regs``       undecided   model not built in 240 s         NCH 16, NBEAM 2, NLAW 32, DLY 256
m08    ``npa_regs``       undecided   model not built in 240 s         NCH 16, NBEAM 2, NLAW 32, DLY 256
m13    ``npa_lawmem``     undecided   model not built in 240 s         NCH 16, NLAW 32
m14    ``npa_lawmem``     undecided   model not built in 240 s         NCH 16, NLAW 32
m19    ``npa_dgen``       undecided   no answer in 240 s               NCH 16, NBEAM 2, NLAW 32, DLY 256
m20    ``npa_adder_tree`` proved      full (combinational)             N 16
m25    ``npa_post_out``   undecided   model not built in 240 s         NBEAM 2
m27    ``npa_gate_unit``  undecided   PDR open, no difference to 8     defaults
====== ================== =========== ================================ ==================================

The units that hold a law memory or the output FIFO (``npa_regs``,
``npa_lawmem``, ``npa_post_out``) do not finish, because their arrays are
flattened into registers in both copies. They need the RAM wrappers replaced by
one shared array abstraction, with the read data of the two copies tied
together and their RAM requests asserted equal.
