#!/usr/bin/env python3
"""Compare the model's fixed-point echo chain with SciPy in double precision."""

import argparse
import pathlib
import re
import subprocess
import sys

import numpy as np
import scipy.signal

# SPECIFICATION NUMBERS
CHAIN_LEAD = 31  # Ir[n] = y[n + 31] at every CLK_PER_SAMPLE
FIR_TAPS = 64
CORE_CLOCK_MHZ = 384.0
HILBERT_LOW_MHZ = 3.0
HILBERT_HIGH = 0.45  # of the sample rate
HILBERT_TOLERANCE = 0.01
ROOT = pathlib.Path(__file__).resolve().parent.parent.parent


def hilbert_coefficients(cps):
    count = 8
    while count * cps < 64:
        count *= 2
    return count


def roll(cps):
    return 32 + 2 * hilbert_coefficients(cps) - 1


def sample_rate_mhz(cps):
    return CORE_CLOCK_MHZ / cps

# LIMITS
# Errors are RMS over the record without 64 samples at either end. The
# compression error is in LSB of the 16-bit output, the envelope error in dB
# below the peak of the SciPy envelope.
EDGE = 64
COMPRESSION_LIMIT_LSB = 0.35
WIDTH_MARGIN = 1.10  # compressed -6 dB width against SciPy's
SEEDS_PER_CASE = 3
ECHO_LIMIT_DB = -60.0


def run_model(driver, commands):
    result = subprocess.run([driver], input="\n".join(commands) + "\n", capture_output=True,
                            text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"model driver failed: {result.stderr.strip()}")
    shots = []
    for line in result.stdout.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "shot":
            shots.append({})
        elif words[0] in ("beam", "record"):
            values = np.array([int(word) for word in words[2:]], dtype=np.int64)
            if len(values) != int(words[1]):
                raise RuntimeError(f"short {words[0]} line from the model driver")
            shots[-1][words[0]] = values
        elif words[0] == "closing":
            shots[-1]["closing"] = int(words[1], 16)
        elif words[0] == "gate":
            shots[-1]["gate"] = [int(word, 16) for word in words[1:]]
        else:
            raise RuntimeError(f"unparsed line from the model driver: {line[:60]}")
    return shots


# DEFAULT HILBERT TABLES
# The generated package and the model's header must hold the same tables, and
# each must keep the magnitude response within the tolerance from 3 MHz to 0.45
# of the sample rate at every CLK_PER_SAMPLE that uses it.
def package_tables():
    text = (ROOT / "rtl" / "npa_hilbert_pkg.sv").read_text(encoding="utf-8")
    tables = {}
    for count, values in re.findall(r"HilTable(\d+)\s*\[\s*\d+\s*\]\s*=\s*'\{([^}]*)\}", text):
        tables[int(count)] = [int(value) for value in re.findall(r"16'sd(-?\d+)", values)]
    return tables


def header_tables():
    text = (ROOT / "model" / "npa_hilbert_table.h").read_text(encoding="utf-8")
    tables = {}
    for count, values in re.findall(r"case\s+(\d+):\s*return\s*\{([^}]*)\}", text):
        tables[int(count)] = [int(value) for value in values.split(",")]
    return tables


def hilbert_taps(coefficients):
    """Impulse response of H[n] = sum q_m (y[n-D-m] - y[n-D+m]), index k for y[n-k]."""
    count = len(coefficients)
    centre = 2 * count - 1
    taps = np.zeros(4 * count - 1)
    for k, q in enumerate(coefficients):
        m = 2 * k + 1
        taps[centre + m] = q / 32768
        taps[centre - m] = -q / 32768
    return taps


def hilbert_check():
    lines = []
    failures = []
    package = package_tables()
    header = header_tables()
    for cps in range(2, 9):
        count = hilbert_coefficients(cps)
        table = package.get(count)
        if table is None or len(table) != count:
            failures.append(f"CLK_PER_SAMPLE {cps}: no {count}-coefficient table in the package")
            continue
        if header.get(count) != table:
            failures.append(f"CLK_PER_SAMPLE {cps}: the model's {count}-coefficient table differs from the package")
        rate = sample_rate_mhz(cps)
        band = np.linspace(HILBERT_LOW_MHZ, HILBERT_HIGH * rate, 4096)
        _, response = scipy.signal.freqz(hilbert_taps(table), worN=band, fs=rate)
        error = np.abs(np.abs(response) - 1.0)
        worst = float(error.max())
        at = float(band[int(np.argmax(error))])
        lines.append(f"hilbert CPS {cps} ({rate:.0f} MSPS, N_H {count:2d}): magnitude within {100 * worst:.3f}% "
                     f"from {HILBERT_LOW_MHZ:.0f} to {HILBERT_HIGH * rate:.1f} MHz, worst at {at:.2f} MHz")
        if worst > HILBERT_TOLERANCE:
            failures.append(f"CLK_PER_SAMPLE {cps}: Hilbert magnitude error {100 * worst:.3f}%, limit "
                            f"{100 * HILBERT_TOLERANCE:.0f}%")
    return lines, failures


# STIMULUS
# Frequencies are in MHz and times in samples of the case's rate.
def chirp(length, start_mhz, stop_mhz, rate):
    m = np.arange(length)
    f0 = start_mhz / rate
    f1 = stop_mhz / rate
    return np.cos(2 * np.pi * (f0 * m + (f1 - f0) * m * m / (2 * length)))


def burst(t, centre, sigma, mhz, phase, rate):
    x = t - centre
    return np.exp(-0.5 * (x / sigma) ** 2) * np.cos(2 * np.pi * mhz / rate * x + phase)


def gaussian_sigma(mhz, bandwidth, rate):
    """Envelope sigma in samples of a pulse whose spectrum halves at the -6 dB bandwidth edges."""
    return np.sqrt(2 * np.log(2)) / (np.pi * bandwidth * mhz) * rate


def bandpass(low_mhz, high_mhz, rate):
    taps = scipy.signal.firwin(FIR_TAPS, [low_mhz, high_mhz], pass_zero=False, window="hamming", fs=rate)
    centre = (low_mhz + high_mhz) / 2 / rate
    gain = abs(np.exp(-2j * np.pi * centre * np.arange(FIR_TAPS)) @ taps)
    return taps / gain


def fir_pairs(taps):
    """Pair coefficients a_j and b_j of a 64-tap response, LSB 2^-15."""
    near = taps[:32]
    far = taps[::-1][:32]
    a = np.round((near + far) / 2 * 32768).astype(int)
    b = np.round((near - far) / 2 * 32768).astype(int)
    if np.abs(a).max() > 32767 or np.abs(b).max() > 32767:
        raise ValueError("FIR coefficient out of range")
    return a, b


def programmed_taps(a, b):
    taps = np.zeros(FIR_TAPS)
    taps[:32] = a + b
    taps[::-1][:32] = a - b
    return taps / 32768


def delay_taps():
    a = np.zeros(32, dtype=int)
    b = np.zeros(32, dtype=int)
    a[31] = b[31] = 16384
    ideal = np.zeros(FIR_TAPS)
    ideal[31] = 1.0
    return a, b, ideal


# CASES
# Each case gives its rate (CLK_PER_SAMPLE), its record length and the limit of
# its RMS envelope error in dB below the peak.
START = 120


def positions(length):
    return np.arange(START + length + 200) - START


def chirp_case(rng):
    rate = sample_rate_mhz(4)
    reference = chirp(FIR_TAPS, 2.0, 8.0, rate)
    ideal = reference[::-1] * 4096 / 32768
    a, b = fir_pairs(ideal)
    t = positions(512)
    waveform = np.zeros(len(t))
    lone = 330 + int(rng.integers(0, 20))
    for first, amplitude in ((150, 3000.0), (175, 1500.0), (lone, 3000.0)):
        waveform[START + first:START + first + FIR_TAPS] += amplitude * reference
    return dict(a=a, b=b, waveform=waveform, ideal=ideal, width_at=lone + 32)


def bandpass_case(rng):
    rate = sample_rate_mhz(4)
    ideal = bandpass(6.0, 14.0, rate)
    a, b = fir_pairs(ideal)
    t = positions(512)
    waveform = np.zeros(len(t))
    for centre in (140, 260, 380):
        waveform += 4000.0 * burst(t, centre + rng.uniform(0, 1), 6.0, 10.0, rng.uniform(0, 2 * np.pi), rate)
    waveform += 3000.0 * burst(t, 320.0, 12.0, 1.5, 0.0, rate)
    return dict(a=a, b=b, waveform=waveform, ideal=ideal, width_at=None)


def burst_case(rng, carriers, cps=4, spacing=100):
    rate = sample_rate_mhz(cps)
    a, b, ideal = delay_taps()
    length = 4 * spacing + 112
    t = positions(length)
    waveform = np.zeros(len(t))
    for k, (mhz, sigma) in enumerate(carriers):
        centre = 30 + spacing * (k + 1) + rng.uniform(0, 1)
        waveform += 4000.0 * burst(t, centre, sigma, mhz, rng.uniform(0, 2 * np.pi), rate)
    return dict(a=a, b=b, waveform=waveform, ideal=ideal, width_at=None)


def echo_case(cps):
    """Four 5 MHz Gaussian echoes of 50% bandwidth at the rate of the given CLK_PER_SAMPLE."""
    sigma = gaussian_sigma(5.0, 0.5, sample_rate_mhz(cps))
    spacing = int(np.ceil(8 * sigma))
    return lambda rng: burst_case(rng, ((5.0, sigma),) * 4, cps, spacing)


CASES = [
    # name, make, cps, envelope limit (dB below the peak)
    ("chirp", chirp_case, 4, -36.0),
    ("bandpass", bandpass_case, 4, -55.0),
    ("burst", lambda rng: burst_case(rng, ((8.0, 8.0), (10.0, 6.0), (12.0, 5.0), (16.0, 4.0))), 4, -55.0),
    ("echo 5 MHz", echo_case(4), 4, ECHO_LIMIT_DB),
    ("echo 5 MHz", echo_case(2), 2, ECHO_LIMIT_DB),
    ("echo 5 MHz", echo_case(8), 8, ECHO_LIMIT_DB),
]


def commands_for(case, cps, seed):
    length = len(case["waveform"]) - START - 200
    lines = [f"config 16 {cps} 1 16 1024 256", f"reg START_DELAY {START}", f"reg REC_LEN {length}",
             f"noise 2.0 {seed}"]
    lines += [f"fir {j} {case['a'][j]} {case['b'][j]}" for j in range(32)]
    lines.append(f"adc {len(case['waveform'])} " + " ".join(f"{value:.3f}" for value in case["waveform"]))
    for mode in (0, 1):
        lines += [f"reg MODE {mode}", "shot"]
    return lines


# COMPARISON
def db(value):
    return 20 * np.log10(max(value, 1e-30))


def half_width(envelope, around):
    """Samples at or above half the peak near `around`, contiguous around it."""
    low = max(around - 40, 0)
    peak = low + int(np.argmax(envelope[low:around + 40]))
    level = envelope[peak] / 2
    first = peak
    while first > 0 and envelope[first - 1] >= level:
        first -= 1
    last = peak
    while last < len(envelope) - 1 and envelope[last + 1] >= level:
        last += 1
    return last - first + 1


def compare(case, cps, driver, seed):
    shots = run_model(driver, commands_for(case, cps, seed))
    if len(shots) != 2:
        raise RuntimeError("the model driver returned the wrong number of shots")
    rf_shot, envelope_shot = shots
    if not np.array_equal(rf_shot["beam"], envelope_shot["beam"]):
        raise RuntimeError("the two shots saw different beam samples")
    length = len(case["waveform"]) - START - 200
    lead = roll(cps)
    beam = rf_shot["beam"].astype(float)
    if len(beam) != length + 2 * lead:
        raise RuntimeError(f"beam trace of {len(beam)} samples, expected {length + 2 * lead}")

    # Record sample n is chain index n + 31, at beam array index n + 31 + R.
    taps = programmed_taps(case["a"], case["b"])
    chain = scipy.signal.correlate(beam, taps[::-1], mode="full", method="direct")[:len(beam)]
    ideal_chain = scipy.signal.correlate(beam, case["ideal"][::-1], mode="full", method="direct")[:len(beam)]
    index = np.arange(length) + CHAIN_LEAD + lead
    expected_rf = chain[index] / 64
    expected_ideal = ideal_chain[index] / 64
    expected_envelope = np.abs(scipy.signal.hilbert(chain))[index] / 64

    rf = rf_shot["record"].astype(np.int64)
    rf = np.where(rf >= 32768, rf - 65536, rf).astype(float)
    envelope = envelope_shot["record"].astype(float)
    if len(rf) != length or len(envelope) != length:
        raise RuntimeError("record of the wrong length")

    inner = slice(EDGE, length - EDGE)
    peak_rf = np.abs(expected_rf[inner]).max()
    peak_envelope = expected_envelope[inner].max()
    rf_error = (rf - expected_rf)[inner]
    envelope_error = (envelope - expected_envelope)[inner]
    figures = dict(
        compression_lsb=np.sqrt(np.mean(rf_error ** 2)),
        compression_db=db(np.sqrt(np.mean(rf_error ** 2)) / peak_rf),
        unrounded_db=db(np.sqrt(np.mean((rf - expected_ideal)[inner] ** 2)) / peak_rf),
        envelope_db=db(np.sqrt(np.mean(envelope_error ** 2)) / peak_envelope),
        envelope_max_db=db(np.abs(envelope_error).max() / peak_envelope),
    )
    if case["width_at"] is not None:
        figures["model_width"] = half_width(envelope, case["width_at"])
        figures["scipy_width"] = half_width(expected_envelope, case["width_at"])
    return figures


def self_check():
    """The correlation index convention must match the FIR of the specification."""
    beam = np.zeros(200)
    beam[50] = 1.0
    taps = np.arange(1, FIR_TAPS + 1, dtype=float)
    chain = scipy.signal.correlate(beam, taps[::-1], mode="full", method="direct")
    fir = np.convolve(beam, taps)
    if not np.allclose(chain[:len(beam)], fir[:len(beam)]):
        raise RuntimeError("scipy.signal.correlate does not match the FIR convention")


def worst(runs, key, largest=True):
    values = [run[key] for run in runs]
    return max(values) if largest else min(values)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--driver", required=True)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--report")
    args = parser.parse_args()

    self_check()
    lines, failures = hilbert_check()
    rng = np.random.default_rng(args.seed)
    for name, make_case, cps, limit in CASES:
        runs = [compare(make_case(rng), cps, args.driver, int(rng.integers(1 << 30))) for _ in range(SEEDS_PER_CASE)]
        compression = worst(runs, "compression_lsb")
        envelope = worst(runs, "envelope_db")
        label = f"{name} at {sample_rate_mhz(cps):.0f} MSPS"
        line = (f"{label:26s} compression {compression:.3f} LSB RMS "
                f"({worst(runs, 'compression_db'):.1f} dB below the peak, "
                f"{worst(runs, 'unrounded_db'):.1f} dB against unrounded taps), "
                f"envelope {envelope:.1f} dB RMS ({worst(runs, 'envelope_max_db'):.1f} dB at most)")
        if "model_width" in runs[0]:
            line += (f", -6 dB width {worst(runs, 'model_width')} samples "
                     f"(SciPy {worst(runs, 'scipy_width', largest=False)}, chirp {FIR_TAPS})")
        lines.append(line)

        if compression > COMPRESSION_LIMIT_LSB:
            failures.append(f"{label}: compression error {compression:.3f} LSB RMS, limit {COMPRESSION_LIMIT_LSB}")
        if envelope > limit:
            failures.append(f"{label}: envelope error {envelope:.1f} dB, limit {limit} dB")
        for run in runs:
            if "model_width" in run and run["model_width"] > WIDTH_MARGIN * run["scipy_width"]:
                failures.append(f"{label}: compressed width {run['model_width']} samples against "
                                f"{run['scipy_width']} from SciPy")

    verdict = "FAIL scipy echo chain" if failures else "PASS scipy echo chain"
    output = lines + ["FAIL " + failure for failure in failures] + [verdict]
    print("\n".join(output))
    if args.report:
        with open(args.report, "w", encoding="utf-8") as report:
            report.write("\n".join(output) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # a crash is a failure with its reason
        print(f"FAIL scipy echo chain: {error}")
        sys.exit(1)
