#!/usr/bin/env python3
"""Envelope peaks of the exact delay-and-sum beams by scipy.signal.hilbert."""

import sys

import numpy as np
import scipy.signal

FINE = 256  # steps per sample
LIMIT = 1.0 / 256.0


def envelope_peak(beam, first):
    # Zero-padding the analytic spectrum interpolates the envelope between samples.
    size = len(beam)
    spectrum = np.fft.fft(scipy.signal.hilbert(beam))
    padded = np.zeros(size * FINE, dtype=complex)
    padded[:size // 2 + 1] = spectrum[:size // 2 + 1]
    envelope = np.abs(np.fft.ifft(padded))
    middle = slice(size * FINE * 3 // 8, size * FINE * 5 // 8)
    return first + (np.argmax(envelope[middle]) + middle.start) / FINE


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: npa_das_check.py BEAMS")
    failures = 0
    cases = 0
    with open(sys.argv[1]) as stream:
        for line in stream:
            words = line.split()
            elements, cps, peak, first = int(words[0]), int(words[1]), float(words[2]), int(words[3])
            beam = np.array([float(word) for word in words[4:]])
            seen = envelope_peak(beam, first)
            good = abs(seen - peak) <= LIMIT
            failures += not good
            cases += 1
            print(f"{'PASS' if good else 'FAIL'}: {elements} elements at CLK_PER_SAMPLE {cps}: reference peak "
                  f"{peak:.4f}, scipy.signal.hilbert {seen:.4f}, limit {LIMIT:.4f}")
    if cases == 0:
        print("FAIL: no beam to check")
        failures += 1
    print(f"{failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
