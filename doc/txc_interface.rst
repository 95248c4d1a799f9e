Coded transmit beamformer interface specification
=================================================

The coded transmit beamformer drives every element of the array with its own
arbitrary waveform, delayed by a focal law to 1/16 of a clock cycle and scaled by
a signed weight. Each element sends one DAC word per clock with a transmit enable
for its T/R switch and driver. The block is a top level of its own
(``npa_txc_top``) and shares only the clock, the reset rules, the AXI4-Lite slave
and the cubic coefficient table of the receive interpolator with the other
blocks. This note specifies what is seen at the ports and registers, to the bit
and to the cycle, so that a model and a testbench can be written from it.

================== ======= ============================== =============================
Parameter          Default Range                          Notes
================== ======= ============================== =============================
``NCH``            64      16 to 128, multiple of 4       elements
``DAC_W``          12      8 to 14                        sample and DAC word width
``WAVE_DEPTH``     1024    256 to 4096, power of two      waveform samples per element
``NWAVE``          8       2 to 16, power of two          waveform descriptors
``NLAW``           256     32 to 256, power of two        laws, two banks of NLAW / 2
``CLK_PER_SAMPLE`` 4       2 to 8                         strobe spacing (``CPS``)
================== ======= ============================== =============================

=========== ================ ===================================================
Name        Value            Meaning
=========== ================ ===================================================
T_SETUP     4                setup cycles after an accepted trigger
T_TX        12               fire cycle to word 0 of a zero-delay element with
                             EN_LEAD 0
T_FETCH     ``NCH`` / 4 + 11 fetch issue to the first cycle the entry is ready
                             (27 at the default build)
T_END       1                last enable cycle of a shot to the cycle it ends
=========== ================ ===================================================

Ports
-----

==================== ====== =================== ==============================================
Port                 Dir    Width               Description
==================== ====== =================== ==============================================
``clk_i``            in     1                   core clock, 384 MHz in the reference flow
``rst_ni``           in     1                   asynchronous reset, active low
``strobe_i``         in     1                   ADC sample strobe of the receiver
``tx_data_o``        out    ``NCH`` x ``DAC_W`` DAC words, two's complement, packed
                                                ``[NCH-1:0][DAC_W-1:0]``, element e at
                                                ``[e*DAC_W +: DAC_W]``
``tx_en_o``          out    ``NCH``             transmit enable per element
``trig_i``           in     1                   external trigger, asynchronous, rising edge
``trig_o``           out    1                   high in the fire cycle of each shot
``s_axil_*``         in/out AXI4-Lite, 12-bit   register slave, 32-bit data, no PROT, named as
                            address             at the TFM engine (``s_axil_awaddr_i``)
``irq_o``            out    1                   level interrupt
==================== ====== =================== ==============================================

Reset
-----

There is one clock domain. ``rst_ni`` is asserted asynchronously and released
through a two-flop synchronizer, so the internal reset ends on the second rising
edge of ``clk_i`` after ``rst_ni`` rises. While the internal reset is asserted,
every ``tx_en_o`` bit is low, every ``tx_data_o`` word is zero, ``trig_o`` and
``irq_o`` are low, no AXI channel accepts a transfer (every READY and VALID output
is low), and strobes and trigger edges are ignored.

Reset returns every register to its reset value, disarms the block, ends any shot,
fetch and sweep, and clears every pending request. The waveform memories, the law
memory and the sequence tables keep undefined contents, which firmware writes
before it arms. The first cycle after the internal reset ends accepts an AXI
transfer, a strobe and a trigger edge.

Shot
----

A law holds, per element e, a delay D (12 integer and 4 fraction bits, in clock
cycles), a signed weight w (-1023 to 1023) and a waveform index. A sequence entry
holds a law index and a waveform select. For the shot of an entry, element e uses
descriptor number ``(index XOR select) mod NWAVE``, which gives a start row R and
a length L. The element's own waveform memory supplies samples s[m] = sample
4R + m for m = 0 .. L - 1, and s[m] = 0 for every other m.

A shot runs as follows, with t the cycle of the accepted trigger.

#. Setup takes cycles t + 1 to t + T_SETUP. The settings EN_LEAD, EN_TAIL,
   ALIGN and ``WDOG`` active in cycle t + 1 apply to the shot.
#. With ALIGN set, the shot fires in cycle F = s + 1, where s is the first cycle
   at or after t + T_SETUP in which ``strobe_i`` is high. With ALIGN clear,
   F = t + T_SETUP + 1. So F - t lies between T_SETUP + 1 and T_SETUP + ``CPS``
   with regular strobes.
#. ``trig_o`` is high in cycle F and in no other cycle. It is one cycle of ``clk_i``
   wide, so it suits a receiver clocked by ``clk_i``, not the ``trig_i`` of these
   blocks.
#. Element e, with D_i = floor(D / 16) and phase f = D mod 16, sends words n =
   -1 .. L + 1. Word n leaves on ``tx_data_o[e]`` in cycle

      F + T_TX + EN_LEAD + D_i + n

#. ``tx_en_o[e]`` is high from cycle F + T_TX + D_i - 1 (EN_LEAD cycles before
   word -1) through cycle L_e = F + T_TX + EN_LEAD + D_i + L + 1 + EN_TAIL
   (EN_TAIL cycles after word L + 1).
#. In every other cycle the element's word is zero and its enable is low.

An element with weight zero is silent for the whole shot: its enable stays low,
its words are zero and it has no L_e. Elements are timed from the one fire cycle,
so the offset from ``trig_o`` to the emission of element e at delay D is
T_TX + EN_LEAD + D / 16 cycles for a waveform whose content starts at sample 0.

The shot ends in cycle E = max(F, L_e over the elements that are not silent) +
T_END, the first cycle after its last enable. It is in progress from cycle t + 1
through E - 1.

Word value
~~~~~~~~~~

With the coefficients c_k = ``InterpCoef[f][k]`` of the shared 16-phase cubic table
(signed 16-bit, 14 fraction bits, Lagrange taps on the nodes -2, -1, 0, 1), word n
of element e is formed at full precision as

   a = c_0 s[n - 2] + c_1 s[n - 1] + c_2 s[n] + c_3 s[n + 1]

   p = w a

   r = floor((p + 2^23) / 2^24)

   word = min(M, max(-M, r)),   M = 2^(DAC_W - 1) - 1

so r is p / 2^24 rounded half up (towards plus infinity), and words are saturated
symmetrically. The DAC code -2^(DAC_W - 1) never appears. A word whose r lies
outside -M .. M is a clipped word. For phase 0 the table gives word n = w s[n] /
1024 rounded, so words -1, L and L + 1 are zero; for any other phase words -1 and
L + 1 can be non-zero.

Sweep
-----

A sweep is SEQ_LEN entries, from position 0 up, of the active one of two sequence
tables. The active sweep configuration (``SWEEP_ACTIVE``) gives the table, SEQ_LEN
and the law banks that the sweep may use. Laws are numbered 0 to ``NLAW`` - 1, and
the top bit of a law index is its bank (0 bank A, 1 bank B).

Each entry is fetched before its shot. A fetch is issued in cycle b, reads the
sequence entry and the law, and resolves every element's delay, weight and
descriptor, with the table, banks and descriptors active in cycle b + 1. From
cycle b + T_FETCH the entry is ready, and the next accepted trigger fires it.
The fetch of the next entry is issued in the cycle in which an entry is
consumed, so that it runs while the shot plays. An entry is consumed:

* in its fire cycle F, when it is fired;
* in cycle a of a watchdog, when its shot is abandoned;
* in cycle b + T_FETCH, when its law lies in a bank that the configuration does
  not allow. The entry is then skipped (ERR.BANK, ``CNT_SKIPPED``), nothing is
  loaded and no shot is fired for it.

The first fetch of a run is issued in cycle x of the arm, for position 0.

The sweep ends in the cycle in which its last entry (position SEQ_LEN - 1) is
consumed, and counts in ``CNT_SWEEPS`` and IRQ.SWEEP_END in that cycle. A disarm or
an abort acted on in the cycle in which an entry is consumed wins: no fetch is
issued and the sweep does not end, so neither ``CNT_SWEEPS`` nor IRQ.SWEEP_END
counts it. ``CTRL.CONTINUOUS`` is sampled in the cycle in which the sweep ends. With it clear, the block disarms in
that cycle (ARMED reads 0 from the next) and the last shot plays to its end. With
it set, the fetch of position 0 of the next sweep is issued in that same cycle.

Sweep boundary
~~~~~~~~~~~~~~

A sweep boundary is a cycle in which the fetch of position 0 is issued: the cycle
x of an arm, and the end of a continuous sweep. A pending swap and a pending
commit apply in the boundary cycle b itself, so the fetch of position 0 already
reads the new table and bank and resolves the new descriptors. The shot that is
playing in cycle b keeps its loaded entry and the EN_LEAD, EN_TAIL, ALIGN and
``WDOG`` that it latched in setup.

Triggers
--------

Shots come from the internal PRF timer, with ``CTRL.TRIG_EXT`` clear, or from
``trig_i``. The timer triggers in cycles x + k * ``PRF_PERIOD`` for k >= 1, where x
is the cycle in which the arm is acted on. It counts only while the block is
armed, and at the arm and at each of its own triggers it reloads the
``PRF_PERIOD`` that is active in the next cycle (so a commit applied at the arm
sets the first period). A period of 0 stops it. A trigger falls due at the reloaded
period and comes in the first cycle from then on in which the active ``PRF_PERIOD``
is nonzero, so a period of 0 that becomes active holds back the trigger that is due.
With ``CTRL.TRIG_EXT`` set, ``trig_i`` first high in cycle c (low in cycle c - 1)
gives a trigger in cycle c + 3. ``trig_i`` high in the first cycle after reset counts
as a rising edge in that cycle. ``trig_i`` must be high for at least two cycles of
``clk_i``, and low for at least two cycles before each rising edge.
``CTRL.TRIG_EXT`` of the trigger's own cycle (c + 3 for ``trig_i``) selects the
source. The timer counts and reloads while the block is
armed whatever ``CTRL.TRIG_EXT`` holds, and its triggers count only while it is
selected.

A trigger in cycle t, while the block is armed, has one of three outcomes:

============================================= ========================================
Condition in cycle t                          Outcome
============================================= ========================================
no shot in progress, next entry ready         accepted in cycle t
no shot in progress, next entry not ready     held, not counted, and accepted in the
                                              first cycle in which the entry is ready
a shot in progress                            ``CNT_OVERRUN`` + 1, IRQ.OVERRUN, skipped,
                                              sweep position kept
============================================= ========================================

A held trigger absorbs every further trigger until it is accepted, and is dropped
by a disarm, an abort or the end of a single sweep. A trigger in the cycle in which
a single sweep ends with no shot in progress (its last entry abandoned or skipped)
is dropped and not counted. Triggers while disarmed, and in
the cycle x in which an arm, disarm or abort is acted on, are ignored. Since the
first fetch of a run is issued in the arm's cycle x, a trigger right after an arm
is accepted at the latest in cycle x + T_FETCH, which is ``NCH`` / 4 + 11 cycles
after the arm.

Shot period
~~~~~~~~~~~

Let W be the largest D_i + L over the elements that are not silent. With ALIGN
clear, a shot whose trigger is accepted in cycle t ends in cycle

   E = t + T_SETUP + T_TX + EN_LEAD + EN_TAIL + W + 3

(the shot window, t + 1 to E - 1), or in t + T_SETUP + 1 + T_END when every
element is silent, and the fetch of the next entry makes it ready
in cycle t + T_SETUP + 1 + T_FETCH. Back-to-back shots lose no cycle at the
shortest shot period

   P_min = max(T_SETUP + T_TX + EN_LEAD + EN_TAIL + W + 3, T_SETUP + 1 + T_FETCH)

which is W + 19 + EN_LEAD + EN_TAIL at the default build whenever W is 13 or more.
A trigger P_min cycles after the previous accepted one is accepted at once. With
ALIGN set, regular strobes and a period that is a multiple of ``CPS``, every shot
waits the same number of cycles u (0 to ``CPS`` - 1) for its strobe, and the
shortest period is the smallest multiple of ``CPS`` at or above P_min + u.

Disarm, abort and watchdog
--------------------------

``CMD.DISARM`` clears ARMED from x + 1. The shot in progress plays to its end and a
fetch in progress runs to its end, then the block is idle. The next arm starts a
new sweep at position 0. Only an armed block consumes entries, so a shot that
fires or is abandoned after the disarm issues no fetch and ends no sweep, and a
fetch that ends while the block is disarmed only ends BUSY. It makes no entry
ready, skips nothing and counts nothing.

``CMD.ABORT`` acted on in cycle x ends the shot in progress in cycle x. A shot
still in setup or waiting for its strobe never fires. A shot with F = x has fired
(``trig_o`` high in x, counted in ``CNT_SHOTS``). From cycle x + 1, every
``tx_en_o`` bit is low and every word is zero until the next shot. The abort also
ends the sweep (no IRQ.SWEEP_END), drops a held trigger, disarms the block (ARMED
reads 0 from x + 1) and sets IRQ.ABORT_END in cycle x, whether or not a shot was
in progress. A fetch in progress runs to its end and loads nothing that a later
run uses, because the next arm fetches position 0 again.

With ALIGN set and ``WDOG`` nonzero, a shot that sees no strobe in cycles
t + T_SETUP to t + T_SETUP + ``WDOG`` - 1 is abandoned in cycle
a = t + T_SETUP + ``WDOG``. It never fires and ends in cycle a, ERR.WDOG is set in
a, and its entry is consumed in a, so the sweep position advances. A strobe in
cycle a is too late for it.

Registers
---------

The register slave is the one of the TFM engine and behaves exactly as there. It
serves one transaction at a time. AW and W may arrive in either order, and a write
is served once both have been taken. The READY outputs depend on the slave's own
state only. While it is idle, AWREADY and WREADY are high until their channel has
been taken, and ARREADY is high while neither AW nor W of a write has been taken.
All three are low from the cycle in which a transaction is served until its B or R
handshake. When the later handshake of a write and the AR handshake complete in
the same cycle, the write is served first and the read two cycles after the
write's B handshake (in h + 4 when BREADY is high in h + 2).

Let h be the cycle in which the later of the AW and W handshakes completes. The
write is served in cycle h + 1 and changes the register at the end of h + 1, so
the new value acts from h + 2 and ``BVALID`` rises in h + 2. A read whose AR
handshake completes in cycle a is served in a + 1 (or as above when it meets a
write), returns the state of that cycle and raises ``RVALID`` in the cycle after.
Two served transactions are always at least three cycles apart. Address bits 1:0
are ignored. Partial ``wstrb`` is allowed on registers (bytes not enabled keep
their value) and refused on the data ports ``LAW_DATA``, ``SEQ_DATA`` and
``WAVE_DATA``. A write to a read-only register has no effect and gets OKAY. A CMD
write acts only when ``wstrb[0]`` is set. SLVERR has no side effect but ERR.WAVE
where that is stated, and a read that gets SLVERR returns 0.

================================ ==================================================
Write                            Takes effect
================================ ==================================================
CTRL, IRQ_ENABLE, SWEEP_NEXT,    from cycle h + 2
LAW_ADDR, SEQ_ADDR, WAVE_ADDR
CMD ARM, DISARM, ABORT           acted on in cycle x = h + 2; STATUS shows the
                                 result from h + 3
CMD COMMIT, SWAP                 pending from h + 2, applied or refused in cycle c
W1C bits                         clear from h + 2; an event in cycle h + 1 leaves
                                 its bit set
RC counters                      from h + 2 the count of events in cycles h + 1
                                 and later
shadowed settings, descriptors   read back from h + 2; active from c + 1 of the
                                 next commit applied with c >= h + 2
LAW_DATA, SEQ_DATA, WAVE_DATA    memory written at the end of h + 1 (see `Memory
                                 ports`_)
================================ ==================================================

A commit or swap applies in the first cycle c >= h + 2 that is a sweep boundary or
in which the block is idle (ARMED and BUSY both 0). So firmware that works on an
idle block sees it applied in h + 2. When a COMMIT or SWAP is written in the cycle
of a boundary (h + 1 = b) it misses that boundary and waits for the next, while one
with h + 2 = b applies in b. A second request of a kind that is already pending
leaves one pending.

A commit checks the shadowed descriptors of cycle c: every descriptor w < ``NWAVE``
must have 1 <= LENGTH <= ``WAVE_DEPTH`` and 4 START_ROW + LENGTH <= ``WAVE_DEPTH``.
When one fails, the commit is refused in cycle c (ERR.COMMIT_REFUSED) and every
active setting stays. A swap checks ``SWEEP_NEXT`` of cycle c: SEQ_LEN must lie in 1
.. 2 ``NLAW`` and BANKS must not be 0. When it fails, the swap is refused in cycle c
(ERR.SWAP_REFUSED) and the active configuration stays. An applied swap copies
``SWEEP_NEXT`` into ``SWEEP_ACTIVE``, and an applied commit copies every shadowed
setting and descriptor into the active set. Both take effect from c + 1.

When ARM, DISARM and ABORT are written together, ABORT wins over DISARM and DISARM
over ARM. An ARM acted on while the block is armed or busy is refused
(ERR.ARM_REFUSED) and changes nothing.

Status events
~~~~~~~~~~~~~

Every event below is counted, or sets its bit, at the end of the cycle given, so a
read served in the next cycle sees it.

=============================== ============================================ =======================
Event                           Cause                                        Cycle
=============================== ============================================ =======================
``CNT_SHOTS``                   a shot fires                                 F
``CNT_OVERRUN``, IRQ.OVERRUN    a trigger while a shot is in progress        the trigger cycle
``CNT_SWEEPS``, IRQ.SWEEP_END   the last entry of a sweep is consumed        that cycle
``CNT_SKIPPED``, ERR.BANK       an entry is skipped                          b + T_FETCH
``CNT_CLIPPED``, ERR.CLIP       a shot ends in which a word was clipped      E
IRQ.COMMIT                      a commit applies or is refused               c
IRQ.SWAP                        a swap applies or is refused                 c
IRQ.ABORT_END                   ``CMD.ABORT`` acted on                       x
ERR.STROBE                      a strobe fewer than ``CPS`` cycles after the that strobe's cycle
                                previous one
ERR.WDOG                        a shot is abandoned                          a
ERR.WAVE                        a ``WAVE_DATA`` access refused because the   h + 1
                                block is armed or busy
ERR.COMMIT_REFUSED              a commit fails its check                     c
ERR.SWAP_REFUSED                a swap fails its check                       c
ERR.ARM_REFUSED                 an arm while armed or busy                   x
IRQ.ERROR                       an ERR bit that reads 0 is set               the same cycle
=============================== ============================================ =======================

When a clearing write is served in the same cycle as an event, the event wins: the
bit stays set, or the counter restarts at 1. ERR.STROBE is checked on every strobe,
armed or not, and the first strobe after reset is never in error. The strobe check
does not move any shot, whose timing follows the strobes as they come. A clipped
shot counts once however many of its words were clipped. A shot ended by an abort is
never counted as clipped and does not set ERR.CLIP.

Control and status
~~~~~~~~~~~~~~~~~~

======= ============== ====== ============================================================
Offset  Name           Access Fields
======= ============== ====== ============================================================
0x000   ID             RO     0x4E505458
0x004   PARAM0         RO     7:0 NCH, 11:8 CPS, 15:12 DAC_W
0x008   PARAM1         RO     3:0 log2 WAVE_DEPTH, 7:4 log2 NWAVE, 11:8 log2 NLAW
0x00C   PARAM2         RO     7:0 T_SETUP, 15:8 T_TX, 23:16 T_FETCH
0x010   CTRL           RW     0 TRIG_EXT, 1 CONTINUOUS (reset 0)
0x014   CMD            WO     0 ARM, 1 DISARM, 2 ABORT, 3 COMMIT, 4 SWAP; reads 0
0x018   STATUS         RO     0 ARMED, 1 BUSY, 2 NEXT_READY, 3 HELD, 4 COMMIT_PENDING,
                              5 SWAP_PENDING, 9:8 PHASE, 24:16 POS
0x01C   ERR            W1C    0 STROBE, 1 WDOG, 2 WAVE, 3 COMMIT_REFUSED, 4 SWAP_REFUSED,
                              5 BANK, 6 CLIP, 7 ARM_REFUSED
0x020   IRQ_STATUS     W1C    0 SWEEP_END, 1 ERROR, 2 OVERRUN, 3 COMMIT, 4 SWAP,
                              5 ABORT_END
0x024   IRQ_ENABLE     RW     as IRQ_STATUS, reset 0
0x040   CNT_SHOTS      RC     shots fired
0x044   CNT_OVERRUN    RC     triggers skipped while a shot was in progress
0x048   CNT_SWEEPS     RC     sweeps ended (not by an abort)
0x04C   CNT_SKIPPED    RC     entries skipped for their bank
0x050   CNT_CLIPPED    RC     shots with at least one clipped word
0x080   SWEEP_NEXT     RW     0 TABLE, 2:1 BANKS (bit 1 bank A, bit 2 bank B), 25:16 SEQ_LEN
                              (reset table 0, banks A and B, SEQ_LEN 1)
0x084   SWEEP_ACTIVE   RO     as SWEEP_NEXT, the configuration in use (same reset)
======= ============== ====== ============================================================

STATUS fields read as follows.

* ARMED is 1 from x + 1 of an accepted arm. It is 0 from x + 1 of a disarm or an
  abort, and from the cycle after the end of a single sweep.
* BUSY is 1 while a shot is in progress (t + 1 to E - 1) or a fetch is in progress
  (b + 1 to b + T_FETCH - 1).
* NEXT_READY is 1 from b + T_FETCH of a fetch that loaded an entry while the
  block is armed, and 0 from the cycle after that entry is fired or abandoned, and
  from x + 1 of a disarm or an abort.
* HELD is 1 while a trigger is held.
* COMMIT_PENDING and SWAP_PENDING are 1 from h + 2 of the request through c, and
  0 from c + 1.
* PHASE is 1 (setup) from t + 1 to t + T_SETUP, 2 (wait) from t + T_SETUP + 1 to
  F - 1, 3 (play) from F to E - 1, and 0 otherwise.
* POS is the sweep position of the entry fetched or ready. It advances by one,
  modulo SEQ_LEN, in the cycle after an entry is consumed, and is 0 after an arm,
  a disarm, an abort, the end of a single sweep and a reset.

Counters are 32 bits and saturate. RC means read-only and cleared whole by any
write to its address, whatever ``wstrb`` holds. W1C bits clear per enabled byte.
``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE.

Shadowed settings
~~~~~~~~~~~~~~~~~

========== ============== ============================================== ====================
Offset     Name           Fields                                         Reset
========== ============== ============================================== ====================
0x100      PRF_PERIOD     31:0 timer period in cycles, 0 stops it        0
0x104      ALIGN          0 fire on the strobe                           1
0x108      EN_LEAD        5:0 cycles of enable before word -1            0
0x10C      EN_TAIL        5:0 cycles of enable after word L + 1          0
0x110      WDOG           31:0 strobe watchdog in cycles, 0 disables     4096
0x140+4w   DESC[w]        12:0 LENGTH, 25:16 START_ROW, w < ``NWAVE``    ``WAVE_DEPTH``, row 0
========== ============== ============================================== ====================

Fields read back as stored, with the other bits reading 0. Descriptors at or above
``NWAVE`` are unmapped. Every setting is active as it was reset until the first
commit applies.

Memory ports
------------

The law memory, the sequence tables and the waveform memories are reached through
an address register and a data port each. Every access to a data port that gets
OKAY advances its address register by one, as given below, and an access that gets
SLVERR leaves it. The data ports read from a copy of the addressed row, which the
block refreshes after every access to the port or its address register, so a read
always returns the memory's contents as of the previous served transaction.

====== ============ ====== =================================================================
Offset Name         Access Fields
====== ============ ====== =================================================================
0x200  LAW_ADDR     RW     6:0 ELEMENT, 15:8 LAW (bits at or above log2 ``NLAW`` read 0);
                           reset 0
0x204  LAW_DATA     RW     30:27 WAVE, 26:16 WEIGHT (signed), 15:0 DELAY; bit 31 reads 0
0x208  SEQ_ADDR     RW     8:0 ENTRY (bits at or above log2 (2 ``NLAW``) read 0), 16 TABLE;
                           reset 0
0x20C  SEQ_DATA     RW     7:0 LAW (bits at or above log2 ``NLAW`` read 0), 11:8 SELECT
0x210  WAVE_ADDR    RW     10:0 WORD (bits at or above log2 (``WAVE_DEPTH`` / 2) read 0),
                           22:16 ELEMENT, 31 BROADCAST; reset 0
0x214  WAVE_DATA    RW     15:0 sample 2k, 31:16 sample 2k + 1 of word k
====== ============ ====== =================================================================

Law memory
~~~~~~~~~~

``LAW_DATA`` is the entry of element ELEMENT in law LAW. A weight of -1024 is
stored as written and acts as -1024. The law memory holds four entries a row
(elements 4g to 4g + 3) and has no write mask, so a row is assembled in a staging
register: a write to ``LAW_DATA`` places the entry in slot ELEMENT mod 4 of the
staging register, and the write to slot 3 writes all four slots to the row of
elements 4g to 4g + 3 of law LAW. Firmware writes the four entries of a group in
one pass, because a slot keeps the last entry written to it, whatever its law or
group. After each access ELEMENT advances by one, and from ``NCH`` - 1 it returns to
0 and LAW advances by one, modulo ``NLAW``. So a whole law, or all laws of a bank,
load in one stream of writes after one ``LAW_ADDR`` write.

An access to ``LAW_DATA`` gets SLVERR when ELEMENT is ``NCH`` or more, or when the
law's bank is in use: the block is armed or busy, and BANKS of ``SWEEP_ACTIVE``
includes the bank. Reads and writes are refused alike.

Sequence tables
~~~~~~~~~~~~~~~

Each of the two tables holds 2 ``NLAW`` entries. ``SEQ_DATA`` is entry ENTRY of table
TABLE, and ENTRY advances by one after each access, modulo 2 ``NLAW``. An access gets
SLVERR when its table is in use: the block is armed or busy and TABLE equals the
table of ``SWEEP_ACTIVE``.

Waveform memories
~~~~~~~~~~~~~~~~~

Word k of element ELEMENT holds samples 2k and 2k + 1, each a DAC_W-bit two's
complement value in the low bits of its half. Bits of a half above ``DAC_W`` are
ignored on a write, and a read returns each sample sign-extended to 16 bits. A
memory row holds four samples (words 2r and 2r + 1 of row r) and has no write mask.
A write of an even word places it in a staging register, and a write of an odd
word 2r + 1 writes row r with the staged word as samples 4r and 4r + 1. With
BROADCAST set, the odd write writes the row into every element's memory at once,
so a common waveform loads in ``WAVE_DEPTH`` / 2 writes. WORD advances by one after
each access, modulo ``WAVE_DEPTH`` / 2.

A ``WAVE_DATA`` access gets SLVERR and sets ERR.WAVE when the block is armed or busy,
whatever its ELEMENT, BROADCAST and ``wstrb``. On an idle block it gets SLVERR
without ERR.WAVE when ELEMENT is ``NCH`` or more and BROADCAST is clear, and a read
gets SLVERR when BROADCAST is set.

Requests that meet
------------------

=============================================== =============================================
Case                                            Outcome
=============================================== =============================================
COMMIT or SWAP served in a boundary cycle b     pending from b + 1, applies at the next
(h + 1 = b)                                     boundary or when the block is idle
COMMIT or SWAP pending in a boundary cycle      applies in b, before the fetch of position 0
ABORT acted on in the fire cycle F              the shot has fired and counts in
                                                ``CNT_SHOTS``; words and enables are zero
                                                from F + 1; no fetch, no sweep end (no
                                                ``CNT_SWEEPS``, no IRQ.SWEEP_END)
DISARM acted on in the cycle an entry is        no fetch and no sweep end
consumed
trigger in the cycle E in which a shot ends     accepted when the next entry is ready,
                                                otherwise held
DISARM or ABORT and a trigger in cycle x        the trigger is ignored
ARM and a trigger in cycle x                    the trigger is ignored; the timer's first
                                                trigger is x + ``PRF_PERIOD``
clearing write served in the cycle of its event the event wins
law, sequence or waveform access served in the  checked against the configuration of cycle c
cycle c in which a swap applies                 (the old one), and written in c, so the fetch
                                                of position 0 sees a write it allowed
ARM, DISARM and ABORT in one write              ABORT wins over DISARM, DISARM over ARM
=============================================== =============================================

Errors
------

============================================ =========================================================
Case                                         Outcome
============================================ =========================================================
trigger while a shot is in progress          ``CNT_OVERRUN`` + 1, IRQ.OVERRUN, trigger skipped,
                                             sweep position kept
trigger while the next entry is not ready    held, not counted, accepted in the cycle the entry
                                             becomes ready (at most T_FETCH after its fetch issue)
strobe fewer than ``CPS`` cycles after the   ERR.STROBE; shot timing follows the strobes as they come
last
no strobe for ``WDOG`` cycles while a shot   shot abandoned in cycle a with no output, ERR.WDOG,
waits to fire                                sweep position advances
waveform access while armed or busy          SLVERR, ERR.WAVE, no change
commit with an invalid descriptor            refused in c, ERR.COMMIT_REFUSED, previous settings kept
swap with SEQ_LEN out of range or no bank    refused in c, ERR.SWAP_REFUSED, configuration kept
swap requested in mid-sweep                  applied at the next sweep boundary
entry whose law lies in a bank that the      skipped in b + T_FETCH, ERR.BANK, ``CNT_SKIPPED`` + 1,
configuration does not allow                 sweep position advances
law or sequence access to a bank or table in SLVERR, no change
use
clipped word                                 ERR.CLIP and ``CNT_CLIPPED`` + 1 at the end of the shot
``CMD.ABORT``                                words and enables zero from x + 1, shot and sweep end,
                                             disarmed, IRQ.ABORT_END
``CMD.DISARM`` in mid-sweep                  the shot finishes, then idle
arm while armed or busy                      refused, ERR.ARM_REFUSED
unmapped address, partial ``wstrb`` on a     SLVERR, no side effect, read data 0
data port
reset                                        words zero and enables low while reset is asserted,
                                             disarmed
============================================ =========================================================
