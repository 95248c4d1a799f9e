#!/usr/bin/env python3
import argparse
import functools
import math
import multiprocessing
import os
import sys

import numpy as np

# FIXED NUMBERS
GUARD = 32
T_TX = 2
KNOTS = 8
TX_DELAY_MAX = 4095
GROWTH_START_MIN, GROWTH_START_MAX = -(1 << 16), (1 << 16) - 1

# KNOT WORD FIELDS
DELAY_LSB = 2.0**-6
SLOPE_LSB = 2.0**-19
INC_LSB = 2.0**-31
DELAY_CODE_MAX = (1 << 18) - 1
SLOPE_CODE_MIN, SLOPE_CODE_MAX = -(1 << 20), (1 << 20) - 1
INC_CODE_MIN, INC_CODE_MAX = -(1 << 24), (1 << 24) - 1

# Lanes and samples outside the aperture keep a small weight, so their delays
# still follow the geometry loosely and stay inside the buffer.
IDLE_WEIGHT = 1e-3
FIT_POINTS = 256
SEARCH_POINTS = 64
LAWSON_SWEEPS = 8
SEARCH_SWEEPS = 3

# Lane errors count for LANE_SHARE of the aperture-weighted error when knots are
# placed, and an active lane is fitted with at least LANE_FLOOR of full weight.
LANE_SHARE = 0.05
LANE_FLOOR = 0.3


def parse_range(text):
    if ":" not in text:
        if "," in text:
            return [float(value) for value in text.split(",")]
        return [float(text)]
    parts = [float(value) for value in text.split(":")]
    if len(parts) == 2:
        parts.append(1.0)
    start, stop, step = parts
    if step == 0:
        raise SystemExit("laws.py: angle step must not be zero")
    count = int(math.floor((stop - start) / step + 1e-9)) + 1
    return [start + k * step for k in range(count)]


def parse_pair(text):
    low, high = (float(value) for value in text.split(":"))
    return low, high


# The Hilbert FIR keeps its length in time, so the roll R, and START_MIN with it,
# follow the clock cycles per sample.
def hilbert_coefficients(cps):
    count = 8
    while count * cps < 64:
        count *= 2
    return count


def roll(cps):
    return 32 + 2 * hilbert_coefficients(cps) - 1


class Geometry:
    def __init__(self, args):
        self.elements = args.elements
        self.channels = args.channels or args.elements
        if self.elements > self.channels:
            raise SystemExit("laws.py: more elements than channels")
        self.pitch = args.pitch
        self.sample_mm = args.velocity * 1000.0 / args.fs  # path per sample, mm
        self.cps = args.cps
        self.roll = roll(args.cps)
        self.x = (np.arange(self.elements) - (self.elements - 1) / 2.0) * self.pitch

    def index_of(self, x):
        return x / self.pitch + (self.elements - 1) / 2.0


class Law:
    def __init__(self, angle, origin, tx_elements, focus, fnumber):
        self.angle = angle
        self.focus = focus
        self.fnumber = fnumber
        self.origin = origin
        self.tx_elements = tx_elements
        self.tx_ideal = None
        self.tx_code = None
        self.t0 = 0.0
        self.tx_shift = 0.0
        self.apod = None
        self.aperture = None
        self.positions = None
        self.knots = None
        self.exact = None
        self.weight = None


# TRANSMIT
def transmit(geometry, law, args):
    theta = math.radians(law.angle)
    enabled = law.tx_elements
    x = geometry.x[enabled]
    if law.focus > 0:
        focus_x = law.origin + law.focus * math.sin(theta)
        focus_z = law.focus * math.cos(theta)
        path = np.hypot(focus_x - x, focus_z)
        lead = path.max()
        delay_samples = (lead - path) / geometry.sample_mm
        origin_samples = (lead - law.focus) / geometry.sample_mm
    else:
        along = (x - law.origin) * math.sin(theta)
        delay_samples = (along - along.min()) / geometry.sample_mm
        origin_samples = -along.min() / geometry.sample_mm
    ideal = np.full(geometry.channels, -1.0)
    ideal[enabled] = delay_samples * geometry.cps
    codes = np.zeros(geometry.channels, dtype=np.int64)
    codes[enabled] = np.rint(delay_samples * geometry.cps).astype(np.int64)
    if codes.max() > TX_DELAY_MAX:
        raise SystemExit(f"laws.py: transmit delay of {codes.max()} cycles at angle {law.angle}")
    law.tx_ideal = ideal
    law.tx_code = codes
    law.t0 = T_TX / geometry.cps + args.probe_delay + origin_samples

    # Rounding the transmit delays to whole cycles moves the wave at the focus by
    # the mean of the rounding, weighted by what each element brings there. The
    # receive delays take it out, because every echo of the law moves with it.
    rounding = (codes[enabled] - ideal[enabled]) / geometry.cps
    if law.focus > 0:
        reach = np.hypot(focus_x - x, focus_z)
        share = focus_z / reach**2
    else:
        share = np.ones(len(x))
    law.tx_shift = float((share * rounding).sum() / share.sum())


# APERTURE
# The half-width grows from depth zero, the echo of the array origin, which lies
# at record sample t0 + offset - S. The growth start n_g is that sample rounded
# up, and h0 takes the part of a sample that the rounding dropped.
def aperture_fields(geometry, law, args, start, rec_len, offset):
    channels = geometry.channels
    total = rec_len + 2 * geometry.roll
    n = np.arange(-geometry.roll, rec_len + geometry.roll)
    centre = int(round(16 * geometry.index_of(law.origin)))
    if law.fnumber is None:
        law.aperture = None
        weights = np.tile(law.apod[:, None], (1, total)).astype(float)
        return weights
    taper_log2 = int(round(math.log2(args.taper)))
    if 2**taper_log2 != args.taper or taper_log2 > 6:
        raise SystemExit("laws.py: --taper must be a power of two up to 64 elements")
    per_sample = geometry.sample_mm / 2.0
    scale = 16.0 / (2.0 * law.fnumber * geometry.pitch)
    growth = min((1 << 20) - 1, int(round(per_sample * scale * 65536)))
    depth_zero = law.t0 + offset - start
    growth_start = min(GROWTH_START_MAX, max(GROWTH_START_MIN, math.ceil(depth_zero - 1e-9)))
    half_start = min(4095, max(0, int(round((growth_start - depth_zero) * per_sample * scale))))
    if args.max_aperture is not None:
        half_max = int(round(16 * args.max_aperture / 2.0))
    else:
        half_max = 16 * geometry.elements
    half_max = min(4095, half_max)
    normalize = args.normalize and growth > 0 and half_max > half_start
    law.aperture = (centre, half_start, growth, half_max, taper_log2, growth_start, normalize)
    half = np.minimum(half_max, half_start + ((np.maximum(n - growth_start, 0) * growth) >> 16))
    distance = np.abs(16 * np.arange(channels) - centre)
    beyond = distance[:, None] - half[None, :]
    taper = np.where(beyond <= 0, 1024, np.maximum(0, 1024 - beyond * 2 ** (6 - taper_log2)))
    return (law.apod[:, None] * taper + 512) >> 10


def header_words(law):
    positions = law.positions
    words = [(int(positions[2 * w]) & 0xFFFF) | ((int(positions[2 * w + 1]) & 0xFFFF) << 16)
             for w in range(4)]
    if law.aperture is None:
        words += [0, 0, 0, 0]
    else:
        centre, half_start, growth, half_max, taper_log2, growth_start, normalize = law.aperture
        words.append(centre | (half_start << 16) | (taper_log2 << 28) | (1 << 31))
        words.append(growth)
        words.append(half_max)
        words.append((growth_start & 0x1FFFF) | (int(normalize) << 31))
    return words


# RECEIVE GEOMETRY
def receive_delays(geometry, law, start, rec_len, offset, first_range):
    theta = math.radians(law.angle)
    n = np.arange(-geometry.roll, rec_len + geometry.roll)
    time = start + n - offset
    depth = np.maximum((time - law.t0) * geometry.sample_mm / 2.0, first_range)
    point_x = law.origin + depth * math.sin(theta)
    point_z = depth * math.cos(theta)
    x = np.zeros(geometry.channels)
    x[: geometry.elements] = geometry.x
    extra = np.hypot(point_x[None, :] - x[:, None], point_z[None, :]) - depth[None, :]
    return offset - extra / geometry.sample_mm - law.tx_shift, extra / geometry.sample_mm


# SEGMENT FIT
# Lanes are fitted one by one. Each fit is a weighted minimax fit by Lawson's
# iteration on the importance of the lane at each sample (its aperture weight,
# or IDLE_WEIGHT outside the aperture).
def polynomial_fit(y, importance, m, span, sweeps):
    basis = np.stack([np.ones_like(m), m / span, (m / span) ** 2])
    square = importance**2
    lawson = np.full(y.shape, 1.0 / y.shape[1])
    for sweep in range(sweeps + 1):
        weighted = basis[None, :, :] * (square * lawson)[:, None, :]
        normal = weighted @ basis.T
        # A segment of one or two samples leaves the normal equations singular.
        normal += np.eye(3)[None, :, :] * 1e-12 * np.trace(normal, axis1=1, axis2=2)[:, None, None]
        right = (weighted @ y[:, :, None])[..., 0]
        solution = np.linalg.solve(normal, right[..., None])[..., 0]
        if sweep == sweeps:
            break
        error = np.abs(solution @ basis - y) * importance
        lawson = lawson * (error + 1e-12 * error.max(axis=1, keepdims=True) + 1e-30)
        lawson /= lawson.sum(axis=1, keepdims=True)
    return solution * np.array([1.0, 1.0 / span, 1.0 / span**2])[None, :]


# The fitted polynomial a0 + a1 m + a2 m^2 is rounded to the knot word as the
# specification's field-width argument does it, against the polynomial itself.
def quantize(coefficients, count, dly_limit):
    m = np.arange(count, dtype=float)
    if count > FIT_POINTS:
        m = np.linspace(0.0, count - 1.0, FIT_POINTS)
    a0, a1, a2 = coefficients.T
    inc = np.clip(np.rint(2.0 * a2 / INC_LSB), INC_CODE_MIN, INC_CODE_MAX).astype(np.int64)
    curvature = inc * INC_LSB
    residual = a0[:, None] + a1[:, None] * m + a2[:, None] * m**2 - curvature[:, None] * (m * (m - 1) / 2.0)
    centred = m - m.mean()
    slope = (residual * centred).sum(axis=1) / max(float((centred**2).sum()), 1.0)
    slope_code = np.clip(np.rint(slope / SLOPE_LSB), SLOPE_CODE_MIN, SLOPE_CODE_MAX).astype(np.int64)
    left = residual - (slope_code * SLOPE_LSB)[:, None] * m
    delay = 0.5 * (left.max(axis=1) + left.min(axis=1))
    delay_code = np.clip(np.rint(delay / DELAY_LSB), 0, min(DELAY_CODE_MAX, dly_limit * 64)).astype(np.int64)
    return delay_code, slope_code, inc


# Every lane of a segment is fitted, and then one quadratic common to all lanes
# takes out what is left of the aperture-weighted mean error. Adding the same
# quadratic to every lane moves that mean by exactly the quadratic.
def fit_segment(target, importance, aperture, count, m, dly_limit, sweeps=LAWSON_SWEEPS):
    span = max(float(count - 1), 1.0)
    coefficients = polynomial_fit(target, importance, m, span, sweeps)

    total = aperture.sum(axis=0)
    used = total > 0
    if used.sum() >= 3:
        fitted = coefficients @ np.stack([np.ones_like(m), m, m**2])
        mean = (aperture * (fitted - target)).sum(axis=0)[used] / total[used]
        correction = polynomial_fit(mean[None, :], np.ones((1, int(used.sum()))), m[used], span, sweeps)
        coefficients = coefficients - correction
    return quantize(coefficients, count, dly_limit)


# Delay in 1/16 sample at segment samples m, from accumulators with 31 fraction bits.
def delay16_at(delay_code, slope_code, inc, m):
    acc = (delay_code[:, None] << 25) + (slope_code[:, None] << 12) * m[None, :] \
        + inc[:, None] * (m * (m - 1) // 2)[None, :]
    return (acc + (1 << 26)) >> 27


def segment_delay16(delay_code, slope_code, inc, count):
    return delay16_at(delay_code, slope_code, inc, np.arange(count, dtype=np.int64))


@functools.lru_cache(maxsize=4096)
def sample_points(count, points=FIT_POINTS):
    if count > points:
        return np.unique(np.rint(np.linspace(0, count - 1, points)).astype(np.int64))
    return np.arange(count, dtype=np.int64)


# Worst aperture-weighted mean error of a segment, and worst error of an active lane.
def segment_error(target, aperture, fields, m):
    error = delay16_at(*fields, m) / 16.0 - target
    total = aperture.sum(axis=0)
    mean = (aperture * error).sum(axis=0) / np.where(total > 0, total, 1.0)
    return float(np.abs(mean).max()), float(np.where(aperture > 0, np.abs(error), 0.0).max())


class Fitter:
    def __init__(self, target, weight, dly_limit):
        self.target = target
        self.aperture = weight / 1024.0
        self.importance = np.where(weight > 0, LANE_FLOOR + (1.0 - LANE_FLOOR) * self.aperture, IDLE_WEIGHT)
        self.opened = np.concatenate([np.zeros((weight.shape[0], 1), dtype=np.int64),
                                      np.cumsum(weight > 0, axis=1)], axis=1)
        self.dly_limit = dly_limit
        self.last = target.shape[1] - 1
        self.cache = {}

    def columns(self, first, end, points, lanes=None):
        m = sample_points(end - first, points)
        rows = np.arange(self.target.shape[0]) if lanes is None else np.nonzero(lanes)[0]
        pick = np.ix_(rows, first + m)
        return self.target[pick], self.importance[pick], self.aperture[pick], m.astype(float), m

    # The search fits only the lanes that are active in the segment, on fewer points.
    def cost(self, first, last):
        key = (first, last)
        if key not in self.cache:
            lanes = self.opened[:, last + 1] > self.opened[:, first]
            if not lanes.any():
                self.cache[key] = 0.0
                return 0.0
            target, importance, aperture, m, index = self.columns(first, last + 1, SEARCH_POINTS, lanes)
            fields = fit_segment(target, importance, aperture, last + 1 - first, m, self.dly_limit, SEARCH_SWEEPS)
            mean, lane = segment_error(target, aperture, fields, index)
            self.cache[key] = max(mean, LANE_SHARE * lane)
        return self.cache[key]

    def fields(self, first, end):
        target, importance, aperture, m, _ = self.columns(first, end, FIT_POINTS)
        return fit_segment(target, importance, aperture, end - first, m, self.dly_limit)

    def cover(self, tolerance):
        starts = [0]
        first = 0
        for _ in range(KNOTS - 1):
            if self.cost(first, self.last) <= tolerance:
                return starts
            low, high = first, self.last
            while low < high:
                middle = (low + high + 1) // 2
                if self.cost(first, middle) <= tolerance:
                    low = middle
                else:
                    high = middle - 1
            first = low + 1
            starts.append(first)
        return starts if self.cost(first, self.last) <= tolerance else None

    def positions(self, hint):
        low, high = (hint / 3.0, hint * 3.0) if hint else (1e-3, 64.0)
        while self.cover(high) is None:
            high *= 4.0
        best = self.cover(high)
        for _ in range(6 if hint else 10):
            middle = math.sqrt(low * high)
            starts = self.cover(middle)
            if starts is None:
                low = middle
            else:
                high, best = middle, starts
        return best, high


def fit_law(geometry, law, args, start, rec_len, offset, first_range, dly_max, hint):
    exact, _ = receive_delays(geometry, law, start, rec_len, offset, first_range)
    weight = aperture_fields(geometry, law, args, start, rec_len, offset)
    law.exact = exact
    law.weight = weight

    # Knots are placed over record samples 0 and up; the roll before 0 keeps D_0.
    target = np.clip(exact[:, geometry.roll:], 0.5, dly_max - 0.5)
    fitter = Fitter(target, weight[:, geometry.roll:], dly_max)
    starts, tolerance = fitter.positions(hint)
    starts = list(starts)
    bounds = starts + [fitter.last + 1]
    knots = np.zeros((geometry.channels, KNOTS), dtype=np.uint64)
    for k in range(len(starts)):
        first, end = bounds[k], bounds[k + 1]
        fields = fitter.fields(first, end)
        knots[:, k] = encode(*keep_in_range(target[:, first:end], fields, dly_max))
    # Unused knots sit at 0xFFFF, past every record, so they are never loaded.
    positions = starts + [0xFFFF] * (KNOTS - len(starts))
    if len(starts) < KNOTS:
        knots[:, len(starts):] = knots[:, len(starts) - 1:len(starts)]
    law.positions = positions
    law.knots = knots
    return tolerance


# A lane whose fitted segment leaves the buffer falls back to the chord of its
# target, which lies inside because the target is clipped with a margin.
def keep_in_range(target, fields, dly_max):
    delay_code, slope_code, inc = (field.copy() for field in fields)
    count = target.shape[1]
    delay16 = segment_delay16(delay_code, slope_code, inc, count)
    outside = ((delay16 < 0) | (delay16 > 16 * dly_max + 15)).any(axis=1)
    for lane in np.nonzero(outside)[0]:
        first, last = target[lane, 0], target[lane, -1]
        delay_code[lane] = int(np.rint(first / DELAY_LSB))
        slope = (last - first) / max(count - 1, 1)
        slope_code[lane] = int(np.clip(np.rint(slope / SLOPE_LSB), SLOPE_CODE_MIN, SLOPE_CODE_MAX))
        inc[lane] = 0
    return delay_code, slope_code, inc


# Neighbouring laws need similar knots, so each worker passes its last tolerance on as a hint.
def fit_chunk(geometry, args, start, rec_len, offset, first_range, dly_max, chunk):
    hint = None
    fitted = []
    for law in chunk:
        hint = fit_law(geometry, law, args, start, rec_len, offset, first_range, dly_max, hint)
        fitted.append((law.positions, law.knots))
    return fitted


def encode(delay_code, slope_code, inc):
    word = (delay_code.astype(np.uint64) & np.uint64(0x3FFFF))
    word |= (slope_code.astype(np.int64).astype(np.uint64) & np.uint64(0x1FFFFF)) << np.uint64(18)
    word |= (inc.astype(np.int64).astype(np.uint64) & np.uint64(0x1FFFFFF)) << np.uint64(39)
    return word


def decode(word):
    word = int(word)
    delay = word & 0x3FFFF
    slope = (word >> 18) & 0x1FFFFF
    inc = (word >> 39) & 0x1FFFFFF
    if slope >> 20:
        slope -= 1 << 21
    if inc >> 24:
        inc -= 1 << 25
    return delay, slope, inc


# DELAY GENERATOR, AS THE SPECIFICATION STATES IT
def generate(law, channels, rec_len, dly_max, roll_samples):
    n_all = np.arange(-roll_samples, rec_len + roll_samples)
    limit = 16 * dly_max + 15
    delay16 = np.zeros((channels, len(n_all)), dtype=np.int64)
    fields = [[decode(law.knots[i, k]) for k in range(KNOTS)] for i in range(channels)]
    loads = []
    expect = -roll_samples
    for k, position in enumerate(law.positions):
        if position < expect or position > rec_len + roll_samples - 1:
            break
        loads.append((position, k))
        expect = position + 1
    for i in range(channels):
        d0 = fields[i][0][0]
        delay16[i, :] = ((d0 << 25) + (1 << 26)) >> 27
        for index, (position, k) in enumerate(loads):
            end = loads[index + 1][0] if index + 1 < len(loads) else rec_len + roll_samples
            count = end - position
            d, s, c = fields[i][k]
            seg = segment_delay16(np.array([d]), np.array([s]), np.array([c]), count)[0]
            delay16[i, position + roll_samples:end + roll_samples] = seg
    clamped = (delay16 < 0) | (delay16 > limit)
    return np.clip(delay16, 0, limit), clamped


# TIME AXIS
def choose_offset(geometry, laws, args, start, rec_len, first_range):
    offset = 0.0
    for _ in range(6):
        worst = 0.0
        for law in laws:
            _, extra = receive_delays(geometry, law, start, rec_len, offset, first_range)
            weight = aperture_fields(geometry, law, args, start, rec_len, offset)
            used = weight > 0
            if used.any():
                worst = max(worst, float(extra[used].max()))
        updated = worst + args.margin
        if abs(updated - offset) < 1e-3:
            offset = updated
            break
        offset = updated
    return offset


def choose_window(geometry, laws, args, offset):
    near, far = args.range
    first = min(law.t0 + 2 * near / geometry.sample_mm for law in laws) + offset
    last = max(law.t0 + 2 * far / geometry.sample_mm for law in laws) + offset
    start = max(geometry.roll, int(math.floor(first)))
    rec_len = int(math.ceil(last - start))
    return start, min(16384, max(64, rec_len))


# WRITER
def write_table(out, geometry, laws, args, start, rec_len, offset):
    print("npa-laws 2", file=out)
    print(f"elements {geometry.elements}", file=out)
    print(f"channels {geometry.channels}", file=out)
    print(f"pitch {geometry.pitch:.6f}", file=out)
    print(f"velocity {args.velocity:.3f}", file=out)
    print(f"fs {args.fs:.1f}", file=out)
    print(f"cps {geometry.cps}", file=out)
    print(f"start_delay {start}", file=out)
    print(f"rec_len {rec_len}", file=out)
    print(f"delay_offset {offset:.6f}", file=out)
    print(f"time_offset {offset + args.fir_delay:.6f}", file=out)
    print(f"probe_delay {args.probe_delay:.6f}", file=out)
    print(f"fir_delay {args.fir_delay:.6f}", file=out)
    print(f"first_law {args.first_law}", file=out)
    print(f"laws {len(laws)}", file=out)
    for index, law in enumerate(laws):
        number = args.first_law + index
        print(f"law {number} angle {law.angle:.6f} origin {law.origin:.6f} focus {law.focus:.6f} t0 {law.t0:.6f}",
              file=out)
        print(f"header {number} " + " ".join(f"{w:08x}" for w in header_words(law)), file=out)
        txap = []
        for i in range(geometry.channels):
            enabled = law.tx_ideal[i] >= 0
            txap.append((int(law.tx_code[i]) & 0xFFF) | (int(enabled) << 12) | (int(law.apod[i]) << 16))
        print(f"txap {number} " + " ".join(f"{w:08x}" for w in txap), file=out)
        print(f"txideal {number} " + " ".join(f"{d:.4f}" for d in law.tx_ideal), file=out)
        for i in range(geometry.channels):
            print(f"knot {number} {i} " + " ".join(f"{int(w):016x}" for w in law.knots[i]), file=out)
    print("end", file=out)


def report(geometry, laws, rec_len, dly_max, stream):
    worst_lane = 0.0
    worst_weighted = 0.0
    squares = 0.0
    samples = 0
    clamps = 0
    print("law  angle  focus     F  knots                                          lane_err  weighted_err  weighted_rms"
          "     n_g  norm", file=stream)
    for law in laws:
        delay16, clamped = generate(law, geometry.channels, rec_len, dly_max, geometry.roll)
        record = slice(geometry.roll, geometry.roll + rec_len)
        error = delay16[:, record] / 16.0 - law.exact[:, record]
        weight = law.weight[:, record].astype(float)
        active = weight > 0
        lane = float(np.abs(error[active]).max()) if active.any() else 0.0
        total = weight.sum(axis=0)
        mean = np.where(total > 0, (weight * error).sum(axis=0) / np.where(total > 0, total, 1), 0.0)
        weighted = float(np.abs(mean).max())
        rms = float(np.sqrt(np.mean(mean**2)))
        clamps += int(clamped.sum())
        squares += float((mean**2).sum())
        samples += mean.size
        worst_lane = max(worst_lane, lane)
        worst_weighted = max(worst_weighted, weighted)
        positions = " ".join(f"{p:5d}" if p != 0xFFFF else "    -" for p in law.positions)
        fnumber = f"{law.fnumber:4.1f}" if law.fnumber else "   -"
        growth_start, normalize = (law.aperture[5], law.aperture[6]) if law.aperture else (0, False)
        print(f"{laws.index(law):3d} {law.angle:6.1f} {law.focus:6.1f}  {fnumber}  {positions}  {lane:8.4f}  "
              f"{weighted:12.4f}  {rms:12.5f}  {growth_start:6d}  {'on' if normalize else 'off':>4s}", file=stream)
    print(f"worst lane delay error {worst_lane:.4f} samples", file=stream)
    print(f"worst aperture-weighted delay error {worst_weighted:.4f} samples, "
          f"rms {math.sqrt(squares / max(samples, 1)):.5f}", file=stream)
    print(f"clamped delays {clamps}", file=stream)
    return clamps


def build_laws(geometry, args):
    angles = parse_range(args.angles)
    foci = [float(value) for value in args.focus.split(",")]
    fnumbers = [float(value) for value in args.fnumber.split(",")] if args.fnumber else [None]
    if any(value <= 0 for value in fnumbers if value is not None):
        raise SystemExit("laws.py: --fnumber must be positive")
    laws = []
    if args.linear:
        parts = [int(v) for v in args.linear.split(":")]
        width = parts[0]
        step = parts[1] if len(parts) > 1 else 1
        if width < 1 or width > geometry.elements:
            raise SystemExit("laws.py: linear aperture outside the array")
        for angle in angles:
            for first in range(0, geometry.elements - width + 1, step):
                for focus in foci:
                    for fnumber in fnumbers:
                        elements = np.arange(first, first + width)
                        origin = float(geometry.x[elements].mean())
                        law = Law(angle, origin, elements, focus, fnumber)
                        apod = np.zeros(geometry.channels, dtype=np.int64)
                        apod[elements] = window(args.apod, width)
                        law.apod = apod
                        laws.append(law)
    else:
        elements = np.arange(geometry.elements)
        for angle in angles:
            for focus in foci:
                for fnumber in fnumbers:
                    law = Law(angle, 0.0, elements, focus, fnumber)
                    apod = np.zeros(geometry.channels, dtype=np.int64)
                    apod[elements] = window(args.apod, geometry.elements)
                    law.apod = apod
                    laws.append(law)
    return laws


def window(kind, count):
    if kind == "rect" or count == 1:
        return np.full(count, 1023)
    if kind == "hann":
        k = np.arange(count)
        return np.maximum(1, np.rint(1023 * np.sin(np.pi * (k + 0.5) / count) ** 2)).astype(np.int64)
    raise SystemExit(f"laws.py: unknown apodization {kind}")


def main():
    parser = argparse.ArgumentParser(description="Focal-law tables for the beamformer.")
    parser.add_argument("--elements", type=int, default=64)
    parser.add_argument("--channels", type=int, help="lanes of the build, at least --elements")
    parser.add_argument("--pitch", type=float, default=0.6, help="mm")
    parser.add_argument("--velocity", type=float, default=5900.0, help="m/s")
    parser.add_argument("--angles", default="0", help="A:B:STEP, A,B,C or A, degrees")
    parser.add_argument("--focus", default="0",
                        help="transmit focus along the beam, mm (0 is a plane wave); a list gives laws for each")
    parser.add_argument("--fnumber", help="receive F-number, enables the dynamic aperture; a list gives laws for each")
    parser.add_argument("--taper", type=int, default=4, help="aperture taper width, elements (power of two)")
    parser.add_argument("--max-aperture", type=float, help="largest receive aperture, elements")
    parser.add_argument("--no-normalize", dest="normalize", action="store_false",
                        help="leave the NORM bit of growing apertures clear")
    parser.add_argument("--apod", default="rect", choices=["rect", "hann"])
    parser.add_argument("--linear", help="K[:STEP], linear scan with K-element sub-apertures")
    parser.add_argument("--fs", type=float, default=96e6, help="sample rate, Hz")
    parser.add_argument("--cps", type=int, default=4, help="clock cycles per sample")
    parser.add_argument("--start-delay", type=int, help="samples, at least R of the build, which is the default")
    parser.add_argument("--rec-len", type=int, default=1024)
    parser.add_argument("--range", type=parse_pair, help="NEAR:FAR along the beam, mm; sets S and L")
    parser.add_argument("--first-law", type=int, default=0)
    parser.add_argument("--dly-depth", type=int, default=1024)
    parser.add_argument("--probe-delay", type=float, default=0.0, help="fire strobe to the pulse peak, samples")
    parser.add_argument("--fir-delay", type=float, default=0.0,
                        help="FIR group delay beyond 31 samples, taken out of the receive delays")
    parser.add_argument("--margin", type=float, default=0.25, help="smallest receive delay, samples")
    parser.add_argument("--jobs", type=int, default=0, help="worker processes, 0 takes up to eight")
    parser.add_argument("--out", default="-")
    parser.add_argument("--report", action="store_true")
    # Values such as -70:70:1 look like options to argparse, so they are joined to their option first.
    argv = list(sys.argv[1:])
    for index in range(len(argv) - 1):
        if argv[index] in ("--angles", "--range") and argv[index + 1].startswith("-"):
            argv[index] = argv[index] + "=" + argv[index + 1]
            argv[index + 1] = ""
    args = parser.parse_args([value for value in argv if value != ""])

    geometry = Geometry(args)
    if args.cps < 2 or args.cps > 8:
        raise SystemExit("laws.py: --cps outside 2 to 8")
    dly_max = args.dly_depth - GUARD
    laws = build_laws(geometry, args)
    if args.first_law < 0 or args.first_law + len(laws) > 256:
        raise SystemExit(f"laws.py: {len(laws)} laws from {args.first_law} do not fit in 256")
    for law in laws:
        transmit(geometry, law, args)

    first_range = 0.5 * geometry.pitch
    start = geometry.roll if args.start_delay is None else args.start_delay
    if start < geometry.roll:
        raise SystemExit(f"laws.py: start delay {start} below START_MIN = {geometry.roll} at --cps {args.cps}")
    rec_len = min(16384, max(64, args.rec_len))
    offset = 0.0
    for _ in range(4):
        offset = choose_offset(geometry, laws, args, start, rec_len, first_range)
        if args.range is None:
            break
        updated = choose_window(geometry, laws, args, offset)
        if updated == (start, rec_len):
            break
        start, rec_len = updated

    jobs = args.jobs or min(8, os.cpu_count() or 1)
    task = functools.partial(fit_chunk, geometry, args, start, rec_len, offset, first_range, dly_max)
    jobs = min(jobs, len(laws))
    chunks = [laws[k::jobs] for k in range(jobs)]
    if jobs > 1:
        with multiprocessing.Pool(jobs) as pool:
            results = pool.map(task, chunks)
    else:
        results = [task(chunks[0])]
    fitted = [None] * len(laws)
    for k, result in enumerate(results):
        fitted[k::jobs] = result
    for law, (positions, knots) in zip(laws, fitted):
        law.positions = positions
        law.knots = knots
        if args.report:
            law.exact, _ = receive_delays(geometry, law, start, rec_len, offset, first_range)
            law.weight = aperture_fields(geometry, law, args, start, rec_len, offset)

    if args.out == "-":
        write_table(sys.stdout, geometry, laws, args, start, rec_len, offset)
        stream = sys.stderr
    else:
        with open(args.out, "w") as out:
            write_table(out, geometry, laws, args, start, rec_len, offset)
        stream = sys.stdout
    if args.report:
        print(f"{len(laws)} laws, S = {start}, L = {rec_len}, time offset {offset:.3f} samples", file=stream)
        report(geometry, laws, rec_len, dly_max, stream)


if __name__ == "__main__":
    main()
