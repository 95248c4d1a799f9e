Transmit sweep harness
======================

The transmit sweep harness ``npa_txc_sim`` runs whole sweeps of the coded
transmit beamformer on its C++ model (``model/txc``, linked as a library). The
law script ``model/txc_laws.py`` turns an array geometry and a code into
waveforms, descriptors, laws, a sequence table and the register writes that
firmware would make. The harness serves those writes through the model's
register port, one every three cycles with strobes every ``CPS`` cycles, lets
the internal timer fire the sweep at the shortest shot period, and records every
element's words and enables from the fire cycle of each shot. A Python
reference then measures the output error, the delay error of every element and
the focus error of every law in double precision.

::

   make txc-sim BLOCK=txc
   python3 model/txc_laws.py --code golay --angles=-20:20:20 --out run.json --regs run.regs
   build/npa_txc_sim --regs run.regs --dump run/
   python3 dv/txc/scipy/npa_txc_ref.py --laws run.json --dump run/

``make txc-sim BLOCK=txc`` builds ``$(BUILD_DIR)/npa_txc_sim`` for the build
given to make, with the build's parameters compiled in, and places
``build/npa_txc_sim`` for the default build.

==================== ==========================================================
Option               Meaning
==================== ==========================================================
``--regs FILE``      register writes, one ``address value`` pair in hex a line
``--dump DIR``       folder for the recorded shots
``--timeout CYCLES`` longest sweep after the arm, 4,000,000 by default
==================== ==========================================================

The harness fails when a write is refused, when the sweep does not end within
the time-out, or when the sweep is not clean: ``CNT_SHOTS`` differs from the
shots seen on ``trig_o``, ``CNT_SWEEPS`` is not 1, or ``CNT_OVERRUN``,
``CNT_SKIPPED``, ``CNT_CLIPPED`` or ``ERR`` is not zero. The dump holds
``shots.txt`` (shot, law, select, fire cycle and recorded cycles per line) and,
per shot, the words as 32-bit integers and the enables as bytes, element by
element, from the fire cycle to the last enable.

Law script
----------

Elements sit at ``(e - (N - 1) / 2) * pitch`` on a line. A focused law places
the focal point at the focal distance along the steering angle and delays each
element by the difference between the longest path and its own, so all
wavefronts reach the focal point together. A plane-wave law (focal distance 0)
delays each element by ``x sin(angle) / velocity``. Delays are rounded to 1/16
cycle at 384 MHz, and the script stops when one exceeds 4,095 + 15/16 cycles.

============= ================================================================
Code          Waveforms and sequence
============= ================================================================
``tone``      Hann-windowed burst of ``--cycles`` at ``--frequency``
``chirp``     linear chirp over ``--chirp LOW:HIGH`` MHz in ``--duration``
              microseconds, with raised-cosine edges over a quarter of it
``barker13``  Barker 13 phase code, each chip ``--chip-cycles`` carrier cycles
``golay``     the two codes of a Golay pair of ``--golay-length`` in
              descriptors 0 and 1, each law fired with select 0 and 1
``hadamard``  the tone burst, with one law per angle for each of the first
              ``--hadamard-rows`` rows of the Hadamard matrix as weight signs
============= ================================================================

Phase-coded chips are whole carrier cycles, so every sign change falls on a zero
crossing. Waveforms are scaled to ``--amplitude`` of full scale, rounded to
DAC_W bits and packed from row 0, one descriptor each. Weights are the
apodization (``none``, ``hann`` or ``hamming``) times 1,023, rounded.

The writes follow the order that firmware uses on an idle block: waveforms
through the broadcast region, descriptors, all laws in one stream from law 0,
the sequence table 0, ``SWEEP_NEXT`` with the banks that the laws occupy,
``PRF_PERIOD`` set to the shortest shot period, ALIGN clear, EN_LEAD and EN_TAIL,
a commit with a swap, ``CTRL`` and the arm. The shortest shot period is

   P_min = max(T_SETUP + T_TX + EN_LEAD + EN_TAIL + W + 3, T_SETUP + 1 + T_FETCH)

with W the largest D_i + L over the entries of the sweep.

Figures
-------

The reference recomputes every word in double precision from the waveform, the
programmed delay D and the weight: exact Lagrange cubic weights on the nodes -2,
-1, 0 and 1 at -f/16, the weight as w / 1024, and no rounding or saturation.

* Output error. The RMS difference between the emitted and the reference
  words over words -1 to L + 1, with every other word of the shot counted against
  zero, in dB below the full-scale code 2^(DAC_W - 1) - 1. The worst element
  of the run is reported.
* Delay error. Each element's words are cross-correlated with its waveform with
  SciPy's FFT, 32 times upsampled, and the peak is refined by a parabola. Its lag,
  less T_TX + EN_LEAD, is compared with D / 16. The worst element of every law is
  reported.
* Focus error. Each element's words are delayed by its geometric path to the
  focal point, summed, and matched-filtered with the waveform. The peak is
  compared with the longest path over the velocity, the focal time of the law.
  For Hadamard rows each element's share is multiplied by the sign of its
  weight, as the decoder does, because the field of a row other than 0 cancels
  at the focal point.

The reference also checks that the shots play the sequence in order, one shot
period apart, and that every enable is high exactly from T_TX + D_i - 1 to word
L + 1 plus EN_TAIL, with silent elements quiet throughout. For each waveform it
prints the energy above a tenth of the clock rate, because the delay target
applies to waveforms whose content lies below it.

Sweep runs
----------

``make test BLOCK=txc`` runs ``txc-sweep-test``. It runs the runs
``dv/tests/cases/txc_*.run`` (arguments of the law script, to which the target
adds the build's ``NCH``, ``DAC_W``, ``WAVE_DEPTH``, ``NWAVE`` and ``NLAW``),
``TXC_RUN_JOBS`` at a time (2 by default), and fails when a run fails or gives
no figures, or a target is missed. A miss fails unless ``dv/known_issues.tsv``
lists it for the build (checks ``txc-error-target``, ``txc-delay-target`` and
``txc-focus-target``). ``TXC_RUNS=NAME`` picks runs. Logs and dumps go to
``$(BUILD_DIR)/txc_runs``. The output error target holds from DAC_W 12 up, and
narrower builds print their figure without one.

The default build runs the ten full runs, and every other build the ten corner
runs ``txc_corner_*``, which fit 16 elements, 256-sample waveforms, two
descriptors and 32 laws. Each code is run at 5,900 m/s and at 3,240 m/s with
steering angles of -20, 0 and 20 degrees, every law focused. The chirp runs at
3,240 m/s set EN_LEAD to 5 and EN_TAIL to 3, and the others leave both at 0.

============= ====================================== ====================================
Code          Default build (64 elements, 0.6 mm)    Corner runs (16 elements, 0.3 mm)
============= ====================================== ====================================
tone          6 MHz, 3 cycles, Hamming (192 samples) 12 MHz, 3 cycles, Hamming (96)
chirp         2 to 8 MHz in 2 us (768)               4 to 16 MHz in 0.5 us (192)
Barker 13     6 MHz chips (832)                      24 MHz chips (208)
Golay pair    length 4, 6 MHz chips (2 x 256)        length 4, 24 MHz chips (2 x 64)
Hadamard      4 rows of the tone burst               4 rows of the tone burst
focus         30 mm at 5,900 m/s, 20 mm at 3,240 m/s 15 mm at 5,900 m/s, 10 mm at 3,240 m/s
============= ====================================== ====================================

The figures below are the worst over the ten runs of each build, measured by
``make txc-sweep-test BLOCK=txc`` with the build's parameters. The corner build
is NCH 16, DAC_W 8, WAVE_DEPTH 256, NWAVE 2, NLAW 32 and ``CLK_PER_SAMPLE`` 2.

===================== ============ ============ ============ ================
Build                 Output error Delay error  Focus error  Run time, 2 jobs
===================== ============ ============ ============ ================
default               76.4 dB      0.0050 cycle 0.0035 cycle 41 s
corner                51.9 dB      0.056 cycle  0.011 cycle  35 s
                      (no target)  (miss)
corner at DAC_W 12    76.3 dB      0.0065 cycle 0.010 cycle
target                66 dB from   1/32 + 1/128 1/16 cycle
                      DAC_W 12     cycle
===================== ============ ============ ============ ================

The corner build misses the delay target in its tone runs. The elements that
miss carry Hamming weights of 83 and 124, so their 8-bit words span 10 to 14
codes and the rounding of each word moves the correlation peak. The miss is
listed in ``dv/known_issues.tsv``. An apodization that leaves the edge elements
with a few codes has the same effect at any width: a Hann window, whose edge
weights round to 2, gave 0.033 cycle at DAC_W 12, so the runs use Hamming.

The phase-coded corner waveforms, with chips at 24 MHz, hold 13 to 17 dB less
energy above a tenth of the clock than below it. They are beyond the
content the delay target assumes but meet it all the same. At the default build
every waveform lies at least 33 dB below.

Every run loads through the register port and sweeps on the model only. The
design is not in the loop, because every word and enable of the design is
checked against the same model by the top-level testbench.
