#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import npa_tfm_ref  # noqa: E402


# PEAK OF ONE POINT
# The same channels and analytic samples as the reference, with delays taken
# exactly from the element and pixel positions in mm instead of the lattice.
def image(run, analytic, xs, zs, aperture):
    real, imaginary = analytic
    grid = run.grid
    elements = grid["element0_mm"] + grid["pitch_mm"] * np.arange(run.nch)
    x, z = np.meshgrid(xs, zs)
    total = np.zeros(x.shape, dtype=complex)
    for element, fire in run.fires[:run.tx_count]:
        first = fire + run.start
        capture = real[first: first + run.length] + 1j * imaginary[first: first + run.length]
        delay_tx = np.hypot(x - elements[element], z) / grid["sample_mm"]
        inside_tx = np.abs(x - elements[element]) * 1024 <= run.aperture * z
        for receiver in range(run.nch):
            position = delay_tx + np.hypot(x - elements[receiver], z) / grid["sample_mm"] + run.t0 / 1024.0 - run.start
            k = np.floor(position).astype(int)
            fraction = position - k
            active = (k >= 0) & (k + 1 < run.length)
            if aperture:
                active &= inside_tx & (np.abs(x - elements[receiver]) * 1024 <= run.aperture * z)
            k = np.clip(k, 0, run.length - 2)
            value = (1 - fraction) * capture[k, receiver] + fraction * capture[k + 1, receiver]
            weight = run.rx_weight[receiver] * run.tx_weight[element] / 1023.0 ** 2
            total += np.where(active, value * weight, 0)
    return np.abs(total)


def main():
    parser = argparse.ArgumentParser(description="largest pixel and peak shape of one point reflector of a scene run")
    parser.add_argument("folder")
    parser.add_argument("label")
    parser.add_argument("--no-aperture", action="store_true", help="sum every element pair at every pixel")
    args = parser.parse_args()
    run = npa_tfm_ref.Run(args.folder)
    analytic = run.channels()["double"]
    points = [r for r in run.info["reflectors"] if r["kind"] == "point" and r["label"] == args.label]
    if len(points) != 1:
        raise SystemExit(f"npa_tfm_peak.py: no single point labelled {args.label}")
    point = points[0]
    grid = run.grid
    dx, dz = grid["dx_mm"], grid["dz_mm"]
    column = round((point["x"] - grid["column0_mm"]) / dx)
    row = round((point["z"] - grid["row0_mm"]) / dz)
    aperture = not args.no_aperture

    # Pixel centres around the nearest one
    xs = grid["column0_mm"] + dx * np.arange(column - 2, column + 3)
    zs = grid["row0_mm"] + dz * np.arange(row - 2, row + 3)
    window = image(run, analytic, xs, zs, aperture)
    peak_row, peak_column = np.unravel_index(np.argmax(window), window.shape)
    print(f"{args.label}: largest pixel at ({peak_column - 2:+d}, {peak_row - 2:+d}) from the nearest, "
          f"aperture {'as programmed' if aperture else 'open'}")

    # Curvature at the point in steps, relative to its value there
    step = 0.05
    near = image(run, analytic, point["x"] + np.array([-1, 0, 1]) * step * dx,
                 point["z"] + np.array([-1, 0, 1]) * step * dz, aperture)
    near = near / near[1, 1]
    xx = (near[1, 2] - 2 + near[1, 0]) / step ** 2
    zz = (near[2, 1] - 2 + near[0, 1]) / step ** 2
    xz = (near[2, 2] - near[2, 0] - near[0, 2] + near[0, 0]) / (4 * step ** 2)
    print(f"{args.label}: curvature in steps xx {xx:.2f}, zz {zz:.2f}, xz {xz:.2f}")


if __name__ == "__main__":
    main()
