#!/usr/bin/env python3
import argparse
import json
import math
import sys

# FIXED NUMBERS
CLOCK_HZ = 384e6
FRACTION = 1024  # Q.10
HILBERT_DELAY = 31

# REGISTER MAP
ADDRESS = {
    "TX_LIST": 0x100,
    "START": 0x104,
    "LENGTH": 0x108,
    "T0": 0x10C,
    "GRID_NX": 0x110,
    "GRID_NZ": 0x114,
    "PITCH_M": 0x118,
    "X_OFF": 0x11C,
    "Z0": 0x120,
    "DX": 0x124,
    "DZ": 0x128,
    "APERTURE": 0x12C,
    "OUT_SHIFT": 0x130,
    "FIRE_WIDTH": 0x134,
    "SHOT_PERIOD": 0x138,
    "DC_SHIFT": 0x13C,
}

# Field widths, and whether the field is signed.
FIELD = {
    "START": (16, False),
    "LENGTH": (13, False),
    "T0": (24, True),
    "GRID_NX": (9, False),
    "GRID_NZ": (13, False),
    "PITCH_M": (3, False),
    "X_OFF": (24, True),
    "Z0": (23, False),
    "DX": (16, False),
    "DZ": (16, False),
    "APERTURE": (12, False),
    "OUT_SHIFT": (5, False),
    "FIRE_WIDTH": (8, False),
    "SHOT_PERIOD": (32, False),
    "DC_SHIFT": (4, False),
}


def fail(message):
    raise SystemExit("tfm_grid.py: " + message)


def parse_pair(text, name):
    try:
        low, high = (float(value) for value in text.split(":"))
    except ValueError:
        fail(f"{name} is LOW:HIGH in mm, got {text}")
    if high < low:
        fail(f"{name} runs backwards: {text}")
    return low, high


def parse_list(text, channels):
    parts = [int(value) for value in text.split(":")]
    while len(parts) < 3:
        parts.append(channels if len(parts) == 1 else 1)
    first, count, stride = parts
    if count < 1 or first < 0 or stride < 0 or first + (count - 1) * stride > channels - 1:
        fail(f"transmit list {text} leaves the {channels} elements")
    return first, count, stride


def field_code(name, value):
    bits, signed = FIELD[name]
    low, high = (-(1 << (bits - 1)), (1 << (bits - 1)) - 1) if signed else (0, (1 << bits) - 1)
    if not low <= value <= high:
        fail(f"{name} = {value} does not fit its {bits}-bit field")
    return value & ((1 << bits) - 1)


def build(args):
    cps = args.cps
    fs = args.fs if args.fs else CLOCK_HZ / cps
    sample_mm = args.velocity * 1000.0 / fs
    elements = args.elements or args.channels
    if elements > args.channels:
        fail("more elements than channels")
    if args.m not in (1, 2, 4):
        fail("M is 1, 2 or 4")

    # LATERAL GRID
    # The element pitch must be M column steps, so the column step follows the pitch.
    dx_mm = args.pitch / args.m
    dx_code = round(dx_mm / sample_mm * FRACTION)
    x_low, x_high = parse_pair(args.x, "--x")
    nx = args.nx
    if nx is None:
        nx = 4 * math.ceil((round((x_high - x_low) / dx_mm) + 1) / 4)
    if nx % 4 or not 16 <= nx <= 256:
        fail(f"NX = {nx} must be a multiple of 4 from 16 to 256")
    element0_mm = -(elements - 1) / 2.0 * args.pitch
    column0_mm = (x_low + x_high) / 2.0 - (nx - 1) / 2.0 * dx_mm
    x_off_code = round((column0_mm - element0_mm) / sample_mm * FRACTION)

    # DEPTH GRID
    z_low, z_high = parse_pair(args.z, "--z")
    nz = args.nz
    if nz < 1 or nx * nz > args.npix_max:
        fail(f"NX x NZ = {nx * nz} must lie from 1 to NPIX_MAX = {args.npix_max}")
    dz_mm = (z_high - z_low) / (nz - 1) if nz > 1 else 0.0
    z0_code = round(z_low / sample_mm * FRACTION)
    dz_code = round(dz_mm / sample_mm * FRACTION) if nz > 1 else FRACTION

    # TIMING
    if args.length % 4 or not 64 <= args.length <= args.depth:
        fail(f"L = {args.length} must be a multiple of 4 from 64 to ASCAN_DEPTH = {args.depth}")
    t0_code = round(args.t0 * FRACTION)
    aperture = 4095 if args.fnumber <= 0 else min(4095, round(FRACTION / (2.0 * args.fnumber)))
    first, count, stride = parse_list(args.tx, elements)

    registers = {
        "TX_LIST": first | (count << 8) | (stride << 16),
        "START": field_code("START", args.start),
        "LENGTH": field_code("LENGTH", args.length),
        "T0": field_code("T0", t0_code),
        "GRID_NX": field_code("GRID_NX", nx),
        "GRID_NZ": field_code("GRID_NZ", nz),
        "PITCH_M": field_code("PITCH_M", args.m),
        "X_OFF": field_code("X_OFF", x_off_code),
        "Z0": field_code("Z0", z0_code),
        "DX": field_code("DX", dx_code),
        "DZ": field_code("DZ", dz_code),
        "APERTURE": field_code("APERTURE", aperture),
        "OUT_SHIFT": field_code("OUT_SHIFT", args.out_shift),
        "FIRE_WIDTH": field_code("FIRE_WIDTH", args.fire_width),
        "SHOT_PERIOD": field_code("SHOT_PERIOD", args.shot_period),
        "DC_SHIFT": field_code("DC_SHIFT", args.dc_shift),
    }

    # The grid as programmed, in mm, for the references and the location figure.
    step_mm = sample_mm / FRACTION
    grid = {
        "sample_mm": sample_mm,
        "fs": fs,
        "elements": elements,
        "element0_mm": element0_mm,
        "pitch_mm": args.m * dx_code * step_mm,
        "column0_mm": element0_mm + x_off_code * step_mm,
        "dx_mm": dx_code * step_mm,
        "row0_mm": z0_code * step_mm,
        "dz_mm": dz_code * step_mm,
        "nx": nx,
        "nz": nz,
        "m": args.m,
        "t0_samples": t0_code / FRACTION,
        "aperture": aperture / FRACTION,
    }

    # Round trips that the capture window must hold, corners of the grid to the
    # outer elements.
    trips = []
    for x in (grid["column0_mm"], grid["column0_mm"] + (nx - 1) * grid["dx_mm"]):
        for z in (grid["row0_mm"], grid["row0_mm"] + (nz - 1) * grid["dz_mm"]):
            for element in (element0_mm, element0_mm + (elements - 1) * grid["pitch_mm"]):
                one_way = math.hypot(x - element, z) / sample_mm
                trips.append(one_way)
    shortest = 2.0 * min(trips) + grid["t0_samples"] - args.start
    longest = 2.0 * max(trips) + grid["t0_samples"] - args.start
    grid["read_first"] = shortest
    grid["read_last"] = longest
    grid["pitch_error_mm"] = grid["pitch_mm"] - args.pitch
    return registers, grid


def main(argv=None):
    parser = argparse.ArgumentParser(description="TFM register values from a grid in millimetres")
    parser.add_argument("--velocity", type=float, required=True, help="m/s")
    parser.add_argument("--pitch", type=float, required=True, help="element pitch, mm")
    parser.add_argument("--channels", type=int, default=64, help="NCH of the build")
    parser.add_argument("--elements", type=int, default=0, help="elements of the array, 0 is NCH")
    parser.add_argument("--cps", type=int, default=4, help="clock cycles per ADC sample")
    parser.add_argument("--fs", type=float, default=0.0, help="sample rate in Hz, 0 is 384 MHz over CPS")
    parser.add_argument("--fnumber", type=float, default=0.0, help="receive and transmit F-number, 0 opens the aperture")
    parser.add_argument("--x", default="-10:10", help="lateral span LOW:HIGH in mm from the array centre")
    parser.add_argument("--z", default="5:40", help="depth of the first and last row, LOW:HIGH in mm")
    parser.add_argument("--nx", type=int, default=None, help="columns, from --x when left out")
    parser.add_argument("--nz", type=int, default=64, help="rows")
    parser.add_argument("--m", type=int, default=1, help="columns per element pitch (1, 2 or 4)")
    parser.add_argument("--start", type=int, default=0, help="S, samples from the fire")
    parser.add_argument("--length", type=int, default=1024, help="L, capture samples")
    parser.add_argument("--depth", type=int, default=2048, help="ASCAN_DEPTH of the build")
    parser.add_argument("--npix-max", type=int, default=65536, help="NPIX_MAX of the build")
    parser.add_argument("--t0", type=float, default=0.0, help="round-trip correction in samples")
    parser.add_argument("--tx", default="0", help="transmit list FIRST[:COUNT[:STRIDE]]")
    parser.add_argument("--out-shift", type=int, default=0)
    parser.add_argument("--fire-width", type=int, default=8)
    parser.add_argument("--shot-period", type=int, default=0)
    parser.add_argument("--dc-shift", type=int, default=0)
    parser.add_argument("--json", action="store_true", help="print JSON instead of the table")
    args = parser.parse_args(argv)

    registers, grid = build(args)
    if args.json:
        json.dump({"registers": registers, "address": ADDRESS, "grid": grid}, sys.stdout, indent=1)
        sys.stdout.write("\n")
        return

    print(f"{'register':<12} {'offset':>6} {'value':>10}")
    for name, value in registers.items():
        print(f"{name:<12} 0x{ADDRESS[name]:03X}  0x{value:08X}")
    print()
    print(f"sample {grid['sample_mm']:.5f} mm, column step {grid['dx_mm']:.5f} mm, row step {grid['dz_mm']:.5f} mm")
    print(f"columns from {grid['column0_mm']:.3f} mm, rows from {grid['row0_mm']:.3f} mm")
    print(f"pitch as programmed {grid['pitch_mm']:.5f} mm ({grid['pitch_error_mm']:+.2e} mm)")
    print(f"read positions from {grid['read_first']:.1f} to {grid['read_last']:.1f} samples "
          f"of a capture of {args.length}")
    if grid["read_first"] < 0 or grid["read_last"] > args.length - 1:
        print("warning: part of the grid reads outside the capture", file=sys.stderr)


if __name__ == "__main__":
    main()
