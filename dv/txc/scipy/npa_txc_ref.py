#!/usr/bin/env python3
import argparse
import json
import math
import os
import sys

import numpy as np
import scipy.fft

# FIXED NUMBERS
T_TX = 12
UPSAMPLE = 32
NODES = (-2.0, -1.0, 0.0, 1.0)


def fail(message):
    print(f"npa_txc_ref.py: {message}")
    sys.exit(1)


def lagrange(phase):
    # Word n samples the waveform at n - phase / 16, between nodes -1 and 0.
    x = -phase / 16.0
    weights = []
    for k, node in enumerate(NODES):
        weight = 1.0
        for j, other in enumerate(NODES):
            if j != k:
                weight *= (x - other) / (node - other)
        weights.append(weight)
    return weights


def reference_words(samples, phase, weight):
    # Words -1 .. L + 1 in double precision, with no rounding or saturation
    padded = np.concatenate([np.zeros(3), samples, np.zeros(3)])
    taps = lagrange(phase)
    count = len(samples) + 3
    words = sum(taps[k] * padded[k: k + count] for k in range(4))
    return weight / 1024.0 * words


def peak(correlation):
    # Largest sample and its parabolic refinement, in samples of the upsampled grid
    index = int(np.argmax(correlation))
    if 0 < index < len(correlation) - 1:
        left, middle, right = correlation[index - 1: index + 2]
        curvature = left - 2 * middle + right
        if curvature < 0:
            return index + 0.5 * (left - right) / curvature
    return float(index)


def lag_of(signal, template, spectrum_length):
    spectrum = scipy.fft.rfft(signal, spectrum_length) * np.conj(scipy.fft.rfft(template, spectrum_length))
    correlation = scipy.fft.irfft(spectrum, spectrum_length * UPSAMPLE) * UPSAMPLE
    return peak(correlation) / UPSAMPLE


class Dump:
    def __init__(self, folder, nch):
        self.shots = []
        with open(os.path.join(folder, "shots.txt")) as file:
            for line in file:
                fields = line.split()
                if len(fields) != 5:
                    fail(f"unparsed line in shots.txt: {line.strip()}")
                shot, law, select, fire, cycles = (int(value) for value in fields)
                words = np.fromfile(os.path.join(folder, f"shot_{shot}.words"), dtype=np.int32)
                enables = np.fromfile(os.path.join(folder, f"shot_{shot}.en"), dtype=np.uint8)
                if words.size != nch * cycles or enables.size != nch * cycles:
                    fail(f"shot {shot} holds {words.size} words for {nch} elements of {cycles} cycles")
                self.shots.append({"law": law, "select": select, "fire": fire,
                                   "words": words.reshape(nch, cycles).astype(np.float64),
                                   "en": enables.reshape(nch, cycles)})


def band_share(samples, clock_share=0.1):
    # Energy share above a tenth of the clock rate
    spectrum = np.abs(np.fft.rfft(samples, 8 * len(samples))) ** 2
    frequencies = np.fft.rfftfreq(8 * len(samples))
    return spectrum[frequencies > clock_share].sum() / spectrum.sum()


def main(argv):
    parser = argparse.ArgumentParser(description="Output, delay and focus errors of a transmit sweep.")
    parser.add_argument("--laws", required=True, help="JSON of model/txc_laws.py")
    parser.add_argument("--dump", required=True, help="folder of npa_txc_sim --dump")
    args = parser.parse_args(argv)

    with open(args.laws) as file:
        run = json.load(file)
    nch, nwave = run["nch"], run["nwave"]
    full_scale = (1 << (run["dac_bits"] - 1)) - 1
    clock = run["clock_hz"]
    base = T_TX + run["en_lead"]
    dump = Dump(args.dump, nch)
    sequence = run["sequence"]
    waves = [np.array(samples, dtype=np.float64) for samples in run["waveforms"]]

    # SWEEP
    if len(dump.shots) != len(sequence):
        fail(f"{len(dump.shots)} shots fired for a sweep of {len(sequence)} entries")
    for position, (shot, entry) in enumerate(zip(dump.shots, sequence)):
        if (shot["law"], shot["select"]) != (entry["law"], entry["select"]):
            fail(f"shot {position} played law {shot['law']} select {shot['select']}, "
                 f"the sweep holds law {entry['law']} select {entry['select']}")
    spacing = sorted({b["fire"] - a["fire"] for a, b in zip(dump.shots, dump.shots[1:])})
    if spacing and spacing != [run["shot_period"]]:
        fail(f"fire spacing {spacing} cycles, the shot period is {run['shot_period']}")
    print(f"Sweep: {len(dump.shots)} shots at the shortest shot period of {run['shot_period']} cycles, "
          f"none skipped or late")
    for index, samples in enumerate(waves):
        print(f"Waveform {index}: {len(samples)} samples, energy above a tenth of the clock "
              f"{10 * math.log10(max(band_share(samples), 1e-30)):.1f} dB")

    # GEOMETRY
    positions = (np.arange(run["elements"]) - (run["elements"] - 1) / 2) * run["pitch_mm"] * 1e-3
    focus = run["focus_mm"] * 1e-3
    if focus <= 0:
        fail("a plane-wave law has no focal point to measure")

    worst_error = math.inf
    worst_delay = 0.0
    worst_focus = 0.0
    enable_faults = 0
    for position, shot in enumerate(dump.shots):
        law = run["laws"][shot["law"]]
        cycles = shot["words"].shape[1]
        delay_worst = 0.0
        fields = []
        error_law = math.inf
        for element in range(nch):
            entry = law["elements"][element]
            weight = entry["weight"]
            emitted = shot["words"][element]
            enabled = shot["en"][element]
            if weight == 0:
                enable_faults += int(np.any(emitted != 0) or np.any(enabled != 0))
                continue
            samples = waves[(entry["wave"] ^ shot["select"]) % nwave]
            whole, phase = divmod(entry["delay"], 16)

            # Enable window and output error
            first = base + whole - 1
            if first + len(samples) + 3 + run["en_tail"] > cycles:
                fail(f"shot {position} element {element} runs past its recorded {cycles} cycles")
            expected_en = np.zeros(cycles, dtype=np.uint8)
            expected_en[first - run["en_lead"]: first + len(samples) + 3 + run["en_tail"]] = 1
            ideal = np.zeros(cycles)
            ideal[first: first + len(samples) + 3] = reference_words(samples, phase, weight)
            enable_faults += int(np.any(expected_en != enabled))
            rms = math.sqrt(np.sum((emitted - ideal) ** 2) / (len(samples) + 3))
            error_law = min(error_law, 999.0 if rms == 0 else -20 * math.log10(rms / full_scale))

            # Delay against the programmed delay
            length = scipy.fft.next_fast_len(cycles + len(samples))
            sign = 1.0 if weight > 0 else -1.0
            measured = lag_of(sign * emitted, samples, length) - base
            delay_worst = max(delay_worst, abs(measured - entry["delay"] / 16.0))

            # Contribution at the focal point, decoded by its weight's sign
            if element < run["elements"]:
                theta = math.radians(law["angle"])
                path = math.hypot(focus * math.sin(theta) - positions[element], focus * math.cos(theta))
                fields.append((sign * emitted, path / run["velocity"] * clock))

        # Field at the focal point, matched-filtered with the waveform
        paths = [math.hypot(focus * math.sin(math.radians(law["angle"])) - x, focus * math.cos(math.radians(law["angle"])))
                 for x in positions]
        focal_time = base + max(paths) / run["velocity"] * clock
        length = scipy.fft.next_fast_len(2 * (cycles + int(max(p for _, p in fields)) + 1))
        frequencies = scipy.fft.rfftfreq(length)
        field = np.zeros(len(frequencies), dtype=np.complex128)
        for emitted, travel in fields:
            field += scipy.fft.rfft(emitted, length) * np.exp(-2j * math.pi * frequencies * travel)
        template = waves[(law["elements"][0]["wave"] ^ shot["select"]) % nwave]
        spectrum = field * np.conj(scipy.fft.rfft(template, length))
        correlation = scipy.fft.irfft(spectrum, length * UPSAMPLE)
        focus_error = peak(correlation) / UPSAMPLE - focal_time

        print(f"Shot {position} law {shot['law']} select {shot['select']} ({law['angle']:+.1f} deg, row {law['row']}): "
              f"output error {error_law:.1f} dB, worst delay error {delay_worst:.4f} cycle, "
              f"focus error {focus_error:+.4f} cycle")
        worst_error = min(worst_error, error_law)
        worst_delay = max(worst_delay, delay_worst)
        worst_focus = max(worst_focus, abs(focus_error))

    if enable_faults:
        fail(f"{enable_faults} elements with enables or words outside the specified window")
    print(f"txc-error: {worst_error:.2f}")
    print(f"txc-delay: {worst_delay:.5f}")
    print(f"txc-focus: {worst_focus:.5f}")


if __name__ == "__main__":
    main(sys.argv[1:])
