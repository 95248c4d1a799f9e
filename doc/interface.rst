Neenah-PAUT interface specification
====================================

Neenah-PAUT is a receive beamformer and echo processor for a 64:128 phased-array
flaw detector. One shot fires a transmit law and forms ``NBEAM`` receive beams
from the same channel samples. Each beam becomes one record on the record stream
and one gate result on the gate stream. This note specifies everything that is
seen at the ports and registers, to the bit, so that a model and a testbench can
be written from it alone.

Build parameters
----------------

=================== ======= ============= =========================================
Parameter           Default Range         Notes
=================== ======= ============= =========================================
``NCH``             64      16 to 128     any value
``CLK_PER_SAMPLE``  4       2 to 8        cycles between ADC strobes (``CPS`` below)
``NBEAM``           4       1 to ``CPS``  receive beams per shot
``ADC_W``           12      10 to 16      ADC word width
``DLY_DEPTH``       1024    256 to 4096   delay buffer in samples, power of two
``NLAW``            256     32 to 256     laws in both banks, power of two
=================== ======= ============= =========================================

Fixed numbers used throughout:

=============== ============================== ===========================================
Name            Value                          Meaning
=============== ============================== ===========================================
N_H             64 / ``CPS`` rounded up to a   Hilbert coefficients (8, 16 or 32)
                power of two
R               31 + 2 N_H                     filter roll, samples formed on either side
D_MIN           8                              strobes between a sample and its first use
G               32                             delay guard
DLY_MAX         ``DLY_DEPTH`` - 32             largest integer delay part, samples
T_SETUP         64                             setup cycles after an accepted trigger
START_MIN       R                              smallest start delay S
T_TX            2                              fire strobe to a zero-delay pulse, cycles
TX_WINDOW       4096                           shot window for fire strobes, cycles
T_DRAIN         512                            bound on a held trigger during a commit
=============== ============================== ===========================================

The Hilbert FIR keeps a constant length in time, so N_H and R follow ``CPS``:

======= ===== ======= ====
``CPS`` N_H   taps    R
======= ===== ======= ====
2, 3    32    127     95
4 to 7  16    63      63
8       8     31      47
======= ===== ======= ====

Ports
-----

All ports are synchronous to ``clk_i`` except ``rst_ni`` and ``trig_i``.

======================= ====== ====================== ============================================
Port                    Dir    Width                  Description
======================= ====== ====================== ============================================
``clk_i``               in     1                      core clock, 384 MHz in the reference flow
``rst_ni``              in     1                      asynchronous reset, active low
``adc_strobe_i``        in     1                      one sample of every channel this cycle
``adc_data_i``          in     ``NCH`` x ``ADC_W``    two's complement samples, channel i at
                                                      ``[i*ADC_W +: ADC_W]``
``adc_ovr_i``           in     ``NCH``                overrange bit per channel, with the strobe
``fire_o``              out    ``NCH``                pulser fire strobes, active high
``trig_i``              in     1                      external trigger, asynchronous, rising edge
``trig_o``              out    1                      trigger out, high for 16 cycles per shot
``s_axil_*``            in/out AXI4-Lite, 23-bit      register slave, 32-bit data, no PROT
                               address
``m_rec_t*``            out    64 data, 16 user       record stream master, with ``tready`` in
``m_gate_t*``           out    64 data, 16 user       gate result stream master, with ``tready``
``irq_o``               out    1                      level interrupt
======================= ====== ====================== ============================================

Clock and reset
---------------

There is one clock domain. ``rst_ni`` is asserted asynchronously and released
through a two-stage reset synchronizer, so the internal reset ends on the second
rising edge of ``clk_i`` after ``rst_ni`` rises. While the internal reset is
asserted, no port accepts a transfer: ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axil_bvalid`` and ``s_axil_rvalid`` are low, ``m_rec_tvalid``, ``m_gate_tvalid``, ``fire_o``,
``trig_o`` and ``irq_o`` are low, and ADC strobes and trigger edges are ignored.
Outputs fall in the cycle reset is asserted, without waiting for a clock edge.

Reset clears every register to its reset value in the register map, empties
every FIFO, disarms the block, ends any shot without closing beats, and restarts
the wall sample counter at zero. The DC estimates restart at zero. The law
memory and the two sequence tables keep their contents, but these are not
guaranteed after a reset in the middle of an AXI write, so firmware rewrites
what it needs. The first cycle after the internal reset ends accepts an AXI
transfer and an ADC strobe.

Time base
---------

Every accepted ADC strobe gets a wall index W, counted from zero after reset.
A shot fires on a strobe, and the wall index of that strobe is its fire index F.
Everything in a shot is measured in samples from F. Channel data of strobe F is
position 0.

A shot runs as follows.

#. A trigger is accepted in cycle t when the sequencer is idle and armed (see
   `Shots and sweeps`_).
#. Setup takes T_SETUP cycles. The shot fires on the first strobe in a cycle
   t_F >= t + T_SETUP + 1, so t_F - t lies between T_SETUP + 1 and
   T_SETUP + ``CPS``.
#. Channel i fires in cycles t_F + T_TX + tx_delay(i) through
   t_F + T_TX + tx_delay(i) + PULSE_WIDTH - 1, where tx_delay comes from the
   transmit law. Nothing fires in cycle t_F + T_TX + TX_WINDOW or later. A pulse
   that would reach past that is cut and ``ERR.TX_CUT`` is set. A channel whose
   ``TX_EN`` bit is clear does not fire. The pulses of a shot go on while later
   shots fire, and a channel fires in every cycle in which any shot fires it.
   An abort or the watchdog does not stop the pulses of a shot that has fired.
#. ``trig_o`` is high in cycles t_F + T_TX to t_F + T_TX + 15 when
   ``CTRL.TRIG_OUT_EN`` is set in cycle t_F + 1. The testbench uses it to find F.
#. Record sample n of every beam is formed from the channel samples after the
   strobe with W = F + S + n + D_MIN, for n from -R to L + R - 1. S is the start
   delay and L the record length. The samples with n < 0 or n >= L are roll
   samples that only feed the filters.
#. The shot stays busy until cycle t_last + ``NBEAM`` - 1, where t_last is the
   cycle of the strobe with W = F + S + L + R - 1 + D_MIN. A trigger in cycle
   t_last + ``NBEAM`` or later is accepted. After a strobe that came early
   (ERR.STROBE), a sample is formed for beam 0 no sooner than ``NBEAM`` cycles
   after the sample before it, and the shot stays busy until the cycle before
   sample L + R - 1 is formed for beam ``NBEAM`` - 1.

The shortest trigger period at which no trigger is lost is therefore

   T_PRF_MIN = T_SETUP + NBEAM + (S + L + R + D_MIN) * CPS cycles,

exact for the worst strobe phase (t_F = t + T_SETUP + ``CPS``). For the default
build with S = 63 and L = 64 this is 860 cycles.

Channel processing
------------------

Every channel runs on every strobe, armed or not. Let x be the ADC word as a
signed ``ADC_W``-bit number, and x16 = x * 2^(16 - ``ADC_W``), a signed 16-bit
value. With k = ``DC_SHIFT``:

* The DC estimate m is a signed 32-bit accumulator, zero after reset.
* If k = 0, y = x16 and m is not changed.
* Otherwise y = x16 - (m >>> 16), and then m becomes m + ((x16 * 2^16 - m) >>> k).

``>>>`` is an arithmetic shift (floor division by a power of two). y is a signed
17-bit value. The gain trim g of the channel is unsigned 16-bit with 14 fraction
bits (0x4000 is unity), and the processed sample is

   z = sat16((y * g + 2^13) >>> 14)

where sat16 saturates to -32768..32767. z is what the delay buffer stores.

The delay buffer keeps the last ``DLY_DEPTH`` processed samples of every channel.
A channel sample at a position below zero (before the fire strobe) reads as
exactly zero.

Delay generation
----------------

Each law has eight knot positions P_0 to P_7 (record sample indices, unsigned 16
bits) in its header and, per channel i, eight knot words of a delay D_k, a slope
s_k and a slope increment c_k:

============ ====== ================ ========================== =====================
Field        Bits   Type             LSB                        Range
============ ====== ================ ========================== =====================
D            17:0   unsigned         2^-6 sample                0 to 4096 - 2^-6
s            38:18  signed           2^-19 sample per sample    -2 to 2 - 2^-19
c            63:39  signed           2^-31 sample per sample^2  -2^-7 to 2^-7 - 2^-31
============ ====== ================ ========================== =====================

Per beam and channel, the delay is produced by two accumulators with 31
fraction bits, a delay accumulator d (signed 56 bits) and a slope accumulator s
(signed 41 bits). Neither can overflow for the record lengths allowed.

* Before the first formed sample (n = -R), d = D_0 * 2^25, s = 0 and the next
  knot index is 0.
* For each record sample n in order, if the next knot index j is below 8 and
  n = P_j, then d = D_j * 2^25, s = s_j * 2^12, and j advances. Knots whose
  positions are not reached, or are not strictly increasing, are never loaded.
* The delay used for sample n is the value of d at that point.
* After sample n has been formed, d = d + s and then s = s + c_j', where j' is
  the last knot loaded. Before any knot is loaded, d and s do not change.

So within the segment from P_k, d at sample P_k + m equals
D_k + s_k * m + c_k * m(m-1)/2 exactly. The used delay in 1/16 sample is

   d16 = (d + 2^26) >>> 27

clamped to 0 .. 16 * DLY_MAX + 15. A clamp sets ``ERR.CLAMP`` and the clamp
flag of that beam's record (closing beat and gate result). The clamp applies to
every channel, whether or not it is in the aperture.

Field widths. Any real segment d(m) = D + s*m + c*m(m-1)/2 with 0 <= D <= DLY_MAX,
abs(s + c*m) <= 1 and abs(c) < 2^-7 over m = 0 .. 16,383 can be held within 1/32
sample by the knot word. Round c to the 2^-31 grid (error at most 2^-32). The
residual quadratic has a leading coefficient of at most 2^-33 and its best
straight-line fit over 16,384 samples is within 2^-33 * 2^28 / 8 = 2^-8 sample.
Round the slope, corrected by that line, to 2^-19 (error at most 2^-20 per
sample), and centre the resulting ramp with D, which leaves at most
2^-20 * 2^14 / 2 = 2^-7. Round D to 2^-6 (error at most 2^-7). The sum is
5/256 sample, below 1/32. The accumulators add exactly, so the generated delay
is the exact polynomial of the field values. ``model/laws.py`` fits knots this
way. Receive curvature for an element inside an aperture of F-number 1 or more
stays below 2^-7 sample per sample squared from 16 samples on, so c fits.

Aperture
~~~~~~~~

The header gives the aperture of the law: a centre c_a and a starting half-width
h0 in 1/16 element, a growth per sample gr in 2^-16 of 1/16 element, a maximum
half-width h_max, a taper width of 2^T elements and an enable bit. For record
sample n the half-width in 1/16 element is

   h(n) = min(h_max, h0 + ((max(n - n_g, 0) * gr) >> 16))

where n_g is the signed growth start of the law in record samples. The aperture
starts to grow at depth zero, the echo of the array origin, which lies at
n_g = t0 + C - S, where t0 is the transmit time to the origin and C the common
receive delay of the law. That is a little after -S for a contact probe and
later behind a wedge. n_g = 0 starts the growth at the first record sample.

For channel i, with distance e_i = abs(16 i - c_a) in 1/16 element, the taper is

   tau_i = 1024 if e_i <= h(n), otherwise max(0, 1024 - (e_i - h(n)) * 2^(6 - T))

and the effective weight is w_i = (apod_i * tau_i + 512) >> 10, where apod_i is
the 10-bit apodization of channel i in the receive law. With the aperture
disabled, w_i = apod_i. An aperture of one element is h0 = h_max = 0, T = 0 and
c_a = 16 i: channel i gets its full apodization and every other channel zero.
T above 6 is treated as 6.

Interpolation and sum
---------------------

Write the used delay as d16 = 16 a + phi, with integer a and phi in 0..15. Record
sample n of the beam reads channel positions m0 - 2, m0 - 1, m0 and m0 + 1 with
m0 = S + n - a, and interpolates to position m0 - phi/16. The coefficient of tap
j (j = 0..3 for positions m0 - 2 + j) at phase phi is

   h[phi][j] = round(L_j(-phi/16) * 2^14)

where L_j is the cubic Lagrange basis polynomial on the nodes -2, -1, 0, 1 and
round() rounds half away from zero. Phase 0 is the unit vector (0, 0, 16384, 0).
The table is generated by ``util/gen_interp.py`` into
``rtl/npa_interp_pkg.sv``. For each channel i with samples z at those
positions (zero below position 0):

   v_i = (sum_j h[phi_i][j] * z_j + 2^11) >>> 12            (signed 19 bits)
   p_i = v_i * w_i                                          (signed 29 bits)
   B   = sum_i p_i                                          (signed 36 bits, exact)
   b   = sat22((B + 2^(5 + N)) >>> (6 + N))
   W   = sum_i w_i                                          (unsigned 17 bits)

N is ``NORM_SHIFT`` and sat22 saturates to a signed 22-bit value. b is the beam
sample with 6 fraction bits below the 16-bit sample scale (1/64 LSB). W is the
weight sum of the beam sample over every channel, and it travels beside b to the
aperture gain.

Echo processing
---------------

Each beam's samples b[n], n = -R .. L + R - 1, pass through one chain. All
beams share the coefficients. Filter states never carry data across records
that reaches a record sample, because the roll covers both filters.

Aperture gain
~~~~~~~~~~~~~

A growing aperture multiplies the echo by a ramp, which moves its envelope peak
late. When the NORM bit of the beam's receive law is set, the chain starts with
the weighted mean of the active channels instead of their sum:

   x[n] = b[n] * 2^(10 + N) / W

computed with a reciprocal r of W from a table, with no divider. With W = 0 the
sample x is 0. Otherwise let e = floor(log2 W) and m = W * 2^(16 - e), so that
2^16 <= m < 2^17, and write m - 2^16 = 512 j + t with j in 0..127 and t in
0..511. With the table

   T[j] = floor(2^32 / (2^16 + 512 j) + 1/2),   j = 0 .. 128

(T[0] = 65536, T[128] = 32768, generated by ``util/gen_recip.py`` into
``rtl/npa_recip_pkg.sv``),

   r = T[j] - floor(((T[j] - T[j+1]) * t + 256) / 512)
   P = b[n] * r                                             (signed 39 bits)
   s = 6 + e - N
   x[n] = sat22(P * 2^(-s))                  if s <= 0
   x[n] = sat22((P + 2^(s-1)) >>> s)         if s > 0

so that abs(m r / 2^32 - 1) is at most 2^-14 for every W (3.2e-5 at worst). With the
NORM bit clear, x[n] = b[n]. The filters below take x where they say b. The
stage keeps b as the beam sample of the correctness rules, so only the record
and gate outputs change with NORM.

FIR
~~~

The FIR has 64 taps built from 32 mirrored pairs, with a symmetric coefficient
a_j and an antisymmetric coefficient b_j per pair (signed 16 bits, LSB 2^-15):

   F[n] = sum_{j=0}^{31} a_j (b[n-j] + b[n-63+j]) + b_j (b[n-j] - b[n-63+j])
   y[n] = sat22((F[n] + 2^14) >>> 15)

This is the impulse response h[j] = a_j + b_j, h[63-j] = a_j - b_j, so any
64-tap response can be set. Band-pass filters use b_j = 0 and have a group delay
of 31.5 samples. The reset value a_31 = b_31 = 16384 is a pure delay of 31
samples. Samples before the record (n < -R) are taken as whatever the filter
held; they never reach an output sample.

Hilbert FIR and magnitude
~~~~~~~~~~~~~~~~~~~~~~~~~

The Hilbert FIR has 4 N_H - 1 taps, antisymmetric, with the odd taps q_1, q_3 ..
q_(2 N_H - 1) programmable (signed 16 bits, LSB 2^-15). Its delay is
D_H = 2 N_H - 1 samples (31 at the default build):

   H[n] = sum_{m in 1,3,..,2 N_H - 1} q_m (y[n-D_H-m] - y[n-D_H+m])
   Q[n] = sat22((H[n] + 2^14) >>> 15)
   I[n] = y[n-D_H]
   M[n] = floor(sqrt(I[n]^2 + Q[n]^2))                      (unsigned 22 bits)

The reset values are the equiripple table of the build's N_H, generated by
``util/gen_hilbert.py`` into ``rtl/npa_hilbert_pkg.sv``. Its magnitude response
is within 1% of unity from 3 MHz to 0.45 of the sample rate at every ``CPS``
that uses it:

====== ===============================================================================
N_H    q_1, q_3, ..
====== ===============================================================================
8      20688, 6450, 3377, 1952, 1128, 618, 305, 138
16     20805, 6788, 3902, 2612, 1861, 1362, 1006, 741, 540, 386, 269, 182, 118, 72, 40, 25
32     20847, 6912, 4104, 2885, 2197, 1750, 1434, 1196, 1011, 861, 737, 633, 544, 468,
       402, 345, 294, 251, 212, 179, 150, 124, 102, 83, 67, 54, 42, 32, 24, 18, 13, 15
====== ===============================================================================

The output sample for record sample n uses the chain at input index n + R - 1
(n + 62 at the default build), so with the reset FIR, I is x itself. Define for
n = 0 .. L-1:

   Ir[n] = I[n + R - 1],  Mr[n] = M[n + R - 1]

TCG
~~~

Time-corrected gain has 16 points (position P_j, gain G_j unsigned 16 bits with
LSB 2^-8, slope D_j signed 32 bits with LSB 2^-24 per sample). An unsigned 32-bit
accumulator g with LSB 2^-24 follows the same rule as the knots: before n = 0,
g = G_0 * 2^16 and the next point is 0; at n = P_j (next point j) g = G_j * 2^16;
after each sample g = g + D_j' saturated to 0 .. 2^32 - 1, with j' the last point
loaded, and g is unchanged before any point is loaded. The gain of sample n is
gu = g >> 12 (20 bits, 12 fraction bits). TCG is shared by every beam.

   E[n]  = min(2^22 - 1, (Mr[n] * gu + 2^11) >> 12)        gained envelope
   RF[n] = sat22((Ir[n] * gu + 2^11) >>> 12)                gained RF

The reset TCG is point 0 at position 0 with gain 1.0 (256) and slope 0, and
points 1 to 15 at position 0xFFFF with gain 256, so the gain is unity.

Output samples and decimation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 16-bit output sample is sat16((RF[n] + 32) >>> 6) in RF mode and
min(65535, (E[n] + 32) >> 6) in envelope mode. With decimation D (1 to 16),
output sample k covers record samples kD to min(kD + D, L) - 1 and holds the
largest envelope sample, or in RF mode the sample of largest magnitude, with
ties going to the earliest. Both compare the 16-bit output samples. A record has K = ceil(L / D) output samples.

Accuracy against a floating-point reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We compare the chain with ``scipy.signal.correlate`` of b[n] with the
programmed 64-tap response, and the magnitude of ``scipy.signal.hilbert`` of
that result, in double precision, over the record less 64 samples at either
end, with NORM clear. The default Hilbert tables are checked on their own with
``scipy.signal.freqz``. ``make scipy-test`` runs both checks, three noise seeds
per case, and fails when a limit below is missed.

============================================================== ============ ================
Case                                                           Limit        Measured (worst)
============================================================== ============ ================
Hilbert magnitude, N_H 32 (``CPS`` 2 and 3)                    within 1%    0.08%
Hilbert magnitude, N_H 16 (``CPS`` 4 to 7)                     within 1%    0.07%
Hilbert magnitude, N_H 8 (``CPS`` 8)                           within 1%    0.27%
RF output, every case                                          0.35 LSB RMS 0.30 LSB RMS
Envelope, 2 to 8 MHz chirp after its matched filter, 96 MSPS   -36 dB       -52.5 dB
Envelope, echoes of 8 to 16 MHz, sigma 4 to 8 samples, 96 MSPS -55 dB       -78.3 dB
Envelope, 6 to 14 MHz band-pass FIR, 96 MSPS                   -55 dB       -75.8 dB
Envelope, 5 MHz echo of 50% bandwidth, 96 MSPS                 -60 dB       -71.1 dB
Envelope, the same echo at 192 MSPS                            -60 dB       -71.7 dB
Envelope, the same echo at 48 MSPS                             -60 dB       -65.2 dB
============================================================== ============ ================

The Hilbert magnitude is checked from 3 MHz to 0.45 of the sample rate. The
chirp is 64 samples long, and the 5 MHz echo has a sigma of 14.4 samples at
96 MSPS. RF errors are in LSB of the 16-bit output, and envelope errors are RMS, in dB
below the envelope peak. The largest single envelope error is 9 to 10 dB above
the RMS figure.

Gates
-----

Gates see the full-rate gained envelope E[n] and the ungained envelope U[n] =
Mr[n] for n = 0 .. L-1 of every record. Each beam has four gates A, B, C and D
from its receive law header: start, length, threshold T, enable and, for B to D,
a follow bit. A threshold is compared as E[n] >= 64 T. amp16(e) is
min(65535, (e + 32) >> 6).

Window. A gate covers record samples start .. start + length - 1, clipped to
0 .. L-1. A following gate starts at n_A + start instead, where n_A is gate A's
first crossing sample. Window bounds are computed without a 16-bit wrap, so a
window that would start past L-1 never opens. A following gate does not open if gate A is disabled or
never crosses. A gate with an empty window does not open.

Peak. The peak index p is the first sample of the window with the largest E.
The peak amplitude is amp16(E[p]).

Time of flight. The peak position comes from a three-point fit on U through
c - k, c and c + k, around a centre c chosen from p. The span k is 2^``FIT_SPAN``
(1, 2, 4 or 8, 4 after reset). At ``CPS`` 2 and 3 an echo spans twice as many
samples, and firmware sets a span of 8. The fit is biased where the span is
wide against the echo: on a Gaussian envelope of sigma 4 samples it lands up to
0.11 sample off at k = 4 and under 0.06 at k = 2, so firmware keeps k at or
below half the envelope sigma where 1/8 sample matters. A local maximum of U is a sample i with
1 <= i <= L-2 and U[i-1] <= U[i] > U[i+1].

* If p >= 1 and U[p] < U[p-1] (U is already falling), c is the latest local
  maximum below p.
* Otherwise c is the earliest local maximum at or after p.

If no such c exists, the position is 16 p and the fit-valid bit is clear. If c
exists but c - k < 0, c + k > L - 1, U[c-k] > U[c] or U[c+k] > U[c], the
position is 16 c and the fit-valid bit is clear. Otherwise, with a = U[c-k],
b = U[c], e = U[c+k] and den = 2 (2b - a - e),

   q = floor((32 k abs(e - a) + den) / (2 den)),   position = 16 c + sign(e - a) q

in 1/16 sample, with the fit-valid bit set. q lies in 0..8k. When a = b = e,
den is zero, q is 0 and the fit-valid bit is set. With k = 1 the span
conditions always hold, because U[c-1] <= U[c] > U[c+1].

First crossing. The crossing sample is the first n of the window with
E[n] >= 64 T. If it is the first sample of the window the crossing is 16 n.
Otherwise, with e0 = E[n-1] and e1 = E[n],

   crossing = 16 (n - 1) + floor(16 (64 T - e0) / (e1 - e0))

in 1/16 sample. The quotient lies in 0..16, and it is 16 when E[n] = 64 T. A gate with no crossing has its crossed bit clear and a
crossing of 0.

Maxima. Gate A also keeps the four largest local maxima of E inside its window
(samples i with i-1 and i+1 in the window and E[i-1] <= E[i] > E[i+1]), in
descending order of E with ties in order of index. Fewer than four leave the
rest of the entries zero.

An aborted record has zero in every gate field. A disabled gate, or one that did
not open, has zero in every field.

Record stream
-------------

Each record is a run of data beats followed by one closing beat with ``tlast``
set. On both streams ``tlast`` is low whenever ``tvalid`` is low, and ``tdata``
and ``tuser`` are not specified then. Data beat j carries output samples 4j to 4j + 3 at bits 15:0, 31:16, 47:32
and 63:48. The last data beat is zero padded. A record has ceil(K / 4) data
beats. The beats of the records of one shot interleave, and ``tuser`` tells them
apart.

============ =========== =================================================
``tuser``    Field       Meaning
============ =========== =================================================
7:0          LAW         global law number of the record
8            START       first beat of the record that is delivered
9            TRUNC       closing beat of a truncated or aborted record
12:10        BEAM        beam index within the shot
15:13        0
============ =========== =================================================

=========== ============ =================================================
Closing     Field        Meaning
``tdata``
=========== ============ =================================================
15:0        COUNT        output samples delivered in the data beats
31:16       LOST         records of this beam lost since the previous
                         closing beat of the beam, saturating
32          TRUNC        data beats were dropped
33          ABORT        the shot was aborted or the watchdog fired
34          OVR          an ADC overrange bit was set on a strobe from F to
                         the strobe of the shot's last formed sample
35          CLAMP        a delay of this beam was clamped in this record
47:36       0
63:48       ENTRY        sweep position of the shot
=========== ============ =================================================

The record stream has a 2,048-beat output FIFO. A data beat that finds it full,
or that meets a waiting closing beat taking the FIFO's write port in the same
cycle, is dropped, the record is marked truncated, and the rest of its data
beats are dropped. The closing beat of a record is written when the record ends. If the
FIFO is full then, it waits in a slot of its beam outside the FIFO and is
written ahead of any data beat as soon as an entry frees. While a beam's slot is
occupied, a record of that beam that starts is dropped whole and counted in the
beam's LOST count and in ``CNT_LOST``. A record is thus delivered whole,
delivered truncated with a closing beat, or counted as lost. A record that
drops a data beat counts once in ``CNT_TRUNC``. An aborted record that dropped
no data beat has ``tuser`` TRUNC set in its closing beat, ``tdata`` TRUNC clear,
and does not count.

At the highest record rate the FIFO fills at 1/4 beat per cycle, so a stall of
2,048 cycles fills about 520 entries and loses nothing.

Gate stream
-----------

Each record gives one gate result of eight beats, ``tlast`` on beat 7. ``tuser``
has the record's LAW and BEAM, START on beat 0, and TRUNC on every beat when the
record was truncated or aborted. Beat 0 TRUNC equals the ``tdata`` TRUNC of the
record's closing beat, also when the record was aborted. A record counted as
lost still gives its gate result. Its beat 0 TRUNC is clear, and its ``tuser`` TRUNC is clear unless the
record was aborted.

====== =======================================================================
Beat   Contents
====== =======================================================================
0      7:0 LAW, 10:8 BEAM, 31:16 ENTRY, 32 TRUNC, 33 ABORT, 34 OVR, 35 CLAMP,
       38:36 number of gate A maxima (0 to 4), 63:48 record length L
1 to 4 gate A to D: 15:0 peak amplitude, 35:16 peak position (1/16 sample),
       55:36 first crossing (1/16 sample), 56 open, 57 crossed, 58 fit valid
5      peak index of gate A to D at 15:0, 31:16, 47:32, 63:48
6      gate A maximum 0 (15:0 amplitude, 31:16 index), maximum 1 (47:32, 63:48)
7      gate A maximum 2 and maximum 3, as beat 6
====== =======================================================================

Unused bits are zero. The gate FIFO holds 256 beats. A result that finds fewer
than eight free entries is dropped whole and counted in ``CNT_GATE_DROP``. The
first beat of a result is valid no later than 256 cycles after the record's
last record sample (n = L-1) reaches the gates, when ``tready`` is high.

Shots and sweeps
----------------

Laws are numbered globally from 0 to ``NLAW`` - 1. Law numbers in the
sequence tables are taken modulo ``NLAW``. The top bit of the law
number is the bank: bank A holds laws 0 to ``NLAW``/2 - 1 and bank B the rest.
A sweep is ``SEQ_LEN`` entries of the active sequence table. Each entry holds a
transmit law and a first receive law. Beam b uses receive law
bank | ((first + b) mod (``NLAW``/2)) within the first receive law's bank.

The sweep configuration (table, allowed banks, ``SEQ_LEN``) is double-buffered.
Firmware writes ``SWEEP_NEXT`` and requests a swap. A bank is in use when the
active configuration allows it, and a table is in use when the active
configuration selects it and its ``SEQ_LEN`` is not zero.

The sweep position is the entry the next accepted trigger uses. It starts at 0
on every arm and advances in the setup of each accepted trigger (`Status
events`_ gives the cycle). After the last entry it
returns to 0, which is a sweep boundary. An entry is skipped, with no fire and
no records, when a law of the shot lies in a bank that is not allowed
(``ERR.SKIP_BANK``) or when the transmit law and the first receive law lie in
different banks (``ERR.SKIP_SPLIT``). A transmit law shared by both banks must
be written into both. Skipped entries count in ``CNT_SKIPPED``.

The end-of-sweep interrupt is raised when the last gate result of the sweep's
last entry has been written to the gate FIFO or dropped. If that entry was
skipped, an end marker travels down the pipeline behind the earlier shots and
raises the interrupt when it reaches the gates. With ``CTRL.SINGLE`` set, the
block disarms itself when the sweep position returns to 0.

Swap. ``CMD.SWAP`` sets ``STATUS.SWAP_PENDING``. The swap applies when the
sequencer is idle at a sweep boundary: armed at position 0 with no shot in
progress, or disarmed with no shot in progress. A pending swap never applies in
mid-shot, and a shot reads laws only from the configuration latched at its
setup. A trigger that arrives while a swap is pending at a boundary is held and
is accepted in cycle c + 1 of the swap, so a swap and a trigger in the same
cycle apply the swap first. A swap that leaves an armed block with an active
``SEQ_LEN`` of zero disarms it, and a trigger held at that boundary is dropped
without a count.

Channel settings (``DC_SHIFT`` and the gain trims) act on every strobe, armed
or not. The first strobe that uses committed values is given under
`Registers`_.

Commit. Settings in the shadow range (start delay to fit span, FIR, Hilbert,
TCG and gain trims) are written to a shadow copy and read back from it.
``CMD.COMMIT`` sets ``STATUS.COMMIT_PENDING``. The commit applies all shadow
values at once when the sequencer is idle at a sweep boundary and the pipeline
is idle, that is every slot of earlier shots has retired from the echo
processing and gates. A trigger that arrives while a commit is pending at a
boundary is held (one trigger, further ones count as overruns) and is
accepted in cycle c + 1 of the commit, at most T_DRAIN cycles after it arrived.

Abort and watchdog. ``CMD.ABORT``, or a shot in progress that has seen no
strobe in ``WDOG`` + 1 cycles in a row, ends the shot. An abort acted on in
cycle x (h + 2 for ``CMD.ABORT``) ends the shot only if x <= t_last. An abort
acted on later ends nothing: its records complete normally, and the block still
disarms and raises ``IRQ.ABORT_END``. In either case the sequencer is idle from
cycle x + 1, so an arm acted on from then on does not wait for the sequencer. Records of the shot that have started get
closing beats with ABORT set (and ``tuser`` TRUNC), and gate results with ABORT
set. A record has started when its sample n = -R is formed from a strobe before
cycle x. An aborted record keeps the data beats whose sample
r + R - 1 of beat j (see `Status events`_) is formed from a strobe before cycle x. Its
closing beat counts their samples and has OVR and CLAMP clear, and its gate
result has zero gate fields, OVR and CLAMP clear and TRUNC as in its closing
beat. A shot aborted in setup
produces nothing. An abort acted on before cycle t + 4 of an accepted trigger
ends the shot before its entry is checked, so no skip counts and POSITION keeps
the entry. The abort travels down the
pipeline behind earlier shots, which complete normally. The block disarms and
``IRQ.ABORT_END`` is raised when the sequencer is idle again.

The pulses of a shot that has fired still come after an abort or the watchdog
has ended it. To keep them, an arm acted on after cycle x and before cycle
t_F + TX_WINDOW of a shot that fired in cycle t_F < x and was ended by an abort
or the watchdog acted on in cycle x (x = w for the watchdog) waits, and takes
effect in cycle t_F + TX_WINDOW. No later shot can then fire while its pulses
are due. An abort, the watchdog or a disarm drops an arm that is waiting,
whether for these pulses or for the sequencer.

Registers
---------

The register slave serves one transaction at a time. AW and W may arrive in
either order, and a write is served once both have been taken. No ready output
depends on a valid input in the same cycle. ``AWREADY`` and ``WREADY`` are high
in an idle slave until their half of a write has been taken, and ``ARREADY`` is
high in an idle slave that holds no half of a write and no read. A read and a
write can therefore be taken in the same cycle. In that case, and for a read
taken while half of a write is held, the write is served first and the read
waits until the cycle after the write's B handshake, so a read of the same
register returns the new value. In that cycle ``AWREADY`` and ``WREADY`` are
low and the waiting read starts. Every
transfer gets OKAY unless the error table says SLVERR, and a refused write has
no side effect. Address bits 1:0 are ignored. Partial ``wstrb`` is allowed on
registers (bytes not enabled keep their value) but refused on law memory and
sequence tables.

Every write takes effect in a fixed cycle. Let h be the cycle in which the later
of its AW and W handshakes completes. A register write changes the register at
the end of cycle h + 1, so the new value acts from cycle h + 2, and ``BVALID``
rises in cycle h + 3. A read starts in cycle a, the cycle of its AR handshake, or for a read that
waits behind a write the cycle after that write's B handshake. It returns the
state of cycle a + 1, which includes every event of cycle a and none of cycle
a + 1. A swap or a commit applies in the first cycle c, no
earlier than h + 2, in which its condition in `Shots and sweeps`_ holds. The
values it brings act from cycle c + 1, which is also the first cycle in which its
STATUS pending bit reads 0 and its IRQ_STATUS bit reads 1. A strobe in cycle t
is processed with the ``DC_SHIFT`` and gain trims active in cycle t, so committed
channel settings first apply to the first strobe in cycle c + 1 or later, and
earlier strobes finish with the old values. A commit in cycle c takes every
shadow write with h <= c - 2, and later writes wait for the next commit. On an
idle block with an idle pipeline a commit applies in cycle h + 2, and its values
act from the cycle in which ``BVALID`` rises. Every status event counts in the cycle
that `Status events`_ gives. ``irq_o`` in cycle t is the OR of
IRQ_STATUS AND IRQ_ENABLE as they read in cycle t, so it rises in cycle c + 1
for a swap or a commit.

========================== =================================================
Write                      Takes effect
========================== =================================================
CTRL, PRF_PERIOD, WDOG,    from cycle h + 2 (``irq_o`` follows a new
IRQ_ENABLE, SWEEP_NEXT     IRQ_ENABLE from h + 2)
CMD ARM, DISARM, ABORT     acted on in cycle h + 2, where a trigger is
                           ignored and the internal timer starts; STATUS
                           shows the result from h + 3. An ARM that finds a
                           shot in progress waits for the sequencer to be
                           idle, and an ARM after an aborted shot waits
                           for its pulses (`Shots and sweeps`_).
CMD SWAP, COMMIT           pending from h + 2, applied in cycle c, values
                           from c + 1
W1C bits                   clear from h + 2; an event in cycle h + 1 leaves
                           its bit set
RC counters                from h + 2 the count of events in cycles h + 1
                           and later
shadowed settings          read back from h + 2; active from c + 1 of the
                           next commit, for triggers accepted and strobes
                           in cycle c + 1 or later
law memory, sequence       checked against the active configuration in
tables                     cycle h + 2 and stored before ``BVALID`` rises;
                           a shot uses the data once a swap has brought its
                           bank or table into use
========================== =================================================

A law memory or sequence table read that starts in cycle a is
checked against the configuration active in cycle a + 2, one cycle later than a
register read. Such an access, read or write, is served from cycle a + 2 or
h + 2 until its response is presented (``RVALID`` or ``BVALID`` high), no later
than cycle a + 21 or h + 21. With SLVERR the response comes in cycle a + 4 or
h + 4. Otherwise it comes in cycle a + 6 or h + 6, or in cycle c + 20 of the
latest swap if that is later. The memories are kept from AXI for 16 cycles
after a swap, so that a bank the swap took out of use still serves the last
shot's reads.

Status events
~~~~~~~~~~~~~

An event that counts in cycle e is returned by a read that starts in cycle e or
later. It survives a W1C or RC write with h = e - 1 and
is cleared by one with h >= e. In the table, t_s is the cycle of the strobe from
which record sample n of a shot is formed (W = F + S + n + D_MIN, with n from -R
to L + R - 1), b is the beam, and t, t_F and c are as in `Time base`_ and above.
Sample n of beam b reaches the output stage of the record stream in cycle
t_s + b + 1 + T_OUT, with

   T_OUT = 72 + ceil(log2 ``NCH``) + log2 N_H      (82 at the default build)

A data beat is written to the output FIFO, or dropped, in the output stage
cycle of sample r + R - 1, where r = min(4D (j + 1), L) - 1 is the last record
sample of beat j and D the decimation.

========================================== ================================================ ================
Event                                      Cause                                            Counts in cycle
========================================== ================================================ ================
ERR.STROBE                                 a strobe in cycle t fewer than ``CPS`` cycles    t + 1
                                           after the previous strobe
``OVR_CH`` bit i, ERR.OVERRANGE            a strobe in cycle t with ``adc_ovr_i[i]`` set    t + 1
``CNT_OVERRUN``, IRQ.OVERRUN               a trigger in cycle t that is lost                t + 1
ERR.SKIP_BANK, ERR.SKIP_SPLIT, CNT_SKIPPED the entry of a trigger accepted in cycle t is    t + 4
                                           skipped
``CNT_SHOTS``                              the fire strobe in cycle t_F                     t_F + 1
ERR.TX_CUT                                 a cut pulse of the shot fired in cycle t_F       t_F + 2
ERR.CLAMP                                  a clamped delay of sample n of beam b            t_s + b + 6
``CNT_TRUNC``, IRQ.TRUNC                   the first data beat of a record that is          u + 1
                                           dropped, in output stage cycle u
``CNT_LOST``                               a record dropped whole, whose sample n = -R is   u + 1
                                           in the output stage in cycle u
``CNT_GATE_DROP``, IRQ.GATE_DROP           a gate result dropped, whose beat 0 would have   u
                                           been written to the gate FIFO in cycle u
``CNT_SWEEPS``, IRQ.SWEEP_END              beat 7 of the sweep's last gate result written   u + 2
                                           to the gate FIFO in cycle u, or due then for a
                                           dropped result
ERR.START_CLAMP                            a write with h of ``START_DELAY`` below R        h + 1
ERR.ARM_REFUSED                            an arm acted on in cycle x with an active        x + 1
                                           ``SEQ_LEN`` of zero (x = h + 2 unless the arm
                                           waits)
ERR.WDOG, IRQ.ABORT_END                    the first cycle w in which a shot is in progress w + 1
                                           and no strobe came in cycles w - ``WDOG`` to w
IRQ.ABORT_END                              a ``CMD.ABORT`` write with h, with or without a  h + 3
                                           shot in progress
IRQ.SWAP, IRQ.COMMIT                       a swap or a commit that applies in cycle c       c
IRQ.ERROR                                  an ERR bit that reads 0 is set                   as that bit
========================================== ================================================ ================

A gate result is written with beat 0 in cycle u and beat 7 in cycle u + 7, and
with ``m_gate_tready`` high and the gate FIFO empty, beat 0 is valid at the port
in cycle u + 1. When the sweep's last entry is skipped, the end marker counts
two cycles after it reaches the gates, which is after every earlier result has
been written or dropped.

STATUS is state, not an event, so a read with AR handshake in cycle a returns
its fields as they are in cycle a + 1. After a trigger accepted in cycle t,
SEQ_STATE reads 1 from t + 1, 2 from t + T_SETUP + 1, 3 from t_F + 1 and 0 from
t_last + ``NBEAM`` (from t + 4 when the entry is skipped), and POSITION reads the
next entry from t + 4, as does ARMED after the last entry of a sweep with
``CTRL.SINGLE`` set. A trigger held during a commit shows SEQ_STATE 4 from the
cycle after it.

Control and status
~~~~~~~~~~~~~~~~~~

======= ================ ====== ========================================================
Offset  Name             Access Fields
======= ================ ====== ========================================================
0x000   ID               RO     0x4E504101
0x004   PARAM0           RO     7:0 NCH, 11:8 CPS, 15:12 NBEAM, 20:16 ADC_W
0x008   PARAM1           RO     15:0 DLY_DEPTH, 24:16 NLAW
0x00C   PARAM2           RO     7:0 R (also START_MIN), 13:8 N_H
0x010   CTRL             RW     0 TRIG_EXT, 1 SINGLE, 2 TRIG_OUT_EN (reset 0)
0x014   CMD              WO     0 ARM, 1 DISARM, 2 ABORT, 3 SWAP, 4 COMMIT; reads 0
0x018   STATUS           RO     0 ARMED, 3:1 SEQ_STATE, 4 SWAP_PENDING,
                                5 COMMIT_PENDING, 6 PIPE_IDLE, 31:16 POSITION
0x01C   ERR              W1C    0 STROBE, 1 CLAMP, 2 TX_CUT, 3 SKIP_BANK, 4 SKIP_SPLIT,
                                5 ARM_REFUSED, 6 WDOG, 7 START_CLAMP, 8 OVERRANGE
0x020   IRQ_STATUS       W1C    0 SWEEP_END, 1 ERROR, 2 OVERRUN, 3 TRUNC, 4 GATE_DROP,
                                5 SWAP, 6 COMMIT, 7 ABORT_END
0x024   IRQ_ENABLE       RW     as IRQ_STATUS, reset 0
0x030   OVR_CH0..3       W1C    sticky overrange of channels 32w to 32w + 31, bits
                                of channels at or above NCH read 0 and ignore writes
0x040   CNT_OVERRUN      RC     triggers lost while busy
0x044   CNT_TRUNC        RC     truncated records
0x048   CNT_LOST         RC     records lost whole
0x04C   CNT_GATE_DROP    RC     gate results dropped
0x050   CNT_SHOTS        RC     shots fired
0x054   CNT_SWEEPS       RC     end-of-sweep events
0x058   CNT_SKIPPED      RC     entries skipped
0x060   PRF_PERIOD       RW     internal trigger period in cycles, 0 stops it (reset 0)
0x064   WDOG             RW     strobe watchdog in cycles, 0 disables (reset 4096)
0x080   SWEEP_NEXT       RW     0 TABLE, 1 BANK_A, 2 BANK_B, 24:16 SEQ_LEN
0x084   SWEEP_ACTIVE     RO     as SWEEP_NEXT, reset 0
======= ================ ====== ========================================================

SEQ_STATE is 0 idle, 1 setup, 2 waiting for the fire strobe, 3 acquiring,
4 holding a trigger. Counters are 32 bits and saturate. RC means read-only,
cleared whole by any write to its address, whatever ``wstrb`` holds. W1C bits
clear per enabled byte. ``irq_o`` is the OR of IRQ_STATUS AND
IRQ_ENABLE. IRQ.ERROR is set at the end of any cycle in which an ERR bit that reads 0 is
set (a bit cleared and set again at the same edge reads 1 throughout and does
not set it), and IRQ.TRUNC
and IRQ.GATE_DROP with each increment of their counters. ``CMD.ARM`` starts the
sweep at position 0. It is refused, with ``ERR.ARM_REFUSED``, when the active
``SEQ_LEN`` is zero. ``CMD.DISARM`` lets the current shot finish. ``CMD.ABORT``
also disarms. When ARM and DISARM are written together, DISARM wins. With
``CTRL.TRIG_EXT`` clear the internal timer triggers every ``PRF_PERIOD`` cycles
from the cycle the arm takes effect. It triggers in the first cycle in which
``CTRL.TRIG_EXT`` is clear, ``PRF_PERIOD`` is nonzero and at least
``PRF_PERIOD`` cycles have passed since the latest of the arm, its previous
trigger and the last cycle with a ``PRF_PERIOD`` of 0. So a period written
while armed acts on the count already made. With ``CTRL.TRIG_EXT`` set, each
rising edge of ``trig_i`` is a trigger: ``trig_i`` first high in cycle c gives
a trigger in cycle c + 3. ``trig_i`` must be high for at least two cycles of
``clk_i``, and low for at least two cycles before each rising edge. Triggers
while disarmed, and triggers in the cycle an arm, disarm or abort command takes
effect, are ignored. ``SEQ_LEN`` above ``NLAW`` is stored as ``NLAW``.

Shadowed settings
~~~~~~~~~~~~~~~~~

========== ============= ============================================== ============
Offset     Name          Fields                                         Reset
========== ============= ============================================== ============
0x100      START_DELAY   15:0 S, samples from the fire; below R is      R
                         stored as R and sets ERR.START_CLAMP
0x104      REC_LEN       14:0 L, stored clamped to 64 .. 16384          64
0x108      DECIM         4:0 D, stored clamped to 1 .. 16               1
0x10C      MODE          0 ENVELOPE (0 is RF)                           0
0x110      DC_SHIFT      3:0 k of the DC filter, 0 bypasses             0
0x114      NORM_SHIFT    2:0 N of the beam normalize                    ceil(log2 NCH)
0x118      PULSE_WIDTH   7:0 fire pulse width in cycles, 0 stored as 1  8
0x11C      FIT_SPAN      1:0 s, peak fit span k = 2^s                   2
0x1000+4j  FIR_A[j]      15:0 a_j, j = 0..31                            a_31 = 16384
0x1080+4j  FIR_B[j]      15:0 b_j, j = 0..31                            b_31 = 16384
0x1100+4k  HILBERT[k]    15:0 q_(2k+1), k = 0 .. N_H - 1                see above
0x1200+8j  TCG_POS[j]    15:0 P_j, 31:16 G_j                            see above
0x1204+8j  TCG_SLOPE[j]  31:0 D_j                                       0
0x1400+4i  GAIN_TRIM[i]  15:0 gain of channel i < NCH                   0x4000
========== ============= ============================================== ============

Sequence tables and law memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sequence table 0 is at 0x2000 + 4e and table 1 at 0x2400 + 4e, entry e below
``NLAW``: bits 7:0 the transmit law, 15:8 the first receive law.

Law L (below ``NLAW``) occupies 16 KiB at 0x400000 + L * 0x4000:

================== ======================================================
Offset             Contents
================== ======================================================
(128 k + i) * 8    knot k of channel i, bits 31:0; + 4 for bits 63:32
0x2000 + 4 i       11:0 TX_DELAY (cycles), 12 TX_EN, 25:16 APOD
0x2200, 0x2204,    knot positions: word w holds P_2w at 15:0 and P_2w+1 at
0x2208, 0x220C     31:16
0x2210             11:0 aperture centre, 27:16 h0, 30:28 T, 31 enable
0x2214             19:0 growth per sample
0x2218             11:0 h_max
0x221C             16:0 growth start n_g (signed), 31 NORM
0x2220 + 8 g       gate g (A = 0 .. D = 3): 15:0 start, 31:16 length
0x2224 + 8 g       15:0 threshold, 16 enable, 17 follow (ignored for A)
================== ======================================================

Channel i must be below ``NCH`` and knot k below 8. Other offsets in the window
are unmapped. Bits of 0x221C outside its fields are stored and unused. HILBERT[k]
for k of N_H or more is unmapped.

Errors
------

=============================================== ==========================================
Case                                            Outcome
=============================================== ==========================================
trigger while a shot is busy                    ``CNT_OVERRUN`` + 1, IRQ.OVERRUN, dropped,
                                                the position does not advance
strobe fewer than ``CPS`` cycles after the last ERR.STROBE; records keep their length and
                                                framing, their content is not specified, and
                                                neither is the DC estimate of any channel from
                                                then on until a reset. Shots can then fire
                                                closer than T_PRF_MIN, and the pulses of
                                                shots whose window is open are not specified
no strobe in ``WDOG`` + 1 cycles of a shot      as ``CMD.ABORT``, ERR.WDOG
entry with a law in a bank that is not allowed  skipped, ERR.SKIP_BANK, ``CNT_SKIPPED``
entry with tx and rx laws in different banks    skipped, ERR.SKIP_SPLIT, ``CNT_SKIPPED``
delay outside 0 .. DLY_MAX                      clamped, ERR.CLAMP, record flag CLAMP
fire pulse past the shot window                 cut, ERR.TX_CUT
output FIFO full                                truncated record or lost record, counters
gate FIFO short of eight entries                result dropped, ``CNT_GATE_DROP``; the
                                                end of sweep is still signalled
unmapped address                                SLVERR, read data 0
partial ``wstrb`` on law memory or sequence     SLVERR
table
write or read of law memory in a bank in use,   SLVERR
or of a sequence table in use
arm with an active ``SEQ_LEN`` of zero          refused, ERR.ARM_REFUSED
ADC overrange bit                               ``OVR_CH`` bit, ERR.OVERRANGE, OVR flag of
                                                the shot's records
=============================================== ==========================================

Requests that meet
------------------

=================================================== ================================================
Requests in one cycle or on one resource            Outcome
=================================================== ================================================
AXI write and read waiting together                 the write is served first
counter event in cycle h + 1 of a clearing write    the counter becomes 1
W1C clear and a set of the same bit in cycle h + 1  the bit stays set
swap and trigger                                    the swap applies first, the trigger is held
commit and a record tail in the pipeline            the commit waits for the pipeline to be idle
law or sequence access and the live configuration   checked against the configuration active when
                                                    the access is served; a swap waits while a law
                                                    or sequence access is served, but not for a
                                                    response held by BREADY or RREADY, a write
                                                    whose data is still to come, or a register
                                                    access
ARM while a shot of a disarm is finishing           the arm takes effect when the sequencer is idle
ARM within TX_WINDOW of an aborted shot's fire      the arm takes effect in cycle t_F + TX_WINDOW
trigger and ``CMD.DISARM`` together                 disarm first, the trigger is ignored
pulses of two shots on one channel in one cycle     the channel fires
two triggers held during a commit                   the first is held, the second is an overrun
=================================================== ================================================
