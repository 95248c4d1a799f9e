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

Invariants
----------

* A pixel issued before ``proc_abort`` never reaches the image memory or the
  stream. Every unit drops inputs from the abort until the next
  ``proc_start``, which cannot come before the pipeline has drained, because a
  new shot takes at least T_SETUP plus a capture.
* ``issue_ok_o`` is high only when the FIFO, less the beats in flight and the
  closing slot, has room for one more beat, so the FIFO never refuses a beat.
* The image memory sees one read and one write per four cycles on a fixed
  schedule, so the one-port RAM never meets two requests.
