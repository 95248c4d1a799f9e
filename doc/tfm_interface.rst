TFM engine interface specification
==================================

The TFM engine fires the array one element at a time (full matrix capture),
captures the analytic A-scan of every channel for each transmit, and sums a
total-focusing image on a rectangular pixel grid in the plane of the array.
While the last transmit of a frame is processed, the envelope image leaves on
the image stream. The engine is a block of its own (``npa_tfm_top``) and shares
only the clock, the reset rules, the ADC port format and the support library
with the beamformer. This note specifies what is seen at the ports and
registers, to the bit, so that a model and a testbench can be written from it.

=================== ======= =============================== ==============================
Parameter           Default Range                           Notes
=================== ======= =============================== ==============================
``NCH``             64      16 to 128                       channels and elements
``CLK_PER_SAMPLE``  4       2 to 8                          cycles per ADC strobe (``CPS``)
``ADC_W``           12      10 to 16                        ADC word width
``ASCAN_DEPTH``     2048    512 to 4096, power of two       capture samples per channel
``NPIX_MAX``        65536   4096 to 65536, power of two     pixels of the image memory
=================== ======= =============================== ==============================

=============== =================================== ==============================================
Name            Value                               Meaning
=============== =================================== ==============================================
H               31                                  Hilbert delay in samples
N_H             16                                  Hilbert coefficients q_1, q_3 .. q_31
T_SETUP         64                                  setup cycles after an accepted trigger
T_TX            2                                   fire strobe cycle to the first fire cycle
A               16 + 2 ceil(log2 ``NCH``)           image component width (28 at the default
                                                    build)
=============== =================================== ==============================================

Ports
-----

======================= ====== ====================== ============================================
Port                    Dir    Width                  Description
======================= ====== ====================== ============================================
``clk_i``               in     1                      core clock, 384 MHz in the reference flow
``rst_ni``              in     1                      asynchronous reset, active low
``adc_strobe_i``        in     1                      one sample of every channel this cycle
``adc_data_i``          in     ``NCH`` x ``ADC_W``    two's complement samples, packed
                                                      ``[NCH-1:0][ADC_W-1:0]``, channel i at
                                                      ``[i*ADC_W +: ADC_W]``
``adc_ovr_i``           in     ``NCH``                overrange bit per channel, with the strobe
``fire_o``              out    ``NCH``                pulser fire strobes, active high
``trig_i``              in     1                      external trigger, asynchronous, rising edge
``trig_o``              out    1                      trigger out, high for 16 cycles per shot
``s_axil_*``            in/out AXI4-Lite, 12-bit      register slave, 32-bit data, no PROT, named
                               address                as at the beamformer (``s_axil_awaddr_i``)
``m_img_tdata_o``       out    64                     four 16-bit pixels
``m_img_tuser_o``       out    4                      0 FRAME_START, 1 ROW_START, 2 OVERRANGE,
                                                      3 TRUNCATED
``m_img_tlast_o``       out    1                      last beat of a frame
``m_img_tvalid_o``      out    1
``m_img_tready_i``      in     1
``irq_o``               out    1                      level interrupt
======================= ====== ====================== ============================================

Reset
-----

There is one clock domain. ``rst_ni`` is asserted asynchronously and released
through a two-flop synchronizer, so the internal reset ends on the second
rising edge of ``clk_i`` after ``rst_ni`` rises. While the internal reset is
asserted, no port accepts a transfer: ``s_axil_awready_o``, ``s_axil_wready_o``,
``s_axil_arready_o``, ``s_axil_bvalid_o``, ``s_axil_rvalid_o``, ``m_img_tvalid_o``,
``fire_o``, ``trig_o`` and ``irq_o`` are low, and ADC strobes and trigger edges
are ignored.

Reset returns every register and table to its reset value, empties the output
FIFO and its closing slot, disarms the engine, ends any shot and frame without
a closing beat, and restarts the wall index at zero. The DC estimates restart
at zero and the Hilbert delay line restarts at zero samples. The image memory
and the A-scan RAM keep undefined contents, which no frame reads before writing.
The first cycle after the internal reset ends accepts an AXI transfer, an ADC
strobe and a trigger edge.

Time base
---------

Every accepted ADC strobe gets a wall index W, counted from zero after reset.
A shot fires on a strobe, and the wall index of that strobe is its fire index F.
A shot runs as follows.

#. A trigger is accepted in cycle t when the sequencer is idle and armed.
#. Setup takes T_SETUP cycles. The shot fires on the first strobe in a cycle
   t_F >= t + T_SETUP + 1, so with regular strobes t_F - t lies between
   T_SETUP + 1 and T_SETUP + ``CPS``.
#. Transmit element e fires in cycles t_F + T_TX to
   t_F + T_TX + ``FIRE_WIDTH`` - 1. No other element fires.
#. ``trig_o`` is high in cycles t_F + T_TX to t_F + T_TX + 15 when
   ``CTRL.TRIG_OUT_EN`` is set.
#. Capture sample n, for n from 0 to L - 1, is the analytic sample of wall
   index W = F + S + n, where S is ``START`` and L is ``LENGTH``. Capture needs
   the strobes up to W = F + S + L - 1 + H.
#. Processing forms every pixel of the grid for this transmit, one per cycle,
   as given under `Processing schedule`_.

Channel processing
------------------

Every channel runs on every strobe, armed or not. Let x be the ADC word as a
signed ``ADC_W``-bit number, and x16 = x * 2^(16 - ``ADC_W``), a signed 16-bit
value. With k = ``DC_SHIFT``:

* The DC estimate m is a signed 32-bit accumulator, zero after reset.
* If k = 0, y = x16 and m is not changed.
* Otherwise y = x16 - (m >>> 16), and then m becomes m + ((x16 * 2^16 - m) >>> k).

``>>>`` is an arithmetic shift (floor division by a power of two). y is a signed
17-bit value. With the channel's gain trim g (unsigned 16-bit, 14 fraction bits,
0x4000 is unity), the processed sample is

   z[W] = sat16((y * g + 2^13) >>> 14)

where sat16 saturates to -32768..32767. z[W] of a wall index below zero is 0.

Analytic samples
----------------

The analytic sample of wall index W has two signed 16-bit parts:

   I[W] = z[W]

   Q[W] = sat16((sum over k = 0 .. 15 of q_(2k+1) * (z[W - 2k - 1] - z[W + 2k + 1]) + 2^14) >>> 15)

where q_(2k+1) is ``HILBERT[k]``, signed 16-bit with 15 fraction bits. The sum
is exact. The Hilbert FIR runs on every strobe, so samples before the fire
strobe take part in Q as they were received.

Capture sample n of channel c is (I, Q) of channel c at W = F + S + n. A sample
index j outside 0 .. L - 1 reads as (0, 0).

Grid and delays
---------------

Coordinates are one-way delays in samples (distance times sample rate over
velocity) held as integers with ten fraction bits (Q.10). The grid has ``NX``
columns and ``NZ`` rows. Column j of row y and element r are apart by

   X(i) = ``X_OFF`` + i * ``DX``,   i = j - M r

laterally, where M is ``PITCH_M``, and row y lies at depth

   Z(y) = ``Z0`` + y * ``DZ``.

Both are exact integers in Q.10. The one-way delay and the aperture bit of
lattice index i in row y are

   T(i, y) = floor(sqrt(X(i)^2 + Z(y)^2))

   A(i, y) = 1 when abs(X(i)) * 1024 <= G * Z(y), else 0

where the square root is taken exactly on the Q.20 integer, so T is in Q.10,
and G is ``APERTURE`` (unsigned, ten fraction bits, the inverse of twice the
F-number). The lattice indices used run from -M(``NCH`` - 1) to ``NX`` - 1.

For transmit element e, receive element r and pixel (j, y), the read position
is formed at full precision and rounded once:

   P = T(j - M e, y) + T(j - M r, y) + ``T0`` - 1024 S      (Q.10, signed)

   p16 = (P + 32) >>> 6

   k = p16 >>> 4,   f = p16 AND 15

so k is the first sample of the window and f its phase in 1/16 sample. The
widths hold every value without overflow for every register setting: X in
27 signed bits, Z in 29 bits, X^2 + Z^2 in 60 bits, T in 30 bits and P in 32
signed bits.

The read position of every pair differs from the double-precision round trip
of the programmed grid, sqrt(X_e^2 + Z^2) + sqrt(X_r^2 + Z^2) + T0 - S with the
register values taken as exact, by at most 1/32 + 2^-9 sample.

Pixel sum
---------

Receive lane r contributes to pixel (j, y) of a shot with transmit element e
only when A(j - M e, y) and A(j - M r, y) are both 1. For an active lane, with
capture samples a_k and a_k+1 (I and Q alike) and receive weight w_r
(``RX_WEIGHT[r]``, unsigned 10-bit, 1023 is the largest):

   v = (16 - f) * a_k + f * a_k+1

   u = (v * w_r + 2^13) >>> 14

and u = 0 for an inactive lane. The lane terms are summed exactly over all
``NCH`` lanes to s, and the shot's term is

   t = (s * w_e + 2^9) >>> 10

with w_e = ``TX_WEIGHT[e]``. The image holds, per pixel and part, the exact sum
of t over the transmits of the frame, in A signed bits, which no setting can
overflow.

Output pixels
-------------

After the last transmit of a frame, each pixel (I_img, Q_img) leaves as

   mag = floor(sqrt(I_img^2 + Q_img^2))

   pix = min(65535, (mag + 2^(s - 1)) >> s) for s > 0, and min(65535, mag) for s = 0

with s = ``OUT_SHIFT``. Pixels are unsigned 16-bit.

Image stream
------------

A frame of NX x NZ pixels leaves as NX x NZ / 4 beats, row by row from row 0,
columns in order. Beat b of a row holds columns 4b to 4b + 3, column 4b + i in
``tdata[16i +: 16]``. TUSER bits:

=========== ==========================================================
Bit         Set on
=========== ==========================================================
FRAME_START the first beat of a frame
ROW_START   the first beat of every row, the first beat of a frame too
OVERRANGE   the last beat, when any channel had its overrange bit set on
            a strobe with W from F + S to F + S + L - 1 of any shot of
            the frame; 0 on a closing beat
TRUNCATED   the closing beat of a frame cut short
=========== ==========================================================

``tlast`` is high on the last beat of a frame and on a closing beat, and low
whenever ``tvalid`` is low. A closing beat has zero pixels and TUSER
TRUNCATED alone. Once ``tvalid`` is high it stays high with the same beat until
``tready`` takes it.

The output FIFO holds 512 beats. During the last transmit pixel issue waits at
the credit gate of `Processing schedule`_, so a stall of any length pauses
processing and loses no pixel. The shot then stays busy, and triggers
that come meanwhile are overruns.

Shots and frames
----------------

A frame is ``TX_COUNT`` transmits. Transmit n of the frame (n from 0) fires
element ``TX_FIRST`` + n * ``TX_STRIDE``. The first transmit writes its terms
into the image memory and the others add theirs, so nothing is cleared between
frames.

Shots come from the internal timer, with ``CTRL.TRIG_EXT`` clear, or from
``trig_i``. The internal timer triggers in cycles x + k * ``SHOT_PERIOD`` for
k >= 1, where x is the cycle in which the arm is acted on; a ``SHOT_PERIOD`` of
0 stops it. With ``CTRL.TRIG_EXT`` set, ``trig_i`` first high in cycle c gives a
trigger in cycle c + 3. A trigger is accepted when the engine is armed and no
shot is in progress. A trigger while a shot is in progress is lost, counts in
``CNT_OVERRUN`` and sets IRQ.OVERRUN, and the transmit position is kept, so a
frame still covers its whole list. Triggers while disarmed, and in the cycle an
arm, disarm or abort is acted on, are ignored.

The timer counts only while the engine is armed. It reloads ``SHOT_PERIOD`` at
the arm and at each of its triggers, and gives its next trigger in the first
cycle at least that many cycles later in which the active ``SHOT_PERIOD`` is
nonzero. So a nonzero period committed while armed takes effect after the next
timer trigger, and a period of 0 holds back the trigger that falls due. An arm
acted on while the engine is already armed restarts the timer, also when it is
refused for a ``TX_COUNT`` of zero. The external trigger passes a two-flop
synchronizer, and ``trig_i`` high in the first cycle after reset counts as a
rising edge in that cycle. ``trig_i`` must be high for at least two cycles of
``clk_i``, and low for at least two cycles before each rising edge.

With ``CTRL.CONTINUOUS`` clear, an armed engine runs one frame and then
disarms. With it set, frames follow one another while armed. ``CMD.DISARM``
lets the current frame finish. It clears ARMED at once when no frame is in
progress, and otherwise at the end of the frame, so the frame still accepts the
triggers of its remaining shots. An accepted arm cancels a DISARM of the frame
in progress. ``CONTINUOUS`` is sampled in the cycle t_end
of the last shot of each frame. An arm acted on in mid-frame does not outlast
that frame when ``CONTINUOUS`` is clear.

The settings active in cycle t + 1 of the first shot must hold a nonzero
``TX_COUNT``. A commit can make it zero while the engine is armed, and then the
frame ends in cycle t + 1 without firing, the engine disarms and
ERR.ARM_REFUSED is set.

A shot passes through its phases as follows, with d the cycle in which the
last row of the capture is written:

=========== =========================== ==============================================
PHASE       Cycles                      Notes
=========== =========================== ==============================================
1 setup     t + 1 to t_F                includes the wait for the fire strobe
2 capture   t_F + 1 to d
3 process   d + 1 to t_end
0 idle      otherwise                   also between the shots of a frame
=========== =========================== ==============================================

The strobe watchdog is loaded from ``WDOG`` at the accepted trigger and at
every strobe. It fires in cycle u + ``WDOG``, where u is the later of t and the
cycle of the last strobe, when that cycle is still in setup or capture, no
strobe comes in it and the capture has not ended in it. The shot and the frame
then end in that cycle as for an abort acted on in it. ``fire_o`` and ``trig_o``
go low in the cycle after an abort or a watchdog is acted on, even in the middle
of a pulse. ERR.STROBE is checked on every strobe, armed or not, with the first
strobe after reset never in error.

A shot is in progress from cycle t + 1 of its accepted trigger to its end
cycle t_end. A shot that is not the last of its frame ends when its last
pixel has been added into the image memory. The last shot ends in the cycle
after the last beat of the frame has been written into the output FIFO. A frame is in
progress from cycle t + 1 of its first shot to t_end of its last.

Processing schedule
-------------------

Processing takes rows in order and the columns of a row in order, one pixel
per cycle. A pixel issues in the cycle in which the delay generator takes it
into its pipeline, and every time below counts from that cycle. The one-way
delays of a row are formed in lattice order, from index -M(``NCH`` - 1) to
NX - 1, by one of two entry pipelines, which take the rows in turn. A pipeline
loads its row in the cycle in which the other one issues column 0 of the row
before, forms the M(``NCH`` - 1) entries left of column 0 in the cycles after
that, and issues its own column 0 no earlier than the next cycle. Row 0 is
loaded D_SETUP cycles after the fire strobe, while capture runs.

Let g_0 be the cycle in which pixel (0, 0) issues. While the credit gate of the
last transmit does not pause, pixel (j, y) issues in cycle

   g_0 + y * T_ROW + j,   with   T_ROW = max(NX, M(``NCH`` - 1) + 1)

so rows follow each other without a gap when NX >= M(``NCH`` - 1) + 1, and a
narrower grid leaves T_ROW - NX idle cycles after each row. Processing starts
in cycle t_P = t_F + (S + L - 1 + H) * ``CPS`` + T_CAP with regular strobes,
and pixel (0, 0) issues in

   g_0 = max(t_P, t_F + D_SETUP + M(``NCH`` - 1) + 1)

The second term decides only for a short capture on a wide array. For example
at ``NCH`` 128 with M = 4, the first pixel can issue 546 cycles after the fire
strobe, whereas a capture of L = 64 at ``CPS`` 2 ends after 188 cycles. With the
stream ready, the shot that fires in cycle t_F ends in cycle

   t_end = g_0 + (NZ - 1) * T_ROW + NX - 1 + T_PROC

(T_PROC_LAST in place of T_PROC for the last shot of a frame), where D_SETUP,
T_CAP, T_PROC and T_PROC_LAST are the pipeline constants of
`Timing constants`_. A trigger in cycle t_end + 1 or later is accepted, so the
shortest shot period at which no trigger is lost is

   T_SHOT_MIN = T_SETUP + ``CPS`` + max((S + L - 1 + H) * ``CPS`` + T_CAP, D_SETUP + M(``NCH`` - 1) + 1) + (NZ - 1) * T_ROW + NX + T_PROC_LAST

exact for the worst strobe phase.

During the last transmit the pixels issue in groups of four, the columns 4b to
4b + 3 of a row. The credit gate holds only the first pixel of a group, and the
other three follow it in the next three cycles. A group issues only in a cycle
in which fewer beats are committed to the output than the FIFO holds. The
committed beats are those in the output FIFO and its closing slot, and one for
each group issued in an earlier cycle whose beat has not yet been written. A
group's beat is written T_PROC_LAST - 1 cycles after its last pixel issues, and
a beat taken by the stream in cycle c leaves the count in cycle c + 1. An abort
removes from the count the groups whose pixels it discards. A pause of the gate
delays that group and the pixels after it. The entries of the next row are
still formed during a pause, so a pause never adds a prefill.

Timing constants
~~~~~~~~~~~~~~~~

=========== ================================= ================================================
Name        Value                             Meaning
=========== ================================= ================================================
D_SETUP     ceil(log2 ``NCH``) + 30           fire strobe to the load of row 0 (36 at the
                                              default build)
T_CAP       ``CPS`` + 10 +                    last capture strobe (W = F + S + L - 1 + H) to
            ceil(log2 ceil(16 / ``CPS``))     t_P (16 at the default build)
T_PROC      ceil(log2 ``NCH``) + 47           last pixel issued to the end of a shot that is
                                              not the last of its frame (53 at the default
                                              build)
T_PROC_LAST 3 ceil(log2 ``NCH``) + 72         last pixel issued to the end of the last shot of
                                              a frame, with the stream ready (90 at the
                                              default build)
=========== ================================= ================================================

T_CAP is the capture latency to the last row written (``CPS`` + 9 +
ceil(log2 ceil(16 / ``CPS``)) cycles) and one cycle of the sequencer. T_PROC
and T_PROC_LAST grow with the adder trees and, for the last shot, with the
magnitude, whose width follows A.

T_SHOT_MIN uses the larger T_PROC_LAST, so a timer at that period loses no
trigger in any shot of the frame.

Errors and early ends
---------------------

================================================ =====================================================
Case                                             Outcome
================================================ =====================================================
trigger while a shot is in progress              ``CNT_OVERRUN`` + 1, IRQ.OVERRUN, trigger dropped,
                                                 transmit position kept
strobe fewer than ``CPS`` cycles after the last  ERR.STROBE; the frame keeps its framing, its content
                                                 is not specified, and neither is the DC estimate of
                                                 any channel from then on until a reset
no strobe for ``WDOG`` cycles from the accepted  ERR.WDOG; the shot and the frame end as for an abort,
trigger to the end of capture                    and the engine disarms
``CMD.ABORT``                                    the shot and the frame end, the engine disarms,
                                                 IRQ.ABORT_END
commit with an invalid grid or list              refused, ERR.COMMIT_REFUSED, previous settings kept
arm with a ``TX_COUNT`` of zero                  refused, ERR.ARM_REFUSED
``CMD.DISARM`` in mid-frame                      the frame finishes, then the engine is idle
unmapped address, or partial ``wstrb`` on a      SLVERR, no side effect, read data 0
table
reset in mid-traffic                             ``m_img_tvalid_o`` low at once, FIFO empty, disarmed
================================================ =====================================================

A frame that ends early is judged by whether any beat of it has been written
into the output FIFO. If none has, the frame is dropped, counts in
``CNT_DROPPED``, sets IRQ.DROP, and nothing of it appears on the stream. If one
has, every pixel still in flight is discarded and a closing beat is queued
behind the beats already written. The closing beat waits in a slot outside the
FIFO, so it never needs a free FIFO entry at the moment of the abort, and it
counts as the frame's last beat for ``CNT_FRAMES`` and IRQ.FRAME_END. The beats
before it are a prefix of the frame as it would have been.

An abort acted on in the cycle in which the last beat of a frame is written
into the output FIFO, or in t_end of the last shot, meets a frame that is
already complete. The frame leaves whole and counts once in ``CNT_FRAMES``, and
no closing beat, drop or IRQ.DROP follows. The abort still disarms the engine
and sets IRQ.ABORT_END.

The image memory may still complete a row write in the cycle in which an abort
is acted on, so after an abort it holds partial sums of the ended frame. No
later frame sees them, because the first transmit of every frame adds to zero
and writes each row of its grid before a later transmit reads it.

Registers
---------

The register slave serves one transaction at a time. AW and W may arrive in
either order, and a write is served once both have been taken. The READY
outputs depend on the slave's own state only, never on a VALID in the same
cycle. While the slave is idle, AWREADY and WREADY are high until their channel
has been taken, and ARREADY is high while neither AW nor W of a write has been
taken. All three are low from the cycle in which a transaction is served until
its B or R handshake. When the later handshake of a write and the AR handshake
complete in the same cycle, the write is served first and the read is served
two cycles after the write's B handshake. AWREADY and WREADY stay low until
then.

Let h be the cycle in which the later of the AW and W handshakes completes. The
write is served in cycle h + 1. It changes the register at the end of cycle
h + 1, so the new value acts from cycle h + 2, and ``BVALID`` rises in cycle
h + 2. A read whose AR handshake completes in cycle a is served in cycle a + 1
(or as above when it meets a write). It returns the state of the cycle in which
it is served, with ``RVALID`` in the cycle after. Address bits 1:0 are ignored.
Partial ``wstrb`` is allowed on registers (bytes not enabled keep their value)
and refused on tables. A write to a read-only register has no effect and gets
OKAY. A CMD write acts only when ``wstrb[0]`` is set.

========================== =================================================
Write                      Takes effect
========================== =================================================
CTRL, WDOG, IRQ_ENABLE     from cycle h + 2
CMD ARM, DISARM, ABORT     acted on in cycle h + 2; STATUS shows the result
                           from h + 3
CMD COMMIT                 pending from h + 2, applied in cycle c, values
                           from c + 1
W1C bits                   clear from h + 2; an event in cycle h + 1 leaves
                           its bit set
RC counters                from h + 2 the count of events in cycles h + 1
                           and later
shadowed settings, tables  read back from h + 2; active from c + 1 of the
                           next commit that applies with c >= h + 2
========================== =================================================

A commit applies in the first cycle c >= h + 2 in which no frame is in
progress. A shot whose trigger is accepted in cycle t uses the settings active
in cycle t + 1, so a trigger accepted in cycle c of a commit runs with the new
settings, and every frame uses one set of committed settings. The channel
processing of a strobe uses the gain trims and ``DC_SHIFT`` active in the
strobe's cycle, so a strobe in cycle c + 1 or later is processed with the new
values, and a sample received before keeps the values it was formed with, also
where the Hilbert window of a later capture reads it. A commit whose
settings fail the grid check is refused in cycle c instead. The check is made
on the shadowed settings of cycle c, so a shadow write served in cycle c - 1
is checked and applied with them. A second COMMIT while one is pending leaves
one commit pending. When ARM, DISARM and ABORT are written together, ABORT
wins over DISARM and DISARM over ARM. An arm written while a commit is pending
is held and acted on in cycle c + 1, after the commit applies or is refused, so
triggers are ignored in cycle c + 1 and not in the cycle in which the arm was
held. A DISARM or ABORT cancels a held arm.

Status events
~~~~~~~~~~~~~

Every event below is counted, or sets its bit, at the end of the cycle given,
so a read served in the next cycle sees it. Here t is the cycle of the accepted
trigger, t_F the fire strobe cycle, h the write cycle defined above, c the
cycle in which a commit applies or is refused, x the cycle in which an arm,
disarm or abort is acted on, and t_end the end of a shot.

=============================== ======================================== =========================
Event                           Cause                                    Cycle
=============================== ======================================== =========================
``CNT_SHOTS``                   a shot fires                             t_F
``CNT_OVERRUN``, IRQ.OVERRUN    a trigger while a shot is in progress    the trigger cycle
``CNT_FRAMES``, IRQ.FRAME_END   the last beat of a frame written into    t_end of the last shot
                                the output FIFO                          (the cycle after the write)
``CNT_FRAMES``, IRQ.FRAME_END   a frame ended early after a beat was     x + 2 of the abort or
                                written, closing beat queued             watchdog
``CNT_DROPPED``, IRQ.DROP       a frame ended early with no beat written x + 2 of the abort or
                                                                         watchdog
IRQ.COMMIT                      a commit applies or is refused           c
IRQ.ABORT_END                   ``CMD.ABORT`` acted on, whether or not   x
                                a frame was in progress
ERR.STROBE                      a strobe fewer than ``CPS`` cycles after that strobe's cycle
                                the previous one
ERR.OVERRANGE, ``OVR_CH``       a strobe with any ``adc_ovr_i`` bit high that strobe's cycle
ERR.WDOG                        the strobe watchdog fires                u + ``WDOG`` (see
                                                                         `Shots and frames`_)
ERR.COMMIT_REFUSED              a commit fails the grid check            c
ERR.ARM_REFUSED                 an arm acted on with a ``TX_COUNT`` of   x, or t + 1 of a frame
                                zero                                     with a ``TX_COUNT`` of 0
IRQ.ERROR                       an ERR bit that reads 0 is set           the same cycle
=============================== ======================================== =========================

When a clearing write is served in the same cycle as an event, the event wins:
the bit stays set, or the counter restarts at 1.

Control and status
~~~~~~~~~~~~~~~~~~

======= ================ ====== ========================================================
Offset  Name             Access Fields
======= ================ ====== ========================================================
0x000   ID               RO     0x4E505401
0x004   PARAM0           RO     7:0 NCH, 11:8 CPS, 16:12 ADC_W
0x008   PARAM1           RO     4:0 log2 ASCAN_DEPTH, 12:8 log2 NPIX_MAX
0x00C   PARAM2           RO     7:0 H, 15:8 T_SETUP
0x010   CTRL             RW     0 TRIG_EXT, 1 CONTINUOUS, 2 TRIG_OUT_EN (reset 0)
0x014   CMD              WO     0 ARM, 1 DISARM, 2 ABORT, 3 COMMIT; reads 0
0x018   STATUS           RO     0 ARMED, 2:1 PHASE, 3 IN_FRAME, 4 COMMIT_PENDING,
                                5 OUT_EMPTY, 23:16 TX_INDEX
0x01C   ERR              W1C    0 STROBE, 1 OVERRANGE, 2 WDOG, 3 COMMIT_REFUSED,
                                4 ARM_REFUSED
0x020   IRQ_STATUS       W1C    0 FRAME_END, 1 ERROR, 2 OVERRUN, 3 DROP, 4 COMMIT,
                                5 ABORT_END
0x024   IRQ_ENABLE       RW     as IRQ_STATUS, reset 0
0x030   OVR_CH0..3       W1C    sticky overrange of channels 32w to 32w + 31
0x040   CNT_FRAMES       RC     frames whose last or closing beat was written
0x044   CNT_SHOTS        RC     shots fired
0x048   CNT_OVERRUN      RC     triggers lost while a shot was in progress
0x04C   CNT_DROPPED      RC     frames dropped whole
0x064   WDOG             RW     31:0 strobe watchdog in cycles, 0 disables (reset 4096)
======= ================ ====== ========================================================

STATUS fields read as follows. ARMED is set from x + 1 of an accepted arm and
cleared from x + 1 of an abort or of a disarm outside a frame, and from
t_end + 1 of the last shot of a frame that ends the run. PHASE follows the
table in `Shots and frames`_. IN_FRAME is 1 from t + 1 of the first shot to
t_end of the last shot. COMMIT_PENDING is 1 from h + 2 of a COMMIT to c.
TX_INDEX is the position in the transmit list of the shot in progress, or of
the next shot when none is. It advances at t_end + 1 of each shot and returns
to 0 when the frame ends. OUT_EMPTY is 1 when the output FIFO and the closing
slot are empty. Counters
are 32 bits and saturate. RC means read-only, cleared whole by any write to its
address, whatever ``wstrb`` holds. W1C bits clear per enabled byte. ``irq_o`` is
the OR of IRQ_STATUS AND IRQ_ENABLE. IRQ.ERROR is set in any cycle in which an
ERR bit that reads 0 is set. ``OVR_CH`` bit i and ERR.OVERRANGE are set by every
strobe with ``adc_ovr_i[i]`` high, armed or not.

Shadowed settings
~~~~~~~~~~~~~~~~~

========== ============= ================================================== =================
Offset     Name          Fields                                             Reset
========== ============= ================================================== =================
0x100      TX_LIST       7:0 TX_FIRST, 15:8 TX_COUNT, 23:16 TX_STRIDE       0, ``NCH``, 1
0x104      START         15:0 S, samples from the fire                      0
0x108      LENGTH        12:0 L, capture samples                            ``ASCAN_DEPTH``
0x10C      T0            23:0 signed Q.10 round-trip correction             0
0x110      GRID_NX       8:0 NX                                             16
0x114      GRID_NZ       12:0 NZ                                            16
0x118      PITCH_M       2:0 M                                              1
0x11C      X_OFF         23:0 signed Q.10, X of column 0 from element 0     0
0x120      Z0            22:0 Q.10, depth of row 0                          0
0x124      DX            15:0 Q.10 column step                              1024
0x128      DZ            15:0 Q.10 row step                                 1024
0x12C      APERTURE      11:0 G, ten fraction bits                          4095
0x130      OUT_SHIFT     4:0 s                                              0
0x134      FIRE_WIDTH    7:0 cycles, 0 stored as 1                          8
0x138      SHOT_PERIOD   31:0 internal trigger period in cycles, 0 stops it 0
0x13C      DC_SHIFT      3:0 k of the DC filter, 0 bypasses                 0
0x400+4r   RX_WEIGHT[r]  9:0 w_r, r < ``NCH``                               1023
0x600+4e   TX_WEIGHT[e]  9:0 w_e, e < ``NCH``                               1023
0x800+4c   GAIN_TRIM[c]  15:0 g of channel c < ``NCH``                      0x4000
0xA00+4k   HILBERT[k]    15:0 q_(2k+1), k = 0 .. 15                         default table
========== ============= ================================================== =================

Fields read back as stored, with the bits above each field reading 0. Table
entries at or above ``NCH`` are unmapped. The default Hilbert table is the
equiripple set for 0.03125 to 0.46875 of the sample rate:
20805, 6788, 3902, 2612, 1861, 1362, 1006, 741, 540, 386, 269, 182, 118, 72, 40,
25 (q_1 first, LSB 2^-15).

A commit checks the shadowed settings and refuses them when any of these
fails:

* NX is a multiple of 4 from 16 to 256;
* NZ is at least 1 and NX * NZ is at most ``NPIX_MAX``;
* M is 1, 2 or 4;
* L is a multiple of 4 from 64 to ``ASCAN_DEPTH``;
* TX_FIRST + (TX_COUNT - 1) * TX_STRIDE is at most ``NCH`` - 1, when TX_COUNT is
  at least 1;
* TX_COUNT is at most ``NCH``, because the image width A holds the sum of at
  most ``NCH`` full-scale transmits (a ``TX_STRIDE`` of 0 repeats an element).
