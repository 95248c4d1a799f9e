#!/usr/bin/env python3
import argparse
import json
import math
import sys

import numpy as np

# FIXED NUMBERS
CLOCK_HZ = 384e6
DELAY_FRACTION = 16
DELAY_MAX = 4096 * DELAY_FRACTION - 1
WEIGHT_MAX = 1023
T_SETUP = 4
T_TX = 12

# REGISTER MAP
ADDRESS = {
    "CTRL": 0x010,
    "CMD": 0x014,
    "SWEEP_NEXT": 0x080,
    "PRF_PERIOD": 0x100,
    "ALIGN": 0x104,
    "EN_LEAD": 0x108,
    "EN_TAIL": 0x10C,
    "DESC": 0x140,
    "LAW_ADDR": 0x200,
    "LAW_DATA": 0x204,
    "SEQ_ADDR": 0x208,
    "SEQ_DATA": 0x20C,
    "WAVE_ADDR": 0x210,
    "WAVE_DATA": 0x214,
}
CMD_ARM = 1 << 0
CMD_COMMIT = 1 << 3
CMD_SWAP = 1 << 4
CTRL_CONTINUOUS = 1 << 1
WAVE_BROADCAST = 1 << 31

BARKER_13 = [1, 1, 1, 1, 1, -1, -1, 1, 1, -1, 1, -1, 1]


def fail(message):
    raise SystemExit("txc_laws.py: " + message)


def parse_range(text):
    parts = [float(value) for value in text.split(":")]
    if len(parts) == 1:
        return parts
    if len(parts) != 3 or parts[2] <= 0:
        fail(f"angles are A or FIRST:LAST:STEP in degrees, got {text}")
    first, last, step = parts
    count = int(math.floor((last - first) / step + 1e-9)) + 1
    return [first + index * step for index in range(count)]


# CODES
def golay_pair(length):
    a, b = [1], [1]
    while len(a) < length:
        a, b = a + b, a + [-value for value in b]
    if len(a) != length:
        fail(f"a Golay pair has a power-of-two length, got {length}")
    return a, b


def hadamard(order):
    matrix = np.array([[1]])
    while len(matrix) < order:
        matrix = np.block([[matrix, matrix], [matrix, -matrix]])
    return matrix


def tone_burst(frequency, cycles, clock):
    length = int(round(cycles * clock / frequency))
    t = np.arange(length) / clock
    window = np.hanning(length + 2)[1:-1]
    return window * np.sin(2 * np.pi * frequency * t)


def linear_chirp(low, high, duration, clock, taper=0.25):
    length = int(round(duration * clock))
    t = np.arange(length) / clock
    rate = (high - low) / duration
    phase = 2 * np.pi * (low * t + 0.5 * rate * t * t)
    window = np.ones(length)
    edge = max(1, int(taper * length / 2))
    ramp = 0.5 - 0.5 * np.cos(np.pi * np.arange(edge) / edge)
    window[:edge] = ramp
    window[length - edge:] = ramp[::-1]
    return window * np.sin(phase)


# Chips are whole carrier cycles, so every sign change falls on a zero crossing.
def phase_code(chips, frequency, chip_cycles, clock):
    chip_length = chip_cycles * clock / frequency
    length = int(round(len(chips) * chip_length))
    t = np.arange(length)
    chip = np.minimum((t / chip_length).astype(int), len(chips) - 1)
    carrier = np.sin(2 * np.pi * frequency * t / clock)
    window = np.hanning(length + 2)[1:-1] ** 0.25
    return window * carrier * np.array(chips)[chip]


def quantize(wave, dac_bits, amplitude):
    full = (1 << (dac_bits - 1)) - 1
    scaled = np.round(wave / np.max(np.abs(wave)) * amplitude * full)
    return [int(value) for value in np.clip(scaled, -full, full)]


# GEOMETRY
def element_positions(elements, pitch):
    return (np.arange(elements) - (elements - 1) / 2) * pitch


def law_delays(positions, angle, focus, velocity, clock):
    theta = math.radians(angle)
    if focus > 0:
        paths = np.hypot(focus * math.sin(theta) - positions, focus * math.cos(theta))
        seconds = (paths.max() - paths) / velocity
        focal_time = paths.max() / velocity
    else:
        seconds = positions * math.sin(theta) / velocity
        seconds -= seconds.min()
        focal_time = None
    codes = np.round(seconds * clock * DELAY_FRACTION).astype(int)
    if codes.max() > DELAY_MAX:
        fail(f"angle {angle} needs {codes.max() / DELAY_FRACTION:.1f} cycles of delay")
    return [int(code) for code in codes], None if focal_time is None else focal_time * clock


def apodization(elements, kind):
    if kind == "none":
        window = np.ones(elements)
    elif kind == "hann":
        window = np.hanning(elements + 2)[1:-1]
    else:
        window = np.hamming(elements)
    return window / window.max()


# BUILD
def waveforms(args, clock):
    frequency = args.frequency * 1e6
    if args.code in ("tone", "hadamard"):
        return [tone_burst(frequency, args.cycles, clock)]
    if args.code == "chirp":
        low, high = (float(value) * 1e6 for value in args.chirp.split(":"))
        return [linear_chirp(low, high, args.duration * 1e-6, clock)]
    if args.code == "barker13":
        return [phase_code(BARKER_13, frequency, args.chip_cycles, clock)]
    return [phase_code(chips, frequency, args.chip_cycles, clock) for chips in golay_pair(args.golay_length)]


def build(args):
    clock = args.clock
    positions = element_positions(args.elements, args.pitch * 1e-3)
    apod = apodization(args.elements, args.apodization)
    if args.elements > args.nch:
        fail(f"{args.elements} elements do not fit NCH {args.nch}")

    # Waveforms, one descriptor each, packed from row 0
    rows = 0
    descriptors = []
    samples = []
    for wave in waveforms(args, clock):
        quantized = quantize(wave, args.dac_bits, args.amplitude)
        if 4 * rows + len(quantized) > args.wave_depth:
            fail(f"waveforms need more than {args.wave_depth} samples")
        descriptors.append({"start_row": rows, "length": len(quantized)})
        samples.append(quantized)
        rows += (len(quantized) + 3) // 4
    if len(descriptors) > args.nwave:
        fail(f"{len(descriptors)} waveforms do not fit NWAVE {args.nwave}")

    # Laws, Hadamard rows as weight signs
    angles = parse_range(args.angles)
    sign_rows = hadamard(args.elements)[: args.hadamard_rows] if args.code == "hadamard" else [np.ones(args.elements)]
    selects = [0, 1] if args.code == "golay" else [0]
    laws = []
    sequence = []
    for angle in angles:
        delays, focal_cycles = law_delays(positions, angle, args.focus * 1e-3, args.velocity, clock)
        for row, signs in enumerate(sign_rows):
            weights = [int(round(WEIGHT_MAX * a * s)) for a, s in zip(apod, signs)]
            elements = [{"delay": d, "weight": w, "wave": 0} for d, w in zip(delays, weights)]
            elements += [{"delay": 0, "weight": 0, "wave": 0}] * (args.nch - args.elements)
            law = {"index": len(laws), "angle": angle, "row": row, "focal_cycles": focal_cycles, "elements": elements}
            laws.append(law)
            sequence += [{"law": law["index"], "select": select} for select in selects]
    if len(laws) > args.nlaw:
        fail(f"{len(laws)} laws do not fit NLAW {args.nlaw}")
    if len(sequence) > 2 * args.nlaw:
        fail(f"{len(sequence)} entries do not fit a sequence table of {2 * args.nlaw}")

    # Shortest shot period, over the entries of the sweep
    extent = 0
    for entry in sequence:
        for element in laws[entry["law"]]["elements"]:
            if element["weight"] != 0:
                descriptor = descriptors[(element["wave"] ^ entry["select"]) % args.nwave]
                extent = max(extent, element["delay"] // DELAY_FRACTION + descriptor["length"])
    fetch = args.nch // 4 + 11
    period = max(T_SETUP + T_TX + args.en_lead + args.en_tail + extent + 3, T_SETUP + 1 + fetch)

    return {
        "nch": args.nch,
        "dac_bits": args.dac_bits,
        "wave_depth": args.wave_depth,
        "nwave": args.nwave,
        "nlaw": args.nlaw,
        "clock_hz": clock,
        "elements": args.elements,
        "pitch_mm": args.pitch,
        "velocity": args.velocity,
        "focus_mm": args.focus,
        "code": args.code,
        "en_lead": args.en_lead,
        "en_tail": args.en_tail,
        "extent": extent,
        "shot_period": period,
        "descriptors": descriptors,
        "waveforms": samples,
        "laws": laws,
        "sequence": sequence,
    }


# REGISTER WRITES
def register_writes(result, continuous):
    writes = []

    def write(name, value, offset=0):
        writes.append((ADDRESS[name] + offset, value & 0xFFFFFFFF))

    # Waveforms through the broadcast region, a whole row at a time
    for descriptor, samples in zip(result["descriptors"], result["waveforms"]):
        row = [0] * (4 * ((len(samples) + 3) // 4))
        row[: len(samples)] = samples
        write("WAVE_ADDR", WAVE_BROADCAST | (2 * descriptor["start_row"]))
        for even, odd in zip(row[0::2], row[1::2]):
            write("WAVE_DATA", (even & 0xFFFF) | ((odd & 0xFFFF) << 16))
    for index, descriptor in enumerate(result["descriptors"]):
        write("DESC", descriptor["length"] | (descriptor["start_row"] << 16), 4 * index)

    # Laws, one stream from law 0 element 0
    write("LAW_ADDR", 0)
    for law in result["laws"]:
        for element in law["elements"]:
            write("LAW_DATA", (element["delay"] & 0xFFFF) | ((element["weight"] & 0x7FF) << 16)
                  | ((element["wave"] & 0xF) << 27))

    write("SEQ_ADDR", 0)
    for entry in result["sequence"]:
        write("SEQ_DATA", (entry["law"] & 0xFF) | ((entry["select"] & 0xF) << 8))
    banks = 0
    for law in result["laws"]:
        banks |= 2 if law["index"] >= result["nlaw"] // 2 else 1
    write("SWEEP_NEXT", (banks << 1) | (len(result["sequence"]) << 16))

    write("PRF_PERIOD", result["shot_period"])
    write("ALIGN", 0)
    write("EN_LEAD", result["en_lead"])
    write("EN_TAIL", result["en_tail"])
    write("CMD", CMD_COMMIT | CMD_SWAP)
    write("CTRL", CTRL_CONTINUOUS if continuous else 0)
    write("CMD", CMD_ARM)
    return writes


def main(argv):
    parser = argparse.ArgumentParser(description="Transmit laws, waveforms and register writes.")
    parser.add_argument("--nch", type=int, default=64)
    parser.add_argument("--elements", type=int, default=0, help="elements of the array, 0 takes NCH")
    parser.add_argument("--pitch", type=float, default=0.6, help="mm")
    parser.add_argument("--velocity", type=float, default=5900.0, help="m/s")
    parser.add_argument("--angles", default="0", help="degrees, A or FIRST:LAST:STEP")
    parser.add_argument("--focus", type=float, default=30.0, help="mm, 0 for a plane wave")
    parser.add_argument("--apodization", default="none", choices=["none", "hann", "hamming"])
    parser.add_argument("--code", default="tone", choices=["tone", "chirp", "barker13", "golay", "hadamard"])
    parser.add_argument("--frequency", type=float, default=5.0, help="MHz")
    parser.add_argument("--cycles", type=float, default=3.0)
    parser.add_argument("--chirp", default="2:8", help="MHz LOW:HIGH")
    parser.add_argument("--duration", type=float, default=2.0, help="us")
    parser.add_argument("--chip-cycles", type=int, default=1)
    parser.add_argument("--golay-length", type=int, default=4)
    parser.add_argument("--hadamard-rows", type=int, default=4)
    parser.add_argument("--amplitude", type=float, default=0.9)
    parser.add_argument("--dac-bits", type=int, default=12)
    parser.add_argument("--wave-depth", type=int, default=1024)
    parser.add_argument("--nwave", type=int, default=8)
    parser.add_argument("--nlaw", type=int, default=256)
    parser.add_argument("--clock", type=float, default=CLOCK_HZ)
    parser.add_argument("--en-lead", type=int, default=0)
    parser.add_argument("--en-tail", type=int, default=0)
    parser.add_argument("--continuous", action="store_true")
    parser.add_argument("--out", default="-", help="laws and waveforms as JSON")
    parser.add_argument("--regs", help="register writes, one 'address value' pair a line")
    args = parser.parse_args(argv)
    if args.elements == 0:
        args.elements = args.nch
    result = build(args)
    if args.regs:
        with open(args.regs, "w") as handle:
            for address, value in register_writes(result, args.continuous):
                handle.write(f"0x{address:03X} 0x{value:08X}\n")
    text = json.dumps(result, indent=1)
    if args.out == "-":
        print(text)
    else:
        with open(args.out, "w") as handle:
            handle.write(text + "\n")


if __name__ == "__main__":
    main(sys.argv[1:])
