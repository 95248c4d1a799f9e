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
scenes). Logs and dumps go to ``$(BUILD_DIR)/scenes``.

=================== ============================================================
Option              Meaning
=================== ============================================================
``--scene NAME``    scene in ``dv/tests/cases``, or a path to a scene file
``--laws SET``      law set of the scene, default its ``laws`` key
``--seed N``        replaces the scene's seed
``--dump DIR``      writes the law table, records, gate results and figures
``--model-only``    runs the model without the design
``--law-file FILE`` uses a law table instead of running ``model/laws.py``
``--budget N``      cycle budget of each sweep instead of the computed one
=================== ============================================================

Operation
---------

A run goes through these steps.

#. Reset, then a check of ID, PARAM0 and PARAM1 against the build.
#. ``model/laws.py`` writes the law table for the scene's geometry and the
   build's sample rate, channel count and delay depth.
#. The laws used by the run are written into law memory, then sequence
   table 0, ``SWEEP_NEXT`` and a swap. The settings follow with a commit. Every
   write is also given to the model, and every response is compared.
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
are on. An assertion that fires stops the run with a non-zero exit status.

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
=================== ==================== ============================================================

Reflector lines:

=========================================================== ====================================
Line                                                        Echo
=========================================================== ====================================
``point x=X z=Z amp=DB`` or ``point angle=A range=R amp=DB`` point scatterer, spherical spreading
``sdh angle=A range=R radius=RAD amp=DB``                   side-drilled hole, path shortened by
                                                            the radius on each leg, cylindrical
                                                            spreading
``backwall depth=Z amp=DB``                                 specular plane parallel to the array
=========================================================== ====================================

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
the expected echo. Gate A of every other law covers the whole record.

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
``--report``                     worst lane and aperture-weighted delay error per law
================================ ==========================================================

The receive delay of channel i for record sample n is

   d_i(n) = C - (|Q(n) - x_i| - r(n)) / λs

where Q(n) is the point at range r(n) on the beam axis, x_i the element, λs the
path per sample and C a common offset that keeps every delay of an active lane
non-negative. Record sample n is formed from echoes that left the origin at
S + n - C samples after the fire strobe, so r(n) follows from that time less the
transmit time to the origin. A list of foci or F-numbers gives one law for each
value, F-numbers varying fastest.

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
active lane, and the worst and RMS aperture-weighted error over the record, all
in samples. For 64 elements at 0.6 mm, 5,900 m/s, 96 MSPS, a transmit focus of
30 mm, S = 100 and L = 16,384, at angles -70 to 70 degrees in steps of 35:

========= =============== ======================= ======================
F-number  worst lane      worst aperture-weighted RMS aperture-weighted
========= =============== ======================= ======================
1         2.89            0.166                   0.095
2         2.37            0.136                   0.074
3         1.87            0.112                   0.059
========= =============== ======================= ======================

These figures are set by the fit itself. The focusing term falls as the inverse
of the range, and eight quadratic segments over 16,384 samples leave about this
much. The worst lane errors lie near the surface in that case, because S = 100
lies before the transmit reaches the origin while the aperture grows from record
sample 0, so the aperture there is wider than the F-number asks. With S at the
near range (``--range 8:510``) the worst aperture-weighted error is below
0.06 sample at F-numbers 1 to 3.

The table states the time offset of the record: record sample n is the echo at
S + n - ``time_offset`` samples from the fire strobe. With the reset FIR (a
pure delay of 31 samples) and the Hilbert path, record sample n is b[n] exactly.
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

Time of flight. The expected record position of a reflector is

   n = t_tx + t_p + |Q - o| / λs + time_offset - S

in samples, where t_tx is the arrival of the transmit wave at the reflector,
t_p the probe delay and o the origin of the receive law. t_tx is the stationary
point, over the firing elements, of
fire time plus path, taken from the ideal (unrounded) transmit delays and refined
by a parabola through three elements. The measured position is gate A's peak
position divided by 16, with the fit-valid bit set. Only point reflectors count
towards the 95% figure. A hole echoes from a patch of its surface that a point
focal law does not model, so its lines are printed but not counted, and a back
wall is printed against the normal-incidence round trip.

``--dump DIR`` writes these files:

=============== ==============================================================
File            Contents
=============== ==============================================================
``laws.txt``    the law table
``records.csv`` every output sample of every record
``gates.csv``   every gate of every result, decoded
``beams.csv``   fixed-point and double-precision beam, roll samples included
``rf_error.csv`` the RF error of every record
``tof.csv``     expected and measured position of every reflector
=============== ==============================================================

``--model-only`` runs the scene through the model alone, with the trigger
timing emulated. It needs no design and serves to check laws and scenes.

Limits
------

The time-of-flight figure depends on the scene as well as on the design, and
the model shows the same values as the design when records match. We have seen
these effects in the model alone:

* A reflector away from the transmit focus receives element wavelets spread in
  time, and the beam pulse is skewed. The scenes therefore place each point at
  the focus of its law.
* Near the surface the receive curvature of dynamic focusing changes within the
  pulse and skews it, by up to half a sample at 10 mm with 16 elements at
  192 MSPS.
* The 31-tap Hilbert path leaves a ripple on the envelope at twice the centre
  frequency. The three-point fit then errs by up to about 0.13 sample,
  depending on where the peak falls between samples.
