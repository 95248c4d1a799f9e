#!/usr/bin/env python3
import argparse
import json
import math
import os
import sys

import numpy as np
import scipy.signal

# FIXED NUMBERS
HILBERT_DEFAULT = [20805, 6788, 3902, 2612, 1861, 1362, 1006, 741, 540, 386, 269, 182, 118, 72, 40, 25]
HILBERT_DELAY = 31
FULL_SCALE = 65535.0
UNITY_GAIN = 0x4000


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat16(values):
    return np.clip(values, -32768, 32767)


def isqrt(values):
    root = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    for _ in range(2):
        root = np.where(root * root > values, root - 1, root)
        root = np.where((root + 1) * (root + 1) <= values, root + 1, root)
    return root


class Run:
    def __init__(self, folder):
        with open(os.path.join(folder, "run.json")) as file:
            self.info = json.load(file)
        build = self.info["build"]
        self.nch = build["nch"]
        self.adc_w = build["adc_w"]
        walls = self.info["walls"]
        raw = np.fromfile(os.path.join(folder, "fmc.i16"), dtype="<i2")
        if raw.size != walls * self.nch:
            raise SystemExit(f"npa_tfm_ref.py: fmc.i16 holds {raw.size} samples, expected {walls * self.nch}")
        self.adc = raw.reshape(walls, self.nch).astype(np.int64)
        registers = self.info["grid_script"]["registers"]
        self.grid = self.info["grid_script"]["grid"]
        self.start = registers["START"]
        self.length = registers["LENGTH"]
        self.t0 = signed(registers["T0"], 24)
        self.nx = registers["GRID_NX"]
        self.nz = registers["GRID_NZ"]
        self.m = registers["PITCH_M"]
        self.x_off = signed(registers["X_OFF"], 24)
        self.z0 = registers["Z0"]
        self.dx = registers["DX"]
        self.dz = registers["DZ"]
        self.aperture = registers["APERTURE"]
        self.shift = registers["OUT_SHIFT"]
        self.dc_shift = registers["DC_SHIFT"]
        self.rx_weight = np.array(self.info["rx_weight"], dtype=np.int64)
        self.tx_weight = np.array(self.info["tx_weight"], dtype=np.int64)
        self.fires = self.info["fires"]
        self.tx_count = self.info["tx_count"]
        self.folder = folder

    # CHANNELS
    def channels(self):
        x16 = self.adc << (16 - self.adc_w)
        if self.dc_shift == 0:
            y_fixed = x16
            y_double = x16.astype(np.float64)
        else:
            k = self.dc_shift
            y_fixed = np.empty_like(x16)
            y_double = np.empty(x16.shape)
            mean = np.zeros(self.nch, dtype=np.int64)
            mean_double = np.zeros(self.nch)
            for wall in range(x16.shape[0]):
                y_fixed[wall] = x16[wall] - (mean >> 16)
                mean = mean + ((x16[wall] * 65536 - mean) >> k)
                y_double[wall] = x16[wall] - mean_double / 65536.0
                mean_double = mean_double + (x16[wall] * 65536.0 - mean_double) / 2.0**k
        z_fixed = sat16((y_fixed * UNITY_GAIN + (1 << 13)) >> 14)
        z_double = y_double * (UNITY_GAIN / 2.0**14)

        # Analytic parts, with z of a wall below zero taken as 0.
        q = np.array(HILBERT_DEFAULT, dtype=np.int64)
        walls = z_fixed.shape[0]
        pad = np.zeros((HILBERT_DELAY, self.nch), dtype=np.int64)
        padded = np.vstack([pad, z_fixed, pad])
        padded_double = np.vstack([pad.astype(np.float64), z_double, pad.astype(np.float64)])
        acc = np.zeros_like(z_fixed)
        acc_double = np.zeros_like(z_double)
        for index, coefficient in enumerate(q):
            lag = 2 * index + 1
            before = padded[HILBERT_DELAY - lag: HILBERT_DELAY - lag + walls]
            after = padded[HILBERT_DELAY + lag: HILBERT_DELAY + lag + walls]
            acc += coefficient * (before - after)
            before_d = padded_double[HILBERT_DELAY - lag: HILBERT_DELAY - lag + walls]
            after_d = padded_double[HILBERT_DELAY + lag: HILBERT_DELAY + lag + walls]
            acc_double += coefficient / 32768.0 * (before_d - after_d)
        q_fixed = sat16((acc + (1 << 14)) >> 15)
        q_scipy = np.imag(scipy.signal.hilbert(z_double, axis=0))
        return {
            "fixed": (z_fixed, q_fixed),
            "double": (z_double, acc_double),
            "scipy": (z_double, q_scipy),
        }

    # DELAYS
    def lattice(self):
        reach = self.m * (self.nch - 1)
        delays = np.zeros((self.nz, reach + self.nx), dtype=np.int64)
        inside = np.zeros((self.nz, reach + self.nx), dtype=bool)
        for row in range(self.nz):
            depth = self.z0 + row * self.dz
            for column in range(reach + self.nx):
                lateral = self.x_off + (column - reach) * self.dx
                delays[row, column] = math.isqrt(lateral * lateral + depth * depth)
                inside[row, column] = abs(lateral) * 1024 <= self.aperture * depth
        return delays, inside

    def lane(self, table, element):
        first = self.m * (self.nch - 1) - self.m * element
        return table[:, first: first + self.nx]

    # IMAGE
    # One frame of the spec's algorithm, in integers or in double arithmetic.
    def image(self, analytic, shots, exact):
        delays, inside = self.lattice()
        real, imaginary = analytic
        walls = real.shape[0]
        kind = np.int64 if exact else np.float64
        image_i = np.zeros((self.nz, self.nx), dtype=kind)
        image_q = np.zeros((self.nz, self.nx), dtype=kind)
        for element, fire in shots:
            first = fire + self.start
            last_needed = first + self.length - 1 + HILBERT_DELAY
            if last_needed >= walls:
                raise SystemExit(f"npa_tfm_ref.py: capture needs wall {last_needed}, the run holds {walls}")
            capture_i = np.vstack([real[first: first + self.length], np.zeros((1, self.nch), dtype=real.dtype)])
            capture_q = np.vstack([imaginary[first: first + self.length],
                                   np.zeros((1, self.nch), dtype=imaginary.dtype)])
            delay_tx = self.lane(delays, element)
            inside_tx = self.lane(inside, element)
            sum_i = np.zeros((self.nz, self.nx), dtype=kind)
            sum_q = np.zeros((self.nz, self.nx), dtype=kind)
            for receiver in range(self.nch):
                active = inside_tx & self.lane(inside, receiver)
                position = delay_tx + self.lane(delays, receiver) + self.t0 - 1024 * self.start
                p16 = (position + 32) >> 6
                k = p16 >> 4
                phase = p16 & 15
                # An index outside the capture reads the zero row at L.
                k0 = np.where((k >= 0) & (k <= self.length - 1), k, self.length)
                k1 = np.where((k + 1 >= 0) & (k + 1 <= self.length - 1), k + 1, self.length)
                weight = self.rx_weight[receiver]
                for capture, total in ((capture_i, sum_i), (capture_q, sum_q)):
                    column = capture[:, receiver]
                    v = (16 - phase) * column[k0] + phase * column[k1]
                    if exact:
                        u = (v * weight + (1 << 13)) >> 14
                    else:
                        u = v * weight / 2.0**14
                    total += np.where(active, u, 0)
            weight = self.tx_weight[element]
            if exact:
                image_i += (sum_i * weight + (1 << 9)) >> 10
                image_q += (sum_q * weight + (1 << 9)) >> 10
            else:
                image_i += sum_i * weight / 1024.0
                image_q += sum_q * weight / 1024.0
        if exact:
            magnitude = isqrt(image_i * image_i + image_q * image_q)
            if self.shift > 0:
                magnitude = (magnitude + (1 << (self.shift - 1))) >> self.shift
            return np.minimum(magnitude, 65535)
        return np.sqrt(image_i * image_i + image_q * image_q) / 2.0**self.shift

    # LOCATION
    def locate(self, image, reflector):
        column0 = self.grid["column0_mm"]
        row0 = self.grid["row0_mm"]
        dx = self.grid["dx_mm"]
        dz = self.grid["dz_mm"]
        column = int(round((reflector["x"] - column0) / dx))
        row = int(round((reflector["z"] - row0) / dz))
        if not (0 <= column < self.nx and 0 <= row < self.nz):
            return None
        rows = slice(max(0, row - 2), min(self.nz, row + 3))
        columns = slice(max(0, column - 2), min(self.nx, column + 3))
        window = image[rows, columns]
        peak_row, peak_column = np.unravel_index(np.argmax(window), window.shape)
        peak_row += rows.start
        peak_column += columns.start
        # A tie with another pixel of the window is a miss.
        good = int(np.count_nonzero(window == window.max())) == 1 and image[row, column] == window.max()
        return column, row, peak_column, peak_row, good


def error_db(engine, reference):
    rms = math.sqrt(float(np.mean((engine - reference) ** 2)))
    # An exact match is reported as 999 dB, so that the figure stays a number.
    return 999.0 if rms == 0 else -20.0 * math.log10(rms / FULL_SCALE)


def main():
    parser = argparse.ArgumentParser(description="double-precision and SciPy TFM references of a scene run")
    parser.add_argument("folder")
    args = parser.parse_args()
    run = Run(args.folder)
    analytic = run.channels()
    failures = 0
    worst = math.inf
    worst_scipy = math.inf
    points = [reflector for reflector in run.info["reflectors"] if reflector["kind"] == "point"]
    hits = {}
    frames_measured = 0
    for frame in range(run.info["frames"]):
        shots = run.fires[frame * run.tx_count: (frame + 1) * run.tx_count]
        path = os.path.join(run.folder, f"image_engine_{frame}.u16")
        engine = np.fromfile(path, dtype="<u2").astype(np.int64)
        if engine.size != run.nx * run.nz:
            print(f"FAIL: frame {frame}: {engine.size} pixels in {path}, expected {run.nx * run.nz}")
            failures += 1
            continue
        engine = engine.reshape(run.nz, run.nx)
        frames_measured += 1

        # Bit-exact image from the specification, independent of the C++ model.
        exact = run.image(analytic["fixed"], shots, True)
        differ = np.argwhere(exact != engine)
        if differ.size:
            failures += 1
            print(f"FAIL: frame {frame}: {len(differ)} pixels differ from the specification's fixed-point image")
            for row, column in differ[:5]:
                print(f"  pixel row {row} column {column}: expected {exact[row, column]}, "
                      f"seen {engine[row, column]}")

        same = run.image(analytic["double"], shots, False)
        with_scipy = run.image(analytic["scipy"], shots, False)
        error = error_db(engine, same)
        error_scipy = error_db(engine, with_scipy)
        worst = min(worst, error)
        worst_scipy = min(worst_scipy, error_scipy)
        peak = same.max()
        peak_db = 20.0 * math.log10(peak / FULL_SCALE) if peak > 0 else -math.inf
        print(f"Frame {frame}: reference peak {peak_db:.1f} dBFS, image error {error:.1f} dB against the "
              f"same algorithm in double precision, {error_scipy:.1f} dB against scipy.signal.hilbert")

        # Every frame is searched, and a point counts as located only when it is
        # located on each of them.
        for index, reflector in enumerate(points):
            label = reflector["label"]
            found = run.locate(engine, reflector)
            if found is None:
                hits[index] = False
                print(f"Location {label} frame {frame}: ({reflector['x']:.3f}, {reflector['z']:.3f}) mm "
                      f"lies outside the grid: MISS")
                continue
            column, row, peak_column, peak_row, good = found
            hits[index] = hits.get(index, True) and good
            reference_good = run.locate(same, reflector)[4]
            across = (reflector["x"] - run.grid["column0_mm"]) / run.grid["dx_mm"] - column
            down = (reflector["z"] - run.grid["row0_mm"]) / run.grid["dz_mm"] - row
            print(f"Location {label} frame {frame}: ({reflector['x']:.3f}, {reflector['z']:.3f}) mm, nearest "
                  f"pixel ({column}, {row}) offset ({across:+.2f}, {down:+.2f}) steps, largest "
                  f"({peak_column}, {peak_row}): {'HIT' if good else 'MISS'}, double-precision reference "
                  f"{'hit' if reference_good else 'miss'}")

    if math.isinf(worst):
        print("FAIL: no frame was measured")
        sys.exit(1)
    # A frame that could not be read leaves its points unmeasured, which is a miss.
    if frames_measured < run.info["frames"]:
        hits = {}
    located = sum(1 for index in range(len(points)) if hits.get(index, False))
    measured = len(points)
    print(f"tfm-error: {worst:.2f}")
    print(f"tfm-error-scipy: {worst_scipy:.2f}")
    print(f"tfm-loc-count: {located} {measured}")
    print(f"Image error: {worst:.1f} dB below full scale RMS against the double-precision TFM (target 66 dB), "
          f"{worst_scipy:.1f} dB against the scipy.signal.hilbert TFM (for information)")
    print(f"Location: {located} of {measured} point reflectors peak at their nearest pixel on all "
          f"{run.info['frames']} frame(s)")
    missed = [reflector["label"] for index, reflector in enumerate(points) if not hits.get(index, False)]
    if missed:
        print(f"Location missed: {' '.join(missed)}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
