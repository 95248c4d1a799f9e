#!/usr/bin/env python3
"""Compare the model's fixed-point echo chain with SciPy in double precision."""

import argparse
import subprocess
import sys

import numpy as np
import scipy.signal

# SPECIFICATION NUMBERS
ROLL = 47
CHAIN_LEAD = 31  # Ir[n] = y[n + 31]
FIR_TAPS = 64
SAMPLE_RATE_MHZ = 96.0  # frequencies are given at 96 MSPS, the chain works in samples

# LIMITS
# Errors are RMS over the record without 64 samples at either end. The
# compression error is in LSB of the 16-bit output, the envelope error in dB
# below the peak of the SciPy envelope.
EDGE = 64
COMPRESSION_LIMIT_LSB = 0.35
ENVELOPE_LIMIT_DB = {"chirp": -36.0, "bandpass": -55.0, "burst": -55.0, "burst 5 MHz": None}
WIDTH_MARGIN = 1.10  # compressed -6 dB width against SciPy's
SEEDS_PER_CASE = 3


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


# STIMULUS
def chirp(length, start_mhz, stop_mhz):
    m = np.arange(length)
    f0 = start_mhz / SAMPLE_RATE_MHZ
    f1 = stop_mhz / SAMPLE_RATE_MHZ
    return np.cos(2 * np.pi * (f0 * m + (f1 - f0) * m * m / (2 * length)))


def burst(t, centre, sigma, mhz, phase):
    x = t - centre
    return np.exp(-0.5 * (x / sigma) ** 2) * np.cos(2 * np.pi * mhz / SAMPLE_RATE_MHZ * x + phase)


def bandpass(low_mhz, high_mhz):
    taps = scipy.signal.firwin(FIR_TAPS, [low_mhz, high_mhz], pass_zero=False, window="hamming",
                               fs=SAMPLE_RATE_MHZ)
    centre = (low_mhz + high_mhz) / 2 / SAMPLE_RATE_MHZ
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
    return a, b


# CASES
START = 120
LENGTH = 512


def positions():
    return np.arange(START + LENGTH + 200) - START


def chirp_case(rng):
    reference = chirp(FIR_TAPS, 2.0, 8.0)
    ideal = reference[::-1] * 4096 / 32768
    a, b = fir_pairs(ideal)
    t = positions()
    waveform = np.zeros(len(t))
    lone = 330 + int(rng.integers(0, 20))
    for first, amplitude in ((150, 3000.0), (175, 1500.0), (lone, 3000.0)):
        waveform[START + first:START + first + FIR_TAPS] += amplitude * reference
    return dict(a=a, b=b, waveform=waveform, ideal=ideal, width_at=lone + 32)


def bandpass_case(rng):
    ideal = bandpass(6.0, 14.0)
    a, b = fir_pairs(ideal)
    t = positions()
    waveform = np.zeros(len(t))
    for centre in (140, 260, 380):
        waveform += 4000.0 * burst(t, centre + rng.uniform(0, 1), 6.0, 10.0,
                                   rng.uniform(0, 2 * np.pi))
    waveform += 3000.0 * burst(t, 320.0, 12.0, 1.5, 0.0)
    return dict(a=a, b=b, waveform=waveform, ideal=ideal, width_at=None)


def burst_case(rng, carriers):
    a, b = delay_taps()
    ideal = np.zeros(FIR_TAPS)
    ideal[31] = 1.0
    t = positions()
    waveform = np.zeros(len(t))
    for centre, (mhz, sigma) in zip((130, 230, 330, 420), carriers):
        waveform += 4000.0 * burst(t, centre + rng.uniform(0, 1), sigma, mhz,
                                   rng.uniform(0, 2 * np.pi))
    return dict(a=a, b=b, waveform=waveform, ideal=ideal, width_at=None)


CASES = {
    "chirp": chirp_case,
    "bandpass": bandpass_case,
    "burst": lambda rng: burst_case(rng, ((8.0, 8.0), (10.0, 6.0), (12.0, 5.0), (16.0, 4.0))),
    "burst 5 MHz": lambda rng: burst_case(rng, ((5.0, 12.0),) * 4),
}


def commands_for(case, seed):
    lines = ["config 16 4 1 16 1024 256", f"reg START_DELAY {START}", f"reg REC_LEN {LENGTH}",
             f"noise 2.0 {seed}"]
    lines += [f"fir {j} {case['a'][j]} {case['b'][j]}" for j in range(32)]
    lines.append(f"adc {len(case['waveform'])} " + " ".join(f"{value:.3f}"
                                                          for value in case["waveform"]))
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


def compare(case, driver, seed):
    shots = run_model(driver, commands_for(case, seed))
    if len(shots) != 2:
        raise RuntimeError("the model driver returned the wrong number of shots")
    rf_shot, envelope_shot = shots
    if not np.array_equal(rf_shot["beam"], envelope_shot["beam"]):
        raise RuntimeError("the two shots saw different beam samples")
    beam = rf_shot["beam"].astype(float)
    if len(beam) != LENGTH + 2 * ROLL:
        raise RuntimeError("beam trace of the wrong length")

    # Record sample n is chain index n + 31, at beam array index n + 31 + 47.
    taps = programmed_taps(case["a"], case["b"])
    chain = scipy.signal.correlate(beam, taps[::-1], mode="full", method="direct")[:len(beam)]
    ideal_chain = scipy.signal.correlate(beam, case["ideal"][::-1], mode="full",
                                         method="direct")[:len(beam)]
    index = np.arange(LENGTH) + CHAIN_LEAD + ROLL
    expected_rf = chain[index] / 64
    expected_ideal = ideal_chain[index] / 64
    expected_envelope = np.abs(scipy.signal.hilbert(chain))[index] / 64

    rf = rf_shot["record"].astype(np.int64)
    rf = np.where(rf >= 32768, rf - 65536, rf).astype(float)
    envelope = envelope_shot["record"].astype(float)
    if len(rf) != LENGTH or len(envelope) != LENGTH:
        raise RuntimeError("record of the wrong length")

    inner = slice(EDGE, LENGTH - EDGE)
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
    rng = np.random.default_rng(args.seed)
    lines = []
    failures = []
    for name, make_case in CASES.items():
        runs = [compare(make_case(rng), args.driver, int(rng.integers(1 << 30)))
                for _ in range(SEEDS_PER_CASE)]
        compression = worst(runs, "compression_lsb")
        envelope = worst(runs, "envelope_db")
        line = (f"{name:12s} compression {compression:.3f} LSB RMS "
                f"({worst(runs, 'compression_db'):.1f} dB below the peak, "
                f"{worst(runs, 'unrounded_db'):.1f} dB against unrounded taps), "
                f"envelope {envelope:.1f} dB RMS ({worst(runs, 'envelope_max_db'):.1f} dB at most)")
        if "model_width" in runs[0]:
            line += (f", -6 dB width {worst(runs, 'model_width')} samples "
                     f"(SciPy {worst(runs, 'scipy_width', largest=False)}, chirp {FIR_TAPS})")
        lines.append(line)

        if compression > COMPRESSION_LIMIT_LSB:
            failures.append(f"{name}: compression error {compression:.3f} LSB RMS, limit "
                            f"{COMPRESSION_LIMIT_LSB}")
        limit = ENVELOPE_LIMIT_DB[name]
        if limit is not None and envelope > limit:
            failures.append(f"{name}: envelope error {envelope:.1f} dB, limit {limit} dB")
        for run in runs:
            if "model_width" in run and run["model_width"] > WIDTH_MARGIN * run["scipy_width"]:
                failures.append(f"{name}: compressed width {run['model_width']} samples against "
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
