TFM engine microarchitecture
============================

The engine is seven units under ``npa_tfm_top``. The sequencer runs each shot
through setup, fire, capture and processing. Capture fills the A-scan RAM of
every lane. Processing issues one pixel per cycle from the delay generator,
through the window read of the A-scan RAM, the lane interpolation and the adder
trees of the sum, into the image memory of the accumulator, and during the last
transmit on to the magnitude and the image stream of the output unit.

::

   adc --> capture (DC, trim, Hilbert, rows) --window--> sum --> accum --> out --> image stream
              ^                                  ^        ^        ^        |
              | read index, zero flags           |        |        |        | room
             dgen (recurrences, sqrt, banks) ----+ phase, active, tag        |
              ^                                                              |
             seq (timer, trigger, shot phases, fire) <-- done ---------------+
              ^
             regs (AXI4-Lite, shadow and commit, tables, events)

Shared definitions are in ``rtl/tfm/npa_tfm_pkg.sv``. The engine shares the RAM,
FIFO and synchronizer wrappers, the adder tree, the integer square root and the
channel DC and gain stage with the beamformer.

Units and ports
---------------

Every unit takes ``clk_i`` and the internal reset ``rst_ni`` from the top. Ports
below are in the order of the module header. Arrays indexed by lane are packed
``[NCH-1:0]`` with lane 0 in the low bits. Pulses are high for one cycle.

npa_tfm_regs
~~~~~~~~~~~~

=========================== ====== ========================= =======================================
Port                        Dir    Type                      Meaning
=========================== ====== ========================= =======================================
``s_axil_*``                in/out AXI4-Lite                 as at the top
``adc_strobe_i``            in     1                         for OVR_CH and ERR.OVERRANGE
``adc_ovr_i``               in     ``NCH``
``cfg_o``                   out    ``cfg_t``                 active settings
``rx_weight_o``             out    ``NCH`` x 10              active receive weights
``tx_weight_o``             out    ``NCH`` x 10              active transmit weights
``gain_o``                  out    ``NCH`` x 16              active gain trims
``hilbert_o``               out    16 x 16                   active Hilbert coefficients
``trig_ext_o``              out    1                         CTRL bits
``continuous_o``            out    1
``trig_out_en_o``           out    1
``wdog_o``                  out    32                        WDOG
``arm_o``                   out    1                         pulse in cycle h + 2, after the
                                                             priority of ABORT, DISARM, ARM
``disarm_o``                out    1                         pulse
``abort_o``                 out    1                         pulse
``commit_ok_i``             in     1                         no frame in progress; a pending
                                                             commit applies or is refused
``commit_pending_o``        out    1                         holds a pending arm in the sequencer
``ev_strobe_err_i``         in     1                         event pulses, counted as they come
``ev_wdog_i``               in     1
``ev_arm_refused_i``        in     1
``ev_overrun_i``            in     1
``ev_shot_i``               in     1
``ev_frame_end_i``          in     1                         last or closing beat written
``ev_drop_i``               in     1
``ev_abort_end_i``          in     1
``armed_i``                 in     1                         STATUS fields
``phase_i``                 in     ``phase_e``
``in_frame_i``              in     1
``out_empty_i``             in     1
``tx_index_i``              in     8
``irq_o``                   out    1
=========================== ====== ========================= =======================================

npa_tfm_seq
~~~~~~~~~~~

=========================== ====== ========================= =======================================
Port                        Dir    Type                      Meaning
=========================== ====== ========================= =======================================
``adc_strobe_i``            in     1
``trig_i``                  in     1                         raw pin, synchronized here
``cfg_i``                   in     ``cfg_t``
``trig_ext_i``              in     1
``continuous_i``            in     1
``trig_out_en_i``           in     1
``wdog_i``                  in     32
``arm_i``, ``disarm_i``,    in     1 each                    command pulses
``abort_i``
``commit_pending_i``        in     1
``commit_ok_o``             out    1
``fire_o``                  out    ``NCH``
``trig_o``                  out    1
``cap_start_o``             out    1                         pulse in t_F, the fire strobe cycle
``cap_first_o``             out    1                         with ``cap_start_o``: first transmit
``cap_abort_o``             out    1                         pulse, capture stops
``cap_done_i``              in     1                         pulse, last row written
``shot_o``                  out    ``shot_t``                held from ``cap_start_o`` to the end
``proc_start_o``            out    1                         pulse, processing may issue
``proc_abort_o``            out    1                         pulse, discard every pixel in flight
``frame_abort_o``           out    1                         pulse, close or drop the frame
``accum_done_i``            in     1                         last pixel of a shot left the
                                                             accumulator
``out_done_i``              in     1                         last or closing beat written, or
                                                             frame dropped
``ev_*_o``                  out    1 each                    strobe_err, wdog, arm_refused,
                                                             overrun, shot, abort_end
``armed_o``, ``phase_o``,   out                              STATUS fields
``in_frame_o``,
``tx_index_o``
=========================== ====== ========================= =======================================

npa_tfm_capture
~~~~~~~~~~~~~~~

=========================== ====== ========================= =======================================
Port                        Dir    Type                      Meaning
=========================== ====== ========================= =======================================
``adc_strobe_i``            in     1
``adc_data_i``              in     ``NCH`` x ``ADC_W``
``adc_ovr_i``               in     ``NCH``
``dc_shift_i``              in     4                         from ``cfg_t``
``gain_i``                  in     ``NCH`` x 16
``hilbert_i``               in     16 x 16
``start_i``                 in     16                        S
``length_i``                in     13                        L
``cap_start_i``             in     1
``cap_first_i``             in     1
``cap_abort_i``             in     1
``cap_done_o``              out    1
``frame_ovr_o``             out    1                         overrange of the frame's captures
``rd_valid_i``              in     1                         window read, one per cycle
``rd_index_i``              in     ``NCH`` x log2 depth      sample k of each lane
``rd_zero_i``               in     ``NCH`` x 2               sample k, k + 1 read as zero
``win_o``                   out    ``NCH`` x 64              I_k, Q_k, I_k+1, Q_k+1 from the low
                                                             bits, ``CapRdLat`` cycles after the read
=========================== ====== ========================= =======================================

npa_tfm_dgen
~~~~~~~~~~~~

=========================== ====== ========================= =======================================
Port                        Dir    Type                      Meaning
=========================== ====== ========================= =======================================
``cfg_i``                   in     ``cfg_t``
``cap_start_i``             in     1                         row 0 prefill may start
``proc_start_i``            in     1
``proc_abort_i``            in     1
``shot_i``                  in     ``shot_t``
``issue_ok_i``              in     1                         output room for one more beat
``issue_beat_o``            out    1                         first pixel of a four-pixel group
                                                             issued in the last transmit
``rd_valid_o``              out    1                         to capture
``rd_index_o``              out    ``NCH`` x log2 depth
``rd_zero_o``               out    ``NCH`` x 2
``sum_valid_o``             out    1                         to sum, aligned with ``win_o``
``phase_o``                 out    ``NCH`` x 4
``active_o``                out    ``NCH``
``tag_o``                   out    ``pixel_tag_t``
=========================== ====== ========================= =======================================

npa_tfm_sum
~~~~~~~~~~~

=========================== ====== ========================= =======================================
Port                        Dir    Type                      Meaning
=========================== ====== ========================= =======================================
``in_valid_i``              in     1
``phase_i``                 in     ``NCH`` x 4
``active_i``                in     ``NCH``
``tag_i``                   in     ``pixel_tag_t``
``win_i``                   in     ``NCH`` x 64
``rx_weight_i``             in     ``NCH`` x 10
``tx_weight_i``             in     ``NCH`` x 10
``shot_i``                  in     ``shot_t``                element picks the transmit weight
``out_valid_o``             out    1                         fixed latency
``out_i_o``, ``out_q_o``    out    tree width signed         t of the pixel
``tag_o``                   out    ``pixel_tag_t``
=========================== ====== ========================= =======================================

npa_tfm_accum
~~~~~~~~~~~~~

=========================== ====== ========================= =======================================
Port                        Dir    Type                      Meaning
=========================== ====== ========================= =======================================
``proc_start_i``            in     1
``proc_abort_i``            in     1                         drop inputs until the next start
``in_valid_i``              in     1
``in_i_i``, ``in_q_i``      in     tree width signed
``tag_i``                   in     ``pixel_tag_t``
``out_valid_o``             out    1                         last transmit only
``out_i_o``, ``out_q_o``    out    A signed                  image sums
``tag_o``                   out    ``pixel_tag_t``
``done_o``                  out    1                         pulse, the shot's last pixel left
=========================== ====== ========================= =======================================

npa_tfm_out
~~~~~~~~~~~

=========================== ====== ========================= =======================================
Port                        Dir    Type                      Meaning
=========================== ====== ========================= =======================================
``out_shift_i``             in     5
``frame_ovr_i``             in     1
``proc_abort_i``            in     1                         discard pixels in flight
``frame_abort_i``           in     1                         close or drop the frame
``in_valid_i``              in     1
``in_i_i``, ``in_q_i``      in     A signed
``tag_i``                   in     ``pixel_tag_t``
``issue_beat_i``            in     1
``issue_ok_o``              out    1
``m_img_*``                 out                              image stream
``done_o``                  out    1                         pulse
``ev_frame_end_o``          out    1
``ev_drop_o``               out    1
``empty_o``                 out    1                         FIFO and closing slot empty
=========================== ====== ========================= =======================================

Capture
-------

Every lane of ``npa_tfm_capture`` (``npa_tfm_capture_lane``) runs the
channel's DC removal and gain trim in ``npa_chan_trim``, the module that the
beamformer's channel lanes use, so both blocks process a channel bit for bit
alike. The processed sample z enters a delay line of 2H + 1 = 63 samples four
cycles after its strobe. The line is not reset. A fill flag per tap, shared by
all lanes, masks an older tap that no sample has reached since reset, which
gives the zeros that the specification defines before wall index 0.

The sample control (stage valids, DC shift, Hilbert phase, coefficient select,
fill flags, capture marks and the write index) is built once in
``npa_tfm_capture`` and fanned out to the lanes.

Hilbert schedule
~~~~~~~~~~~~~~~~

Each lane has ceil(16 / ``CPS``) multipliers. After a sample enters the line,
a phase counter runs for ``CPS`` cycles, and in phase p multiplier m takes
coefficient k = p * ceil(16 / ``CPS``) + m. Slots with k >= 16 get a zero
coefficient and a zero pair.

=== ============ ====================================
CPS Multipliers  Coefficients by phase
=== ============ ====================================
2   8            0-7, 8-15
3   6            0-5, 6-11, 12-15
4   4            0-3, 4-7, 8-11, 12-15
5   4            0-3, 4-7, 8-11, 12-15, none
6   3            0-2, 3-5, ..., 15
7   3            0-2, 3-5, ..., 15, none
8   2            0-1, 2-3, ..., 14-15
=== ============ ====================================

The coefficient of each multiplier is selected once for all lanes. Every lane
registers its own copy of the coefficients, the one-hot phase, the fill flags,
the accumulate controls and the DC shift of the multiply stage, because one
shared copy would drive thousands of mux and multiplier inputs across 64 lanes.
The copies carry the keep attribute. Each multiplier keeps its own accumulator
over the phases, so no stage holds more than one adder. The rounding constant
2^14 enters with the first product of multiplier 0, which saves a rounding
stage. The accumulators then go through ``npa_adder_tree`` (ceil(log2
multipliers) levels), and the last stage shifts by 15 and saturates Q. I is
the centre tap z[W], taken in phase 0 and carried beside the sum.

==================== ==================================================
Cycle after strobe   Stage
==================== ==================================================
1 to 4               ADC word and gain taken, DC subtract, gain multiply,
                     round and saturate (``npa_chan_trim``)
4                    z enters the delay line
5 + p                pre-add of phase p, z[W - 2k - 1] - z[W + 2k + 1]
6 + p                17 x 16 multiply
7 + p                accumulate
CPS + 7              tree, one adder level per cycle
CPS + 7 + levels     shift, saturate, I and Q registered
CPS + 8 + levels     row write (four samples a row)
==================== ==================================================

A strobe that comes fewer than ``CPS`` cycles after the last restarts the
phases. That sample's Q is then not specified, but every strobe still gives
exactly one analytic sample, so the capture keeps its framing.

Capture control
~~~~~~~~~~~~~~~

``cap_start_i`` comes with the fire strobe (W = F). A strobe counter starts at
0 there and marks the strobes W = F + S + H to F + S + L - 1 + H. Each mark
travels in a shift register beside the sample pipeline and meets its own
analytic sample in the output register, where a shared write index gives the
slot, the bank (row parity) and the row address. The bounds are registered from
``START`` and ``LENGTH`` ahead of the fire strobe, which is safe because those
settings change only at a commit between frames.

``cap_done_o`` is high in the cycle after the last row is written, that is
``CPS`` + 9 + ceil(log2(ceil(16 / ``CPS``))) cycles after the strobe
W = F + S + L - 1 + H (15 cycles at the default build). ``cap_abort_i`` clears
the marks in flight, so no row is written after it and no ``cap_done_o``
follows. The frame overrange flag ORs ``adc_ovr_i`` over the strobes
W = F + S to F + S + L - 1 and is cleared by a first-transmit start.

A-scan memory and window read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane has two ``npa_ram_1rw`` banks of ``ASCAN_DEPTH`` / 8 rows of 128
bits (256 x 128 at the default build). Row r holds capture samples 4r to
4r + 3, sample 4r + i in bits 32i to 32i + 31 with I in the low half, and goes
to bank r mod 2 at address r / 2. A lane is written only during capture and read
only during processing, which an assertion checks, so a one-port bank meets
at most one access per cycle.

For a read of sample k in row r, bank r mod 2 is read at r / 2 and the other
bank at the address of row r + 1, so samples k and k + 1 are both present
whatever the offset. The bank outputs are ordered by the parity of r, the two
samples are selected by k mod 4 and muxed to zero by ``rd_zero_i``, and
``win_o`` is registered two cycles after ``rd_valid_i`` (``CapRdLat``).

Delay generator
---------------

``npa_tfm_dgen`` forms one pixel per cycle from lattice entries, each the
one-way delay T(i, y) with its aperture bit. Its submodules are
``npa_tfm_dgen_mul`` (the start values), ``npa_tfm_dgen_pipe`` (one entry
pipeline with its bank, instantiated twice) and the widths in
``npa_tfm_dgen_pkg``.

Start values
~~~~~~~~~~~~

On ``cap_start_i`` seven shift-and-add multipliers start, one multiplier bit
per cycle: (``NCH`` - 1) DX, DX^2, DZ^2, Z0^2, (2 Z0 + DZ) DZ, G Z0 and G DZ.
Once the first of them is done, X of lattice index -M(``NCH`` - 1) is formed,
and two more multipliers give its square and (2 X + DX) DX. Row 0 is loaded in
cycle D_SETUP = ceil(log2 ``NCH``) + 30 after ``cap_start_i``. Nothing is
multiplied per entry or per row.

A row stepper holds Z(y)^2, its first difference and G Z(y) of the next row to
load, and steps them by 2 DZ^2 and G DZ at each load.

Entry pipelines
~~~~~~~~~~~~~~~

Each pipeline holds X(i), X(i)^2 and the first difference 2 X(i) DX + DX^2,
which it steps by 2 DX^2 whenever it emits an entry. A row is loaded by copying
the start values and the row's Z^2 and G Z from the stepper. In the tables
below, cycles count from the emission of an entry, and each row gives the cycle
in which a result is held in registers.

===== ================================================= =======================
Cycle Stage                                             Widths
===== ================================================= =======================
0     recurrence registers hold entry i                 X 27 signed, X^2 52,
                                                        difference 46 signed
1     X^2 + Z^2, abs(X)                                 radicand 60, abs(X) 26
2     aperture bit abs(X) * 1024 <= G Z                 G Z 41
3..32 exact square root (``npa_isqrt``, one bit a       T 30
      stage)
33    the bank holds the entry as its newest            31 bits an entry
===== ================================================= =======================

The bank of a pipeline is a shift register of 4(``NCH`` - 1) + 1 entries that
moves only when its own pipeline delivers an entry. Lane r reads the entry
M r places behind the newest, selected by M from three taps. The two banks hold
15,686 flip-flops at ``NCH`` 64.

Scan control
~~~~~~~~~~~~

Each pipeline is idle, in prefill, ready or in the body of its row. The
pipeline of the current row emits column j with entry j while the issue
conditions hold, that is, processing has started and, during the last
transmit, ``issue_ok_i`` is high at the first column of a group. In the cycle
in which it emits column 0, the other pipeline loads the next row and then
emits the M(``NCH`` - 1) prefill entries, one per cycle, whatever the issue
conditions. A pixel's control (pipeline, tag) follows it on a line of 33
registers to the cycle in which its bank holds entry j.

``issue_beat_o`` is registered. It is high in the cycle after the first pixel
of a group was emitted, which is the cycle after ``issue_ok_i`` was sampled.
The next group samples ``issue_ok_i`` four cycles later at the earliest, so
the output unit must count the announced beat within three cycles. The group's
first read request follows ``issue_beat_o`` by 35 cycles.

Read positions
~~~~~~~~~~~~~~

===== ================================================= =======================
Cycle Stage                                             Widths
===== ================================================= =======================
34    lane taps T_r, and lane e's tap plus C            C = T0 - 1024 S + 32,
                                                        28 signed
35    P + 32 for every lane                             32 signed
36    ``rd_valid_o``, ``rd_index_o``, ``rd_zero_o``     k 22 signed
38    ``sum_valid_o``, ``phase_o``, ``active_o``,
      ``tag_o`` (``CapRdLat`` = 2 after the read)
===== ================================================= =======================

The +32 of the rounding is folded into C, so P is rounded with the adds that
form it. ``rd_zero_o`` bit 2r is sample k of lane r and bit 2r + 1 is sample
k + 1.

``proc_abort_i`` sends every pipeline to idle and clears the valid bits of the
control line and of the stages after the banks, so no output is valid from the
next cycle on. Entries still in the square roots fall into the banks, where the
next row's prefill overwrites them before any pixel reads them. ``cap_start_i``
restarts the setup in the same way.

Unit testbench
~~~~~~~~~~~~~~

The delay generator is the one TFM unit with a testbench of its own
(``make unit-tfm-dgen BLOCK=tfm``), which runs in the simulator and in
Verilator. For every lane of every checked pixel, the window index, the zero
flags, the phase and the active bit are compared with an integer
implementation of the formulas of the interface specification in C++, and the
read position is compared with the double-precision round trip of the
programmed grid. The testbench also checks the scan order and the tags, the
issue cycle of every pixel against the schedule formulas, the group
announcements under random and long pauses of ``issue_ok_i``, and that no
output is valid after ``proc_abort_i`` or during a reset in mid-scan. The unit
starts from a random state in the simulator and in Verilator.

* The small suite runs at ``NCH`` 16 and checks every pair. It takes every
  transmit of 15 random grids (NX 16 to 32, M of 1, 2 and 4, NZ 1 to 5, signed
  X_OFF and T0), three grids at the register limits, a grid with the most
  negative T0 and the largest S whose reads of one row fall inside the
  capture, and grids of whole-sample delays that place reads at k = -1, at
  p = L - 1.5 and at k = L - 1 with phase 15.
* The default suite runs at the build's parameters, on random grids of 64 to
  256 columns and on the full 256 x 256 grid, where a sample of the pixels is
  checked.

The bound on the position error is 1/32 + 1/128 = 0.0390625 sample. At the
default build, ``make unit-tfm-dgen BLOCK=tfm`` measured:

=========== ========== ============ ================================
Suite       Simulator  Pairs        Largest position error (sample)
=========== ========== ============ ================================
small       simulator  566,656      0.032205
small       Verilator  566,656      0.032199
default     simulator  637,056      0.032212
default     Verilator  363,456      0.032224
=========== ========== ============ ================================

The two simulators draw different random numbers, so the sampled pixels of the
default suite differ.

Pixel sum
---------

``npa_tfm_sum`` has one lane (``npa_tfm_sum_lane``) per receive element, two
``npa_adder_tree`` instances of ``NCH`` inputs and the transmit weight stage.
Every stage holds one multiply or one adder level. The valid bit is reset and
travels with the tag on a line of its own, so the unit has no stall and a fixed
latency of 7 + ceil(log2 ``NCH``) cycles from ``in_valid_i`` to
``out_valid_o`` (13 at the default build).

====== ====================================================== =====================
Cycle  Stage                                                  Widths
====== ====================================================== =====================
1      window, phase and active bit held                      window 4 x 16
2      (16 - f) a_k and f a_k+1, for I and Q                  21 signed
3      v, their sum                                           21 signed
4      v w_r[4:0] and v w_r[9:5], two partial products        26 signed each
5      u = (v w_r + 2^13) >>> 14, or 0 for an inactive lane   17 signed
6..    adder trees, one level a cycle                         17 + ceil(log2
                                                              ``NCH``) signed
+1     s w_e                                                  34 signed at 64
+2     t = (s w_e + 2^9) >>> 10, ``out_valid_o``              23 signed at 64
====== ====================================================== =====================

A single multiply of v by the 10-bit weight did not fit one stage at the slow
corner, so stage 4 forms the two partial products and stage 5 adds them, shifted
by five bits, together with the rounding constant. The latency is the same as
with one product.

Each lane keeps one copy of its receive weight, registered from
``rx_weight_i`` in every cycle beside its multipliers. The weights change only
when a commit applies, and a commit waits until no frame is in progress, so no
pixel is in flight when the copy changes. A pixel left in flight by an abort is
dropped by the accumulator, whatever weight it meets. The copy replaces a delay
line of three weights per lane, 20 flip-flops fewer per lane (1,280 at ``NCH``
64).

The transmit weight is picked from ``tx_weight_i`` by ``shot_i.element`` into
a register in every cycle, which is safe because the sequencer holds
``shot_i`` through processing. The tree width holds every t, because the
magnitude of t never exceeds that of s.

Image memory
------------

``npa_tfm_accum`` keeps the image as complex sums of A bits per part, four
pixels to a row of 8A bits (224 bits at the default build). The memory has
``NPIX_MAX`` / 4 rows in one ``npa_ram_1rw``, which the wrapper builds from
the one-port macros (48 macros of 2,048 x 39 for 16,384 rows of 224 bits at
the default build). Pixel 4b + i of the grid lies in row b at bits
[2Ai +: A] (I) and [2Ai + A +: A] (Q).

Pixels arrive in groups of four on consecutive cycles, and groups start at
least four cycles apart. The accumulator counts groups from the pixel tagged
``grid_start``, and the count is the row address. With the first pixel of a
group in cycle g, the schedule is:

===== ==================================================================
Cycle Action
===== ==================================================================
g     pixel 0 held, row address and the group's transmit kind taken
g + 1 pixel 1 held, row read (not on the first transmit)
g + 2 pixel 2 held, read data appears
g + 3 read data registered, pixel 3 taken, the four sums formed
g + 4 row written (not on the last transmit)
===== ==================================================================

A group writes three cycles after its own read, and because groups start at
least four cycles apart, the next group reads no earlier than the cycle after
that write. The port therefore never receives two requests in one cycle. Each pixel is read and written once per shot, so there is no
hazard between a write and a later read of the same row. The first transmit
adds the pixels to zero and writes, so the image needs no clearing between
frames. The last transmit skips the write and hands the four sums to the
output unit in cycles g + 4 to g + 7, one a cycle with their tags.

``done_o`` is a pulse in cycle g + 5 after the group that holds the
``grid_end`` pixel, or in g + 8 during the last transmit. From the last pixel
at the input, that is two cycles, or five during the last transmit.

``proc_abort_i`` cancels the read, write and hand-off still pending after its
cycle, and inputs are dropped from the abort until the next ``proc_start_i``.
The abort does not gate the memory enables, because it would reach the enables
of all 48 macros through logic in the cycle in which the sequencer registers
it. A read or write in the cycle of the abort therefore goes ahead. The read
data is never loaded, and a row written in that cycle is only read again after
the first transmit of a later frame has rewritten it, as that transmit writes
every row of its grid before any read.

An assertion checks that no pixel arrives outside a shot or that window, that
groups are whole and aligned to the grid, and that a start meets an idle
unit.

Output
------

``npa_tfm_out`` turns each image sum into a pixel and packs four pixels into a
beat. When the fourth pixel of a beat enters in cycle c, the beat is written
into the FIFO in cycle c + 6 + A (34 cycles later at the default build).

======= =============================================== ======================
Cycle   Stage                                           Widths
======= =============================================== ======================
1       abs(I), abs(Q)                                  A
2       partial products of the halves h and l of each  at most 15 x 15
        magnitude: h^2, h l, l^2
3       squares, {h^2, l^2} + 2^(n+1) h l with n the    2A
        width of l
4       I^2 + Q^2                                       2A
5..4+A  exact square root (``npa_isqrt``, one bit a     A
        stage)
5+A     mag + 2^(s-1) for s > 0                         A + 1
6+A     shift by s and saturation to 65535              16
======= =============================================== ======================

Pixels 0 to 2 of a beat wait in registers. The fourth completes the beat,
which is written into the FIFO in the same cycle. The beat takes FRAME_START
and ROW_START from its first pixel's tag, and TLAST and OVERRANGE (from
``frame_ovr_i``) from its last pixel's ``grid_end``. The FIFO is an
``npa_fifo`` of 512 entries of 69 bits (TLAST, TUSER and TDATA) in RAM, whose
output drives the stream directly, so a beat once offered stays until it is
taken. TDATA and TUSER read zero while TVALID is low.

Issue credit
~~~~~~~~~~~~

A count of beats in flight rises with ``issue_beat_i`` and falls with each
beat written into the FIFO. ``issue_ok_o`` is high when the FIFO count, the
beats in flight and the closing slot together are below 512. Because
``issue_beat_i`` comes one cycle after the issue and the next group is sampled
four cycles later at the earliest, the count is current whenever it is used.
At the default build about 22 beats are in flight from issue to FIFO write,
so a stall of any length fills the FIFO and then holds issue with no beat
refused.

Early end of a frame
~~~~~~~~~~~~~~~~~~~~

``proc_abort_i`` and ``frame_abort_i`` clear the valid bits of the pipeline,
the beat in packing and the count of beats in flight. Pixels already in the
square-root pipeline are ignored for A + 1 cycles after the abort. On
``frame_abort_i`` the unit looks at whether a beat of the current frame has
been written into the FIFO:

* If one has, a closing beat (zero pixels, TUSER TRUNCATED alone, TLAST) is
  placed in the closing slot, and ``ev_frame_end_o`` and ``done_o`` pulse in
  the next cycle. The slot moves the beat into the FIFO in the first cycle in
  which the FIFO has room, behind every beat already queued.
* If none has, ``ev_drop_o`` and ``done_o`` pulse in the next cycle and
  nothing of the frame reaches the stream.

The slot needs no FIFO entry at the abort, and it counts against the issue
credit, so no beat of a later frame can be written ahead of it. After a
normal last beat, ``ev_frame_end_o`` and ``done_o`` pulse in the cycle after
its FIFO write. ``empty_o`` is high when the FIFO and the slot are empty.

An abort acted on by the sequencer in the cycle of the last beat's FIFO write
or in the cycle after reaches this unit when the frame is already whole. A
``frame_abort_i`` in the two cycles after the write of a last beat is
therefore ignored, and the frame counts once as ended, with no closing beat
and no drop. A later frame cannot be aborted that early, because its first
shot needs a trigger after the end of this one.

A reset empties the FIFO and the slot, and TVALID is low from the reset on.

Invariants
----------

* A pixel issued before ``proc_abort`` never reaches the stream, and reaches
  the image memory only through a write in the cycle of the abort, whose row no
  later frame reads before rewriting it. The delay generator clears its valid
  bits at the abort. The sum has no abort input and lets the pixels in flight leave at its fixed latency, and
  the accumulator drops them from the abort until the next ``proc_start``. The
  output unit clears its valid bits and ignores its square-root pipeline for
  A + 1 cycles after the abort. A new ``proc_start`` cannot come before the
  pipeline has drained, because a new shot takes at least T_SETUP plus a
  capture.
* ``issue_ok_o`` is high only when the FIFO, less the beats in flight and the
  closing slot, has room for one more beat, so the FIFO never refuses a beat.
* The image memory sees one read and one write per four cycles on a fixed
  schedule, so the one-port RAM never meets two requests.

Registers
---------

``npa_tfm_regs`` holds the register file, and ``npa_axil_slave`` in front of
it takes one AXI4-Lite transaction at a time. The slave has three states:

========== ================================================================
State      Action
========== ================================================================
idle       takes AW, W and AR into holding flops; a write with both
           halves goes to serve first, else a held read
serve      one cycle; the register file decodes the address, writes and
           forms the read data and the response combinationally
respond    holds ``BVALID`` or ``RVALID`` until the handshake
========== ================================================================

The readies come from the state and the holding flops only. ARREADY is low
while half a write is held, and AWREADY and WREADY are low while a read is
owed, so a write that meets a read goes first and the read follows it at once.

The shadowed settings are sixteen 32-bit words masked to their fields, and the
active copy is loaded from them at a commit. Synthesis removes the masked bits.
The grid check is formed on the next value of the shadow and registered, so
the flop that gates a commit always matches the current shadow. The NX x NZ
and list products are small (9 x 13 and 8 x 8 bits) and fit the cycle with the
write merge ahead of them.

Each table (``npa_tfm_regs_table``) is a shadow and an active copy in flops,
because the active copies drive every lane in parallel. At the default build
the four tables hold 2 x (64 x 36 + 256) flops. The read path is an ``NCH``-way
multiplexer on the shadow, selected by the held address.

Events are single-cycle pulses from the units, and ``npa_tfm_regs_events``
holds the error bits, the interrupt causes, the sticky overrange bits and the
counters that they set. The register file hands it one clear vector per
register. Counters saturate at 2^32 - 1. A clearing write and an event in the
same cycle resolve in favour of the event.

Sequencer
---------

``npa_tfm_seq`` keeps one shot state machine with the phases of ``STATUS``:

========== ========================= =============================================
Phase      Leaves on                 Goes to
========== ========================= =============================================
idle       accepted trigger t        setup
setup      strobe with the setup     capture; ``cap_start_o`` and the shot count
           count past T_SETUP        in that cycle, fire two cycles later
capture    ``cap_done_i``            process; ``proc_start_o`` one cycle later
process    ``accum_done_i``, or      idle; the list position advances, or the
           ``out_done_i`` on the     frame ends
           last shot
========== ========================= =============================================

An abort or a watchdog takes any phase to idle in the cycle it is acted on, and
the unit aborts (``cap_abort_o``, ``proc_abort_o`` and ``frame_abort_o``) leave
one cycle later when a frame was in progress. The frame flags (armed, the
disarm request and the frame in progress) sit beside the shot state.

The external trigger passes ``npa_sync``, an edge detect and one flop, which
puts it in cycle c + 3. The internal timer, the watchdog and the fire width are
down counters that reload, so no wide compare is needed. The shot descriptor
is formed in every setup cycle from the active settings, which are stable from
t + 1 on. The transmit element is ``TX_FIRST`` plus a running sum of the
stride.

Top level
---------

``npa_tfm_top`` releases its internal reset through ``npa_reset_sync`` and
drives every unit from it. Every output of the block comes from flops reset by the
internal reset, except the AXI readies, which are gated by it, so nothing is
offered or taken in reset and every port accepts in the first cycle after.
The top holds no logic beyond the wiring of the seven units by name.
