Scene harness
=============

The scene harness ``npa_sim`` runs the design, built by Verilator, against the
transaction-level model on ultrasonic scenes that it generates itself. It loads
focal laws, the sequence table and the settings through the AXI4-Lite port as
firmware would, fires shots from the internal trigger timer, synthesizes the
echo that every element receives from the fire strobes that the design actually
drives, and compares every record and gate result with the model bit for bit.
It also measures two targets of the requirements: the beamformed RF error and
the gate A time of flight.

::

   make npa-sim
   build/npa_sim --scene sdh_block --laws sector --seed 3 --dump out/

``make npa-sim`` builds ``$(BUILD_DIR)/npa_sim`` for the configuration given to
make and places ``build/npa_sim`` for the default configuration. ``make test``
runs the ``scene-test`` target, which runs every scene in ``dv/tests/cases`` on
its own seed and fails if any scene fails or cannot run (``SCENES=NAME`` picks
scenes). The scenes run side by side, ``SCENE_JOBS`` at a time (all cores by
default), and report in name order with the wall time of each. Logs and dumps go
to ``$(BUILD_DIR)/scenes``.

Law tables are cached in ``$(BUILD_DIR)/laws`` (``LAW_CACHE``). The key is a
hash of the whole ``model/laws.py`` command and of the script's text, so a new
argument or an edit of the script makes a new table, and a second run of the same
scenes skips the law fit. The fit takes most of a first run.

``scene-test`` also adds up the time-of-flight counts of all scenes and prints
the population figure, the number of point reflectors within 1/8 sample out of
all those measured, and beside it the figure of the exact delay-and-sum
reference over the same reflectors. It fails when the figure is below 95%, unless
``dv/known_issues.tsv`` has a ``tof-target`` row for the build. Scenes that step
the echo level print a second set of figures, one per level, summed over those
scenes. ``make scene-test-nonorm`` runs the same scenes with the NORM bit of
every law clear and prints the population figure for information only. Its
logs go to ``$(BUILD_DIR)/scenes-nonorm``.

=================== ============================================================
Option              Meaning
=================== ============================================================
``--scene NAME``    scene in ``dv/tests/cases``, or a path to a scene file
``--laws SET``      law set of the scene, default its ``laws`` key
``--seed N``        replaces the scene's seed
``--dump DIR``      writes the law table, records, gate results and figures
``--model-only``    runs the model without the design
``--law-file FILE`` uses a law table instead of running ``model/laws.py``
``--law-cache DIR`` takes the law table from DIR when it holds one for the same
                    command, and stores a new one there
``--no-normalize``  passes ``--no-normalize`` to ``model/laws.py``
``--budget N``      cycle budget of each sweep instead of the computed one
=================== ============================================================

Operation
---------

A run goes through these steps.

#. Reset, then a check of ID, PARAM0, PARAM1 and PARAM2 against the build.
#. ``model/laws.py`` writes the law table for the scene's geometry and the
   build's sample rate, channel count and delay depth.
#. The laws used by the run are written into law memory, then sequence
   table 0, ``SWEEP_NEXT`` and a swap. The settings follow with a commit. At
   ``CLK_PER_SAMPLE`` 2 and 3 they include a fit span of 8, as the
   specification asks of firmware, unless the scene names one. Every write is
   also given to the model, and every response is compared.
#. Strobes start, and the ADC strobe then comes every ``CLK_PER_SAMPLE`` cycles
   without a gap. The block is armed in single-sweep mode with a trigger period
   16 cycles above T_PRF_MIN.
#. When ``trig_o`` rises, the model fires the same shot. The fire strobe of
   every channel must rise in the cycle that the model predicts and last the
   pulse width. Each rising edge of ``fire_o`` launches a pulse into the scene.
#. Both streams see random ``tready`` (the scene's ``ready`` probabilities, with
   an occasional stall of up to 400 cycles). A beat that changes or is withdrawn
   before ``tready`` is a failure.
#. After the sweep-end interrupt and once the streams are empty, the status,
   error and counter registers are read and compared with the model.

The design starts from random register and memory contents, and its assertions
are on. An assertion that fires ends the run with a non-zero exit status. The log
then names the phase (before reset, a reset cycle, or a cycle after it) or the
cycle and the number of shots fired, and simulation time in the assertion
message counts clock cycles.

Channels above the scene's element count carry noise only. A law table that
does not fit the build's ``NLAW`` stops the run with an error, and one whose
delays reach the clamp fails the error register check.

Scene files
-----------

A scene file holds ``key = value`` lines and one line per reflector. A ``#``
starts a comment. Lengths are in mm, times in samples unless stated.

=================== ==================== ============================================================
Key                 Default              Meaning
=================== ==================== ============================================================
``velocity``        5900                 sound velocity, m/s
``elements``        ``nch``              array elements, at most ``NCH``
``pitch``           0.6                  element pitch
``fs``              ``auto``             sample rate in Hz, ``auto`` is 384 MHz / ``CLK_PER_SAMPLE``
``frequency``       5e6                  pulse centre frequency, Hz
``bandwidth``       0.6                  -6 dB bandwidth relative to the centre frequency
``noise``           ``off``              noise per channel, dB below ADC full scale (RMS)
``dc_offset``       0                    ADC offset in codes
``directivity``     ``on``               obliquity factor of the elements
``range``           5:40                 near and far range along the beam, sets S and L
``start``           from the laws        start delay S, with ``length`` instead of ``range``
``length``          from the laws        record length L
``decimation``      1                    ``DECIM``
``mode``            ``rf``               ``rf`` or ``envelope``
``dc_shift``        0                    ``DC_SHIFT``
``norm_shift``      reset value          ``NORM_SHIFT``
``fit_span``        see Operation        peak fit span k, 1, 2, 4 or 8 (``FIT_SPAN``)
``pulse_width``     8                    ``PULSE_WIDTH``
``tcg``             ``off``              ``ramp DB``: 16 points rising by DB over the record
``fir``             ``reset``            ``bandpass LOW HIGH`` in MHz: 64-tap Hamming-windowed sinc
``gate_a``          ``auto``             ``auto`` or ``START LENGTH THRESHOLD_DB``
``gate_b`` .. ``d`` ``off``              ``[follow] START LENGTH THRESHOLD_DB``
``gate_width``      64                   width of an automatic gate A
``gate_threshold``  -40                  threshold of an automatic gate A, dB below 2^15
``laws``            ``sector``           law set used unless ``--laws`` names another
``laws.NAME``                            ``model/laws.py`` options of the law set NAME
``shots``           ``reflectors``       ``reflectors``: one shot per reflector; ``all``: every law
``sweeps``          1                    sweeps, each armed anew
``ready``           0.8                  ``tready`` probability, record stream then gate stream
``seed``            1                    noise and backpressure seed, ``--seed`` overrides it
``levels``          0                    echo level steps in dB, see below
=================== ==================== ============================================================

Reflector lines:

============================================================= ====================================
Line                                                          Echo
============================================================= ====================================
``point x=X z=Z amp=DB`` or ``point angle=A range=R amp=DB``  point scatterer, spherical spreading
``sdh angle=A range=R radius=RAD amp=DB``                     side-drilled hole, path shortened by
                                                              the radius on each leg, cylindrical
                                                              spreading
``backwall depth=Z amp=DB``                                   specular plane parallel to the array
============================================================= ====================================

``amp`` is the echo peak at an element, in dB below ADC full scale, when every
firing element arrives in phase. Optional keys are ``label=NAME``, ``gate=WIDTH``
and ``threshold=DB`` for the automatic gate A of that reflector.

The transmit pulse is a Gaussian-windowed cosine whose envelope falls to half at
the bandwidth edges, cut at five standard deviations. Its envelope peaks that
far (the probe delay) after the rising edge of the fire strobe. For every fire
edge, pair of elements and reflector, the pulse is added to the receiving
channel at its arrival time. Noise is Gaussian, and samples are rounded to
``ADC_W`` bits with clipping, which sets the overrange bit.

Each reflector is measured by the law whose axis passes closest to it, and among
laws on one axis by the one focused nearest to it. With ``shots = reflectors``
each such law gets its own shot, with itself as the transmit law, and the other
beams of that shot take the laws that follow it. Gate A of that law is centred on
the expected echo. Gate A of every other law covers the whole record. A
reflector whose gate would reach past either end of the record stops the run
with an error, because the scene does not fit the build.

A ``levels`` list runs the whole scene once per entry, each time from reset and
on the same seed, with every reflector moved by that many dB. The list starts
with 0. Only that first run counts towards the population figure of
``scene-test``, and the others are reported as ``Time of flight at -10 dB`` and
so on. Dumps of a stepped scene go to one folder per level (``level+0``,
``level-10``).

Focal laws
----------

``model/laws.py`` writes a text table of laws, one law per angle and transmit
focus (and per sub-aperture for a linear scan). The harness passes the geometry
and build options, the scene passes the rest.

================================ ==========================================================
Option                           Meaning
================================ ==========================================================
``--angles A:B:STEP``            steering angles in degrees, also a single angle or a list
``--focus F[,F..]``              transmit focus along the beam in mm, 0 for a plane wave
``--fnumber N[,N..]``            receive F-number, enables the dynamic aperture
``--taper E``                    aperture taper width, elements (power of two)
``--max-aperture E``             largest receive aperture, elements
``--apod rect|hann``             static apodization
``--linear K[:STEP]``            linear scan with K-element sub-apertures
``--range NEAR:FAR``             sets S and L so that every law covers the range
``--start-delay``, ``--rec-len`` S and L when no range is given
``--probe-delay``                fire strobe to pulse peak, samples
``--fir-delay``                  FIR group delay beyond 31 samples
``--cps N``                      clock cycles per sample of the build, which sets R
``--no-normalize``               leaves the NORM bit of every law clear
``--report``                     worst lane and aperture-weighted delay error per law
================================ ==========================================================

The receive delay of channel i for record sample n is ::

   d_i(n) = C - (|Q(n) - x_i| - r(n)) / λs - ε

where Q(n) is the point at range r(n) on the beam axis, x_i the element, λs the
path per sample and C a common offset that keeps every delay of an active lane
non-negative. The block fires every element at a whole cycle, so the transmit
wave reaches the focus late by ε, the mean of the rounding of the transmit
delays weighted by what each element brings to the focus (z_f / R_i², with R_i
the path from the element to the focus). Every echo of the law moves with it,
and the receive delays take it out. A plane-wave law weights every element
alike. Over angles of -70 to 70 degrees and foci of 8 to 60 mm at F-number 1,
ε reaches 0.034 sample at 64 elements and 96 MSPS, and 0.10 sample at 16
elements and 192 MSPS. Record sample n is formed from echoes that left the origin at
S + n - C samples after the fire strobe, so r(n) follows from that time less the
transmit time to the origin. A list of foci or F-numbers gives one law for each
value, F-numbers varying fastest.

The start delay is at least R of the build (63 at ``CLK_PER_SAMPLE`` 4 to 7, 95
at 2 and 3, 47 at 8), which is also its default. A start delay below R is
refused, because the block would store it as R.

With an F-number the law has a growing aperture. Its half-width grows from
depth zero, the echo of the array origin, which lies at record sample
n0 = t0 + C - S, where t0 is the transmit time from the fire strobe to the
origin. The growth start n_g is n0 rounded up, and h0 carries the growth over
the part of a sample that the rounding dropped, so the half-width at any record
sample is that of the F-number within 1/16 element. For a contact probe n0 lies
a little after -S, by the common offset C and the transmit time, and it lies
after record sample 0 when S is shorter than those. The NORM bit is set on
every law with a growing aperture, so that the record carries the weighted mean
of the active lanes, and ``--no-normalize`` clears it.

Each law gets its own eight knot positions. They are chosen to minimize the
largest aperture-weighted delay error, that is the error of the aperture-weighted
mean delay across the lanes against exact geometry, which is what shifts an echo
in time. A bisection on that error finds the smallest value at which eight
segments cover the record, each as long as it stays within it, so segments come
out short near the surface and long at depth. The error of the worst active lane
takes part at 1/20 of its size, to keep single lanes from drifting far.

Within a segment every lane gets a weighted minimax quadratic (Lawson's
iteration), weighted by its aperture weight but never below 0.3 while it is
active. One quadratic common to all lanes then takes out what is left of the
weighted mean error, because adding the same quadratic to every lane moves that
mean by exactly the quadratic. The polynomial is rounded to the knot word by the
field-width argument of the specification: the curvature first, then the slope
corrected by the best line through what is left, and the delay centres the ramp.
A lane whose fitted segment would leave 0 to ``DLY_MAX`` falls back to the chord
of its target.

``--report`` prints, for every law, the knot positions, the worst error of an
active lane, the worst and RMS aperture-weighted error over the record, all in
samples, and the growth start and NORM bit. For 64 elements at 0.6 mm,
5,900 m/s, 96 MSPS, a transmit focus of 30 mm, S = 100 and L = 16,384, at angles
-70 to 70 degrees in steps of 35:

========= =============== ======================= ======================
F-number  worst lane      worst aperture-weighted RMS aperture-weighted
========= =============== ======================= ======================
1         2.69            0.157                   0.082
2         1.11            0.112                   0.049
3         1.21            0.086                   0.038
========= =============== ======================= ======================

These figures are set by the fit itself. The focusing term falls as the inverse
of the range, and eight quadratic segments over 16,384 samples leave about this
much. The worst lane errors lie near the surface, where the receive curvature
changes fastest.

The table states the time offset of the record: record sample n is the echo at
S + n - ``time_offset`` samples from the fire strobe. With the reset FIR (a
pure delay of 31 samples) and the Hilbert path, record sample n is x[n] exactly,
the beam sample b[n] after the aperture gain, and b[n] itself when NORM is clear.
A band-pass FIR delays by another half sample, which ``--fir-delay 0.5`` adds to
the time offset.

Output
------

``npa_sim`` prints the law command, one RF error line per record, one time of
flight line per measured reflector, the two figures and the count of checks.
``FAIL`` lines name failed checks, and the first mismatching beats are printed
with their expected and seen values. The exit status is 0 only when every check
passed. A time-out, a missing figure or a run that could not start is a failure.

=========================== ===============================================================
Check                       Passes when
=========================== ===============================================================
record                      every beat equals the model's, one check per record
gate result                 all eight beats equal the model's, one check per result
fire strobes                every channel fires once, in the predicted cycle and width
register                    AXI responses and read data equal the model's
sweep                       the sweep ends inside its cycle budget with every result
RF error                    the worst beam is at least 66 dB below full scale
time of flight              at least 95% of point reflectors lie within 1/8 sample
=========================== ===============================================================

RF error. For every record the model keeps its fixed-point beam b[n] and the
same sum in double precision. The error is the RMS over n = 0 .. L-1 of their
difference, in dB relative to 2^15 on the 16-bit sample scale. When the record
stream carries the beam itself (RF mode, decimation 1, reset FIR, unity TCG),
the design's record samples take the place of the fixed-point beam, so the
output rounding is included.

Time of flight. The expected record position of a reflector is its geometric
round trip ::

   n = t0 + (|Q - o_tx| + |Q - o_rx| - 2 a) / λs + time_offset - S

in samples, where t0 is the transmit time of the transmit law from the fire
strobe to its origin o_tx (probe delay included), o_rx the origin of the
receive law, Q the reflector, a the radius of a side-drilled hole (0 for a
point) and λs the path per sample. The measured position is gate A's peak
position divided by 16, with the fit-valid bit set. Only point reflectors
count towards the 95% figure. A hole echoes from a patch of its surface that a
point focal law does not model, so its lines are printed but not counted, and a
back wall is printed against the normal-incidence round trip.

Beside every measured reflector ``npa_sim`` prints its time-of-flight budget,
four errors against the same round trip, so that each step's share can be read
off:

=========== ====================================================================
Column      Beam whose envelope peak is measured
=========== ====================================================================
``das``     exact delay-and-sum reference, described below
``knots``   the same with the delays of the law's knot polynomials, unrounded
``cubic``   the knot delays rounded to 1/16 sample, with the cubic Lagrange
            interpolator on the element signals sampled at the sample rate
``error``   the model's gate A, which equals the design's when records match
=========== ====================================================================

The exact delay-and-sum reference works in double precision and takes nothing
from the model. It sums the scene's own element signals with noise and ADC
quantization off, every element fired at the whole cycle of its transmit code
as the block fires it. The receive delays of record sample n come from the
geometry of the receive law alone (the point at range r(n) on its axis), and
every lane is evaluated at its exact time from the continuous echo, which is a
band-limited interpolation. The law's apodization, growing aperture and NORM bit
weight the lanes. The analytic signal of the beam over a window of 256 samples
(512 at 192 MSPS) is formed by the discrete Fourier transform, as
``scipy.signal.hilbert`` forms it, and its magnitude is searched to 1/256 sample
between samples through the same spectrum. This is the best time that a
delay-and-sum beam of that law can give. ``npa_sim`` and ``scene-test`` report
its figure over the same reflectors beside the design's, and a line whose
reference itself misses 1/8 sample is marked. ``make das-test`` (part of
``make test``) checks the reference on a point on the axis at the transmit
focus, where it must agree with the round trip within 1/64 sample at 64
elements and 96 MSPS and at 16 elements and 192 MSPS, and checks the peak
search on envelopes of known peak within 1/256 sample. The same beams then go
to ``dv/scipy/npa_das_check.py``, where the envelope of
``scipy.signal.hilbert``, interpolated by zero-padding its spectrum, must peak
within 1/256 sample of the reference's.

``--dump DIR`` writes these files:

================ ==============================================================
File             Contents
================ ==============================================================
``laws.txt``     the law table
``records.csv``  every output sample of every record
``gates.csv``    every gate of every result, decoded
``beams.csv``    fixed-point and double-precision beam, roll samples included
``rf_error.csv`` the RF error of every record
``tof.csv``      geometric round trip, measured position and the four budget
                 errors of every reflector, with the verdicts of the design and
                 of the reference
================ ==============================================================

``--model-only`` runs the scene through the model alone, with the trigger
timing emulated. It needs no design and serves to check laws and scenes.

Scenes
------

Every scene in ``dv/tests/cases`` runs under ``make scene-test``. Point
reflectors count towards the time-of-flight figure, and holes and the back wall
are printed only. The longitudinal scenes use 5,900 m/s at a pitch of 0.6 mm,
and the shear scenes 3,240 m/s at 0.3 mm. Every scene uses a 5 MHz probe of 60%
bandwidth.

=================== =================================================================== ======
Scene               Content                                                             Points
=================== =================================================================== ======
``backwall``        back wall at 25 mm under a 16-element linear scan at F-number 2,    0
                    envelope output decimated by 4, gate B following gate A, two sweeps
``deep_record``     points at 95 and 230 mm on the 40 degree axis, each measured by     6
                    laws of F-number 1, 2 and 3
``echo_levels``     six points from 10 to 50 mm and -45 to 45 degrees at F-number 1,    6
                    two of them 0.24 and 0.26 mm beside the 0 and -30 degree axes, run
                    at 0, -10, -20, -30 and -40 dB
``point_grid``      eight points from 10 to 28 mm and -24 to 24 degrees at F-number 2,  8
                    under a TCG ramp of 18 dB
``sdh_block``       four side-drilled holes from 10 to 30 mm                            0
``sector_long_f1``  longitudinal sector at F-number 1, points from 8 to 57 mm and       8
                    -60 to 60 degrees, two 0.3 mm beside the 0 degree axis
``sector_long_f2``  the same at F-number 2, 9 to 58 mm, three beside the 0 and 10       8
                    degree axes
``sector_shear_f1`` shear sector at F-number 1, 8 to 57 mm, two beside the 0 degree     8
                    axis
``sector_shear_f2`` shear sector at F-number 2, 10 to 59 mm, two beside the 0 degree    8
                    axis
``weak_echo``       a point at -6 dB and one 40 dB weaker, band-pass FIR of 2 to 9 MHz  2
=================== =================================================================== ======

The population is 54 point reflectors at the scenes' own levels. Every point lies
at a transmit focus of its law, and points beside an axis lie 0.2 to 0.3 mm off
it.

Measured figures
----------------

The records matched the model bit for bit in every scene that ran. These are the
time-of-flight counts of ``make scene-test`` at the default build and at the
16-channel corner (``NCH=16 NBEAM=1 CLK_PER_SAMPLE=2 ADC_W=14``), in point
reflectors within 1/8 sample of the geometric round trip, for the design and for
the exact delay-and-sum reference over the same reflectors:

=================== ================ ================ ================ ================
Scene               Default, design  Default, ref.    Corner, design   Corner, ref.
=================== ================ ================ ================ ================
``deep_record``     6 of 6           6 of 6           6 of 6           6 of 6
``echo_levels``     5 of 6           5 of 6           6 of 6           6 of 6
``point_grid``      8 of 8           8 of 8           8 of 8           8 of 8
``sector_long_f1``  6 of 8           7 of 8           6 of 8           6 of 8
``sector_long_f2``  7 of 8           6 of 8           7 of 8           7 of 8
``sector_shear_f1`` 8 of 8           8 of 8           8 of 8           8 of 8
``sector_shear_f2`` 8 of 8           8 of 8           8 of 8           8 of 8
``weak_echo``       2 of 2           2 of 2           2 of 2           2 of 2
All scenes          50 of 54, 92.6%  50 of 54, 92.6%  51 of 54, 94.4%  51 of 54, 94.4%
=================== ================ ================ ================ ================

Both builds miss the 95% target, and so does the reference at both. These
points missed, with their budget in samples of the build (``das``, ``knots``,
``cubic`` and the design's error, each against the geometric round trip):

========= =================== ===== ===================================== ====== ====== ====== ======
Build     Scene               Point Position                              das    knots  cubic  design
========= =================== ===== ===================================== ====== ====== ====== ======
default   ``sector_long_f1``  l1    0.30 mm beside the 0 degree axis,     +0.066 +0.007 -0.380 -0.450
                                    8 mm
default   ``sector_long_f1``  l6    60 degree axis, 43 mm                 -0.106 -0.172 -0.333 -0.153
default   ``sector_long_f2``  m5    0.20 mm beside the 10 degree axis,    +0.140 +0.148 +0.176 +0.129
                                    37 mm
default   ``echo_levels``     e6    0.26 mm beside the -30 degree axis,   -0.434 -0.422 -0.391 -0.383
                                    50 mm
corner    ``sector_long_f1``  l1    as above                              -0.321 -0.274 -0.168 -0.285
corner    ``sector_long_f1``  l2    -60 degree axis, 15 mm                -0.153 -0.188 -0.216 -0.255
corner    ``sector_long_f2``  m1    60 degree axis, 9 mm                  +0.664 +0.664 +0.664 +0.141
========= =================== ===== ===================================== ====== ====== ====== ======

At the default build the reference also misses l2 of ``sector_long_f1``
(+0.192) and m1 of ``sector_long_f2`` (+0.318), which the design brings within
1/8 sample (+0.099 and -0.014). Over the 54 points the RMS of each share was:

=================================== ============= =================
Share                               Default build 16-channel corner
=================================== ============= =================
exact delay-and-sum                 0.088         0.110
knot fit (``knots`` - ``das``)      0.023         0.034
1/16 delay and cubic (``cubic`` -   0.093         0.094
``knots``)
noise, echo processing and gate fit 0.096         0.115
(design - ``cubic``)
design against the round trip       0.093         0.064
=================================== ============= =================

The ``echo_levels`` figure per level, also from ``make scene-test``:

======== ============= =================
Level    Default build 16-channel corner
======== ============= =================
0 dB     5 of 6        6 of 6
-10 dB   5 of 6        6 of 6
-20 dB   3 of 6        2 of 6
-30 dB   2 of 6        1 of 6
-40 dB   2 of 6        0 of 6
======== ============= =================

On 8 shared cores a first ``scene-test``, which fits every law, took 12 minutes
at the default build and 8 minutes at the corner with three scenes at a time,
besides verilating the design. The figures of ``make scene-test-nonorm`` were
last measured against an earlier expected time (the amplitude-weighted centroid
of the transmit arrivals) and have not been repeated.

Time-of-flight budget
---------------------

We read the causes of the misses off the budget columns. Unless stated, the runs
are those of ``make scene-test`` above.

* A point beside a steered axis carries a first-order delay-and-sum bias. Across
  a symmetric aperture the rays to a point beside the axis are not symmetric
  about a steered axis, so the odd path differences do not cancel. The
  reference itself puts e6 (0.26 mm beside the -30 degree axis at 50 mm) 0.43
  sample early and m5 (0.20 mm beside the 10 degree axis at 37 mm) 0.14 sample
  late, and the design follows within 0.06 sample. No law of the block can
  remove this, because the beam is focused on its axis.
* On the 0 degree axis the same terms cancel, and the reference puts l1 of
  ``sector_long_f1`` within 0.07 sample at the default build. The design is
  0.45 sample early there, and the budget puts 0.39 of it in the 1/16-sample
  delays with the cubic interpolator. With noise off (``--model-only`` on a copy
  of the scene) the model gives -0.387 and the ``cubic`` column -0.380, so the
  share is the block's delay resolution. At 8 mm the delays of the outer lanes
  change fast, their rounding error changes from sample to sample, and the
  envelope of a 12-sample-sigma echo is flat enough near its peak that this
  moves it by tenths of a sample. The share changes sign with small changes of
  the delays (+0.32 with the knots before the transmit-rounding correction), so
  it behaves as noise, not as a bias that a law could take out.
* At 60 degrees and short range the aperture grows across the echo while the
  lanes arriving at the edge are weaker or stronger than the mean, which tilts
  the normalized envelope. The reference puts l2 and m1 0.19 and 0.32 sample
  late at the default build. Holding the lane weights at their value at the
  echo (``--model-only``, a change of the reference that was not kept) gave
  +0.013 and -0.018. At the corner, with 16 elements, the same holds for m1
  (+0.66, and +0.004 with the weights held), and the design's gate, with a fit
  span of 8, lands closer (+0.14) than the reference's envelope peak.
* At the corner the element directivity moves l2 on the -60 degree axis. The
  reference gives -0.15 sample, and -0.04 on a copy of the scene with
  directivity off (``--model-only``, noise off). On l1, 0.30 mm beside the 0
  degree axis at 8 mm, the reference gives -0.32 sample at the corner, -0.20
  with the weights held, -0.24 with directivity off and -0.15 with both, so
  the growing aperture, the directivity and the off-axis position each take a
  share there.
* The eight-knot fit adds 0.02 to 0.03 sample RMS. Its largest share, 0.07
  sample, is at the 60 degree points l2 and l6.
* The block fires at whole cycles. ``model/laws.py`` takes the aperture-weighted
  mean of the transmit rounding out in the receive delays (see Focal laws), so
  the ``knots`` column includes that correction and the ``das`` column does not.
* Noise and ADC quantization move the fit on a weak echo, which the figures per
  level show.

Two changes were tried against the target. The correction of the transmit
rounding is kept. A knot fit that weights the aperture-weighted error four times
over the pulse at the transmit focus cut the knot share of l6 from -0.066 to
-0.019 sample, but with ``--model-only`` it left the counts of both
longitudinal sectors unchanged and moved other shares by as much, so it was not
kept. A transmit aperture limited to the receive F-number at the focus was
measured too (``--model-only``). It cut the reference's error on m5 to 0.065 but
raised that on l1 to 0.235 sample, and it was not kept either.
