TFM scene harness
=================

The TFM scene harness ``npa_tfm_sim`` runs ``npa_tfm_top``, built by Verilator,
on full-matrix data that it synthesizes from the beamformer harness's scene
machinery (``dv/harness/scene.*`` and ``echo.*``, linked as a library). It
loads the frame settings through the AXI4-Lite port as firmware would, lets the
internal timer trigger the shots, adds the echo of every element from the fire
strobes that the design drives, and compares every image beat with the C++
model of the engine. A Python reference then forms the same frames in
double precision, once with the engine's Hilbert FIR and once with
``scipy.signal.hilbert``, and prints the image error and the location of each
point reflector.

::

   make tfm-sim BLOCK=tfm
   build/npa_tfm_sim --scene tfm_long_under --seed 5 --dump out/

``make tfm-sim BLOCK=tfm`` builds ``$(BUILD_DIR)/npa_tfm_sim`` for the build
given to make and places ``build/npa_tfm_sim`` for the default build.
``make test BLOCK=tfm`` runs ``tfm-scene-test``, which runs the scenes
``dv/tests/cases/tfm_*.scene`` on their own seeds, ``TFM_SCENE_JOBS`` at a
time (4 by default), and fails when a scene fails or cannot run, or a target is
missed. ``TFM_SCENES=NAME`` picks scenes. Logs and dumps go to
``$(BUILD_DIR)/tfm_scenes``. ``make tfm-scene-model BLOCK=tfm`` runs the same
scenes on the model alone, from a harness build that holds no design
(``$(BUILD_DIR)/npa_tfm_sim_model``), with logs in
``$(BUILD_DIR)/tfm_scenes_model``.

==================== =============================================================
Option               Meaning
==================== =============================================================
``--scene NAME``     scene in ``dv/tests/cases``, or a path to a scene file
``--seed N``         replaces the scene's seed
``--dump DIR``       folder for the run's data, images and figures, default
                     ``build/tfm_sim/NAME``
``--model-only``     runs the model without the design
``--python EXE``     Python for ``model/tfm_grid.py`` and the reference, default
                     ``python3``
==================== =============================================================

Grid script
-----------

``model/tfm_grid.py`` turns a grid in millimetres into the shadowed settings of
the engine. It prints a register table, or JSON with ``--json``, which the
harness reads. Distances become one-way delays in samples with ten fraction
bits, ``round(d * fs / v * 1024)``.

===================== ===========================================================
Option                Meaning
===================== ===========================================================
``--velocity``        m/s
``--pitch``           element pitch in mm
``--channels``        ``NCH`` of the build, default 64
``--elements``        elements of the array, 0 takes ``NCH``
``--cps``, ``--fs``   cycles per sample, and the sample rate (0 is 384 MHz / CPS)
``--fnumber``         F-number of the aperture, 0 opens it fully
``--x=LOW:HIGH``      lateral span in mm from the array centre
``--z=LOW:HIGH``      depth of the first and the last row in mm
``--nx``, ``--nz``    columns and rows, ``--nx`` from the span when left out
``--m``               columns per element pitch (``PITCH_M``)
``--start``           S in samples
``--length``          L in samples
``--t0``              round-trip correction in samples
``--tx``              transmit list ``FIRST[:COUNT[:STRIDE]]``
``--out-shift``,      the registers of the same name
``--fire-width``,
``--shot-period``,
``--dc-shift``
``--depth``,          ``ASCAN_DEPTH`` and ``NPIX_MAX`` of the build, for the grid
``--npix-max``        check
``--json``            JSON with the registers, their offsets and the grid in mm
===================== ===========================================================

The column step is the pitch over M, because the engine places element r at
lattice index M r. Element 0 lies at -(N - 1) p / 2 from the array centre, and
the columns are centred on the middle of ``--x``. ``X_OFF`` is column 0 less
element 0, ``Z0`` the first row, ``DZ`` the row step, and ``APERTURE`` is
``round(1024 / (2 F))`` capped at 4095. The script refuses a grid that a commit
would refuse, and a value that does not fit its field. It also prints the pitch
as the rounded ``DX`` gives it, and the span of read positions that the grid
needs, with a warning when part of it falls outside the capture. Reads outside
the capture are zero in the engine, so the warning is harmless where the
aperture leaves those pairs out.

Scene files
-----------

A TFM scene uses the beamformer's scene format (velocity, pitch, elements,
``fs``, pulse, noise, seed, ``ready`` and the ``point``, ``sdh`` and
``backwall`` lines) and adds keys that start with ``tfm.``. A scene with any
``tfm.`` key needs no law set.

==================== ==========================================================
Key                  Meaning
==================== ==========================================================
``tfm.x``            lateral span in mm, as ``--x``
``tfm.z``            depth span in mm, as ``--z``
``tfm.nx``           columns, from the span when left out
``tfm.nz``           rows
``tfm.m``            ``PITCH_M``
``tfm.fnumber``      F-number
``tfm.tx``           transmit list
``tfm.start``        S
``tfm.length``       L
``tfm.t0``           correction in samples, ``auto`` (the default) for T_TX /
                     CPS plus the lag of the synthesized pulse
``tfm.out_shift``    ``OUT_SHIFT``
``tfm.dc_shift``     ``DC_SHIFT``
``tfm.fire_width``   ``FIRE_WIDTH``
``tfm.rx_weight``    ``flat`` (1023) or ``hann``
``tfm.tx_weight``    ``flat`` or ``hann``
``tfm.frames``       frames in the run, each armed after the last one ended
``tfm.stall``        cycles that ``m_img_tready_i`` is held low from the first
                     beat offered in each frame
``tfm.place_seed``   seed of the offsets of the point reflectors from their
                     pixel centres
``tfm.place_offset`` largest of these offsets in steps, 0.45 by default
==================== ==========================================================

The first ``ready`` value is the chance that ``m_img_tready_i`` is high in a
cycle. A stall longer than the output FIFO takes to fill makes the engine pause
pixel issue during the last transmit, and the timer's triggers in that time are
overruns. The harness prints the longest time an offered beat waited.

Operation
---------

A run goes through these steps.

#. The scene is read and ``model/tfm_grid.py`` gives the register values. The
   harness sets ``SHOT_PERIOD`` to T_SETUP + CPS + (S + L - 1 + H) CPS +
   NZ T_ROW + 4096, which is longer than any shot while the pipeline constants
   are open.
#. Each point reflector is moved to the pixel centre nearest the position in
   the scene file, and then by an offset drawn uniformly from
   [-``tfm.place_offset``, ``tfm.place_offset``] steps in each axis, column
   first, in the order of the file. The offsets come from the scene's
   ``tfm.place_seed`` through the seeded generator of the echo synthesis, so
   they repeat on every build and compiler. A scene without that key keeps its
   points where the file puts them. Holes and the back wall are never moved.
#. Two clock cycles run from the random initial state with the reset released
   and the design's assertions off. Verilator acts on the first fall of
   ``rst_ni`` only once the model has been clocked, so these cycles stand in
   for power-up. The reset is then held for eight cycles with the assertions
   on, and every port must be quiet from the first of them. Strobes start two
   cycles after the release and run to the end.
#. ID and PARAM0 are read and checked against the build.
#. CTRL, IRQ_ENABLE, every shadowed setting, the receive and transmit weights
   and the gain trims (0x4000) are written, then CMD.COMMIT. ERR.COMMIT_REFUSED
   must stay clear. The model gets the same writes in the same order.
#. IRQ_STATUS is cleared, and ``irq_o`` must fall.
#. For each frame, CMD.ARM is written and the clock runs until the frame's
   last beat is taken, within a budget of four shot periods a transmit.
   ``irq_o`` must be high 16 cycles later, and IRQ_STATUS is cleared.
#. The clock runs four more shot periods, at most 100,000 cycles, and no beat
   may leave.

Every fire strobe is checked as it comes. Exactly one element fires, its
strobe rises T_TX cycles after an ADC strobe, it is ``FIRE_WIDTH`` cycles wide,
and the elements follow the transmit list. The wall index of that ADC strobe is
the fire index F, which goes to the model, and the echo synthesis places the
pulse at the rising edge of ``fire_o``. The image sink checks that ``tvalid``
holds its beat until taken and that ``tlast`` is low while ``tvalid`` is low.

Each frame of the stream must have NX NZ / 4 beats with FRAME_START on the
first, ROW_START on the first of every row, TRUNCATED clear, and OVERRANGE on
the last exactly when a channel had its overrange bit set within a capture
window of the frame. The design's beats are compared with the model's in order,
with data, TUSER and TLAST. The first ten differences are printed with their
frame, row and column. A failed assertion of the design ends the run as a
failure. Simulation time advances by one unit each half cycle.

The run writes ``fmc.i16`` (every strobe of every channel), ``run.json`` (the
fires, weights, reflectors and the grid script's output) and the frames as
``image_engine_N.u16`` and ``image_model_N.u16`` to the dump folder, and then
runs ``dv/tfm/scipy/npa_tfm_ref.py`` on it. In a model-only run the model's
frames are the engine's, and the harness fires each shot one timer period after
the last on the wall index.

References and figures
----------------------

``npa_tfm_ref.py`` forms three images of every frame from the dumped ADC words,
following the channel processing, analytic samples, delays and pixel sum of the
TFM interface specification.

* The fixed-point image follows every rounding and width of the specification.
  It is written without the model's code, and the engine's frame must match it
  pixel for pixel, so a frame is checked against two implementations.
* The same-algorithm reference uses the same grid and the same integer read
  positions (P, p16, k and f), with the gain trim, Hilbert FIR, interpolation,
  weights, magnitude and output shift in double precision and no rounding or
  saturation.
* The SciPy reference is the same with Q taken from ``scipy.signal.hilbert`` of
  the whole processed stream of each channel.

The image error is -20 log10(e / 65535), where e is the RMS over all pixels of
the engine's image less the reference. The target is at least 66 dB against the
same-algorithm reference for every scene. The error against the SciPy
reference is printed for information, and it mostly measures the band edges of
the 63-tap FIR. An image equal to its reference prints 999 dB.

For the location figure, the nearest pixel of a point reflector is found from
the grid as programmed, and the 5 x 5 pixels centred on it (cut at the grid
edge) are searched in the engine's image. The reflector is located on a frame
when the nearest pixel is larger than every other pixel of that window. A tie
counts as a miss, and so does a reflector outside the grid. Every frame of every
scene is searched, and a reflector counts as located only when it is located on
each frame of its scene. The target is 95% of the point reflectors of all scenes
together. The log gives each reflector's offset from its nearest pixel in steps
and whether the same-algorithm reference locates it too, which tells a miss of
the fixed-point arithmetic from a miss of the algorithm on that grid. The
offsets stop 0.05 of a step short of the midpoint, because a reflector midway
between two pixels has no nearest pixel and would be located by chance.

The scene test holds the worst scene's error to the target and the sum of the
location counts to 95%. A miss fails unless ``dv/known_issues.tsv`` has a
``tfm-error-target`` or ``tfm-location-target`` row for the build.

Scenes
------

All scenes use a pulse of 60% bandwidth, a 0.6 mm pitch, noise at -66 to
-70 dBFS, ADC quantization, element directivity, and 16 or 8 transmits. Points
are at -20 dBFS at an element (-14 dBFS in the corner scenes). The pulse is at
5 MHz, and at 10 MHz in the corner scenes, whose sample rate is 192 MHz. A 5 MHz
pulse at 192 MHz lies partly below 0.03125 of the sample rate, where the band of
the default Hilbert table starts, and the SciPy figure of those scenes fell to
50 dB with it.

The point lines of each scene give pixel centres, and the harness moves every
point from there by up to 0.45 step in each axis, from the scene's
``tfm.place_seed`` (7101 to 7107). The depths and places below are those of the
pixel centres.

=================== ====== ======== ======= === ======== ========= ====== ===========================
Scene               m/s    Elements Grid    M   Transmit S, L      Points Depth and place
=================== ====== ======== ======= === ======== ========= ====== ===========================
tfm_long_under      5,900  64       64 x 64 1   2:16:4   0, 1024   12     5 to 25 mm, under, 2 frames
tfm_long_side       5,900  64       64 x 64 1   2:16:4   900, 2048 12     30 to 60 mm, under and
                                                                          beside (x to 43 mm)
tfm_shear_under     3,240  64       64 x 64 2   2:16:4   0, 1536   12     5 to 20 mm, under
tfm_shear_side      3,240  64       64 x 64 1   2:16:4   1350,     12     24 to 40 mm, under and
                                                         2048             beside (x to 39 mm)
tfm_holes_wall      5,900  64       64 x 64 1   0:16:4   0, 1280   0      three holes at 10 to 22 mm,
                                                                          back wall at 30 mm, Hann
                                                                          weights, stream stalled
                                                                          40,000 cycles
tfm_corner_long     5,900  16       32 x 16 1   0:8:2    480, 512  6      8.5 to 12.5 mm, under
tfm_corner_shear    3,240  16       32 x 32 1   1:8:2    680, 512  6      6 to 8.5 mm, under
tfm_corner_dc       5,900  16       32 x 16 1   0:8:2    480, 512  6      9 to 13.5 mm, under, ADC
                                                                          offset of 40 codes,
                                                                          ``DC_SHIFT`` 5, 2 frames
=================== ====== ======== ======= === ======== ========= ====== ===========================

The array spans 37.8 mm at 64 elements, so a point beyond 18.9 mm from the
centre lies beside it. The corner scenes fix the sample rate at 192 MHz, so they
run alike on every build. The default build runs all eight scenes, with 66 point
reflectors. Other builds run the three corner scenes, because the others need
64 channels and 2,048 capture samples. At the default build the model-only run
of the eight scenes takes about 90 s with four jobs, most of it in the Python
references.

Results
-------

With the design in the loop, ``make test BLOCK=tfm`` (target
``tfm-scene-test``) gives the figures below. Every frame of the design matched
the model beat for beat and the fixed-point reference pixel for pixel, and every
fire, stream and frame check passed.

============================== ============== ================ ============
Build                          Image error    SciPy reference  Location
============================== ============== ================ ============
default (NCH 64, CPS 4)        91.7 dB worst  75.1 dB worst    58 of 66
NCH 16, CPS 2, ADC_W 14,       93.1 dB worst  75.3 dB worst    18 of 18
ASCAN_DEPTH 512, NPIX_MAX 4096
============================== ============== ================ ============

The default build misses the location target of 95% (58 of 66 is 87.9%), and
``dv/known_issues.tsv`` lists it. The corner build meets it. At the default
build, ``make tfm-scene-model BLOCK=tfm`` gives the same location figure from
the model alone, and image errors within 0.2 dB of these, because the echo
synthesis sees the design's fire strobes in one run and the harness's schedule
in the other.

The output shift of each scene puts the reference peak between -10 and -3 dBFS.
The worst image error is that of ``tfm_corner_dc``, where the DC filter's
estimate is floored in the engine and exact in the reference. The other scenes
are at 104 to 107 dB, far above the target, because the output step (4 to 64
image units, at an ``OUT_SHIFT`` of 2 to 6) is much coarser than the rounding
inside the sum.

Missed points
-------------

The eight points below are missed on every frame of their scene. The
same-algorithm reference misses them too, so none is a fault of the fixed-point
arithmetic. ``dv/tfm/scipy/npa_tfm_peak.py FOLDER LABEL`` forms the pixels
around one point from a run's dump with the delays computed exactly in mm, and
with ``--no-aperture`` it sums every element pair at every pixel. It gives the
same largest pixel as the engine for all eight, and it also prints the curvature
of the peak at the point in steps.

========== ================ ============== ======== =====================
Point      Position (mm)    Offset (steps) Largest  Cause
========== ================ ============== ======== =====================
l3         (9.56, 7.68)     (+0.43, +0.44) (+1, 0)  aperture cut
s4         (40.13, 38.24)   (+0.22, +0.30) (0, +1)  aperture cut
s8         (19.34, 48.36)   (-0.44, -0.45) (-1, 0)  tilted peak
s12        (27.06, 59.71)   (+0.44, +0.39) (+1, 0)  tilted peak
u3         (29.19, 27.16)   (+0.31, +0.42) (0, +1)  tilted peak
u4         (38.98, 28.31)   (-0.37, -0.05) (-1, +1) tilted peak, aperture
                                                    cut
u8         (16.76, 33.30)   (-0.41, -0.40) (0, -1)  tilted peak
u12        (30.28, 39.33)   (+0.14, +0.36) (0, +1)  tilted peak
========== ================ ============== ======== =====================

The offset is that of the point from its nearest pixel, and the largest pixel
is given relative to the nearest one, in columns and rows. l3 is in
``tfm_long_under``, the s points in ``tfm_long_side`` and the u points in
``tfm_shear_side``.

* Aperture cut. The F-number admits an element pair to a pixel only within a
  lateral distance that grows with depth, so neighbouring pixels sum different
  numbers of pairs, and the image steps at the edge of each set. Near the
  point, the larger set can outweigh the fall of the peak. l3 and s4 are
  located when every pair is summed at every pixel.
* Tilted peak. A point beside the array, or under its edge, sees the aperture
  from one side, so its peak is narrower along the line to the aperture than
  across it, and that line is oblique to the grid. The curvature then has a
  cross term (xz of 0.4 to 1.7 in size, against xx and zz of -0.9 to -5.0),
  and the pixel nearest in the peak's own shape is a neighbour of the one
  nearest in mm when the point lies near a corner of its pixel. Opening the
  aperture does not locate these.

Two changes of the scene settings were tried on the model alone, and neither
located more points. Opening the aperture fully (``tfm.fnumber = 0``, with the
output shift raised where the peak would clip) located l3 and s4 but lost l2
and l4 and three points of ``tfm_corner_shear`` to tilted peaks, whose cross
term the flat pixels of that scene (0.6 by 0.08 mm) stretch, and located 55 of
66. Square pixels (the row step set to the column step in every scene with
points) located 57 of 66. A design change that would help is a soft edge of
the aperture, a weight that falls over a few elements instead of a cut, which
removes the step. The tilted peaks belong to the algorithm and the criterion,
and square pixels did not remove them.

With two cores and four jobs on a busy machine, the eight scenes take about six
minutes at the default build, the longest scene about four, and the three
corner scenes about half a minute at the corner build. The Verilator build of
the design takes about three minutes more.
