#!/usr/bin/env python3
"""Windows for the 9/7 engine's testbench and their float64 coefficients."""

import argparse
import struct
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "gen"))
import crs_float  # noqa: E402

CHANNELS = 16
LEVELS = 5
RAIL_LOW = -8192
RAIL_HIGH = 8191
FILE_MAGIC = b"CRS97EV1"
END_MAGIC = b"CRS97END"

PATTERNS = ("random", "impulse", "alternate", "square", "rails", "worst", "small", "walk", "sums")
# the full-scale patterns that bound the coefficients come up most often in the sweep
SWEEP_WEIGHTS = (2, 3, 1, 2, 2, 3, 1, 1, 3)


def band_lengths(w):
    return [w >> (level + 1) for level in range(LEVELS)] + [w >> LEVELS]


def band_stride(band):
    return 1 << min(band + 1, LEVELS)


def rail(values):
    return np.where(values > 0, RAIL_HIGH, RAIL_LOW)


class WorstRows:
    """Sign of the input-to-coefficient map of one interior coefficient per band."""

    LENGTH = 1024

    def __init__(self):
        self.rows = []
        lengths = band_lengths(self.LENGTH)
        offsets = np.cumsum([0] + lengths)
        basis = [crs_float.dwt97(np.eye(1, self.LENGTH, k)[0]) for k in range(self.LENGTH)]
        matrix = np.array([np.concatenate(bands) for bands in basis])
        for band, length in enumerate(lengths):
            index = length // 2
            self.rows.append((index, matrix[:, offsets[band] + index]))

    def pattern(self, w, band, position, negative, background):
        """Full-scale input that drives coefficient `position` of `band` to its largest magnitude."""
        index, row = self.rows[band]
        shift = band_stride(band) * (position - index)
        x = background.copy()
        for k in np.flatnonzero(np.abs(row) > 1e-12):
            if 0 <= k + shift < w:
                x[k + shift] = RAIL_LOW if (row[k] > 0) == negative else RAIL_HIGH
        return x


def neighbour_sums(x):
    """Float lifting of one channel, returning the sum of the two neighbours fed to every lifting
    product, per level and step, as one vector (level 1 alpha, beta, gamma, delta, then level 2)."""
    alpha, beta = -1.586134342059924, -0.052980118572961
    gamma, delta, kappa = 0.882911075530934, 0.443506852043971, 1.230174104914001
    sums = []
    low = np.asarray(x, dtype=np.float64)
    for _ in range(LEVELS):
        even, odd = low[0::2].copy(), low[1::2].copy()
        total = even + np.append(even[1:], even[-1])
        sums.append(total)
        odd += alpha * total
        total = np.insert(odd[:-1], 0, odd[0]) + odd
        sums.append(total)
        even += beta * total
        total = even + np.append(even[1:], even[-1])
        sums.append(total)
        odd += gamma * total
        total = np.insert(odd[:-1], 0, odd[0]) + odd
        sums.append(total)
        even += delta * total
        low = even / kappa
    return sums


class SumRows:
    """Sign of the input-to-sum map of one neighbour sum per level and lifting step, at an interior
    position and at the position of the largest sum, which for some steps lies at a window edge."""

    LENGTH = 1024

    def __init__(self):
        basis = [neighbour_sums(np.eye(1, self.LENGTH, k)[0]) for k in range(self.LENGTH)]
        self.rows = []
        self.largest = []
        for target in range(4 * LEVELS):
            column = np.array([sums[target] for sums in basis])
            index = column.shape[1] // 2
            self.rows.append((index, column[:, index]))
            best = int(np.argmax(np.abs(column).sum(axis=0)))
            self.largest.append((best < column.shape[1] // 2, column[:, best]))

    @staticmethod
    def place(w, x, row, shift, negative):
        for k in np.flatnonzero(np.abs(row) > 1e-12):
            if 0 <= k + shift < w:
                x[k + shift] = RAIL_LOW if (row[k] > 0) == negative else RAIL_HIGH
        return x

    def pattern(self, w, target, position, negative, background):
        """Full-scale input that drives one interior neighbour sum to its largest magnitude."""
        index, row = self.rows[target]
        shift = (1 << (target // 4 + 1)) * (position - index)
        return self.place(w, background.copy(), row, shift, negative)

    def largest_pattern(self, w, target, negative, background):
        """The same for the position of the largest sum, kept at its distance from its edge."""
        left, row = self.largest[target]
        return self.place(w, background.copy(), row, 0 if left else w - self.LENGTH, negative)


def impulse_positions(w):
    positions = {0, 1, 2, 3, w - 1, w - 2, w - 3, w // 2 - 1, w // 2}
    for level in range(1, LEVELS + 1):
        step = 1 << level
        positions |= {step - 1, step, w - step, w - step - 1}
    return sorted(p for p in positions if 0 <= p < w)


def make_window(rng, w, pattern, worst, sums):
    x = np.zeros((CHANNELS, w), dtype=np.int64)
    k = np.arange(w)
    for channel in range(CHANNELS):
        if pattern == "random":
            x[channel] = rng.integers(RAIL_LOW, RAIL_HIGH + 1, w)
        elif pattern == "impulse":
            # one impulse near each edge and one at a level boundary, full scale
            positions = impulse_positions(w)
            low = [p for p in positions if p < 64]
            high = [p for p in positions if p >= w - 64]
            chosen = {rng.choice(low), rng.choice(high), rng.choice(positions)}
            for p in chosen:
                x[channel, p] = RAIL_HIGH if rng.integers(2) else RAIL_LOW
        elif pattern == "alternate":
            x[channel] = rail(np.where((k + channel) % 2 == 0, 1, -1))
        elif pattern == "square":
            period = int(rng.choice([2, 4, 6, 8, 12, 16, 32, 64, 128, 256]))
            phase = int(rng.integers(period))
            x[channel] = rail(np.where(((k + phase) % period) < period // 2, 1, -1))
        elif pattern == "rails":
            amplitude = float(rng.uniform(1.2, 6.0)) * 8192
            frequency = float(rng.uniform(0.002, 0.45))
            phase = float(rng.uniform(0, 2 * np.pi))
            wave = amplitude * np.sin(2 * np.pi * frequency * k + phase)
            x[channel] = np.clip(np.rint(wave), RAIL_LOW, RAIL_HIGH)
        elif pattern == "worst":
            band = channel % (LEVELS + 1)
            negative = bool((channel // (LEVELS + 1)) % 2)
            length = band_lengths(w)[band]
            position = int(rng.integers(length))
            background = rail(rng.integers(0, 2, w) * 2 - 1)
            x[channel] = worst.pattern(w, band, position, negative, background)
        elif pattern == "sums":
            # the 20 level and step targets rotate over successive windows, interior positions on
            # channels 0 to 7 and the position of the largest sum on channels 8 to 15
            target = (channel % 8 + 8 * sums.windows) % (4 * LEVELS)
            negative = bool(channel % 2)
            length = w >> (target // 4 + 1)
            position = int(rng.integers(2, length - 2))
            background = rail(rng.integers(0, 2, w) * 2 - 1)
            if channel < 8:
                x[channel] = sums.pattern(w, target, position, negative, background)
            else:
                x[channel] = sums.largest_pattern(w, target, negative, background)
        elif pattern == "small":
            step = int(rng.integers(-200, 201))
            x[channel] = rng.integers(-4, 5, w) + np.where(k >= int(rng.integers(w)), step, 0)
        else:
            x[channel] = np.clip(np.cumsum(rng.integers(-700, 701, w)), RAIL_LOW, RAIL_HIGH)
    if pattern == "sums":
        sums.windows += 1
    return x


def cut_length(end_at):
    """Window length after a readout that ends early at sample end_at (frame * 16 + channel)."""
    return max(256, (end_at // CHANNELS // 32 + 1) * 32)


def plan_events(args, rng):
    lengths = list(range(256, 2049, 32))
    if args.plan == "early":
        # readouts ended early, each followed by an ordinary window
        ends = [(2048, 1707 * CHANNELS + 4), (256, 0), (512, 100 * CHANNELS + 9), (2048, 31 * CHANNELS + 15),
                (2048, 2047 * CHANNELS + 14), (1024, 256 * CHANNELS)]
        w = int(rng.choice(lengths))
        ends.append((w, int(rng.integers(0, w * CHANNELS - 1))))
        events = []
        for w, end_at in ends:
            events.append((w, str(rng.choice(PATTERNS)), end_at))
            events.append((int(rng.choice(lengths)), str(rng.choice(PATTERNS)), -1))
        return events
    if args.plan == "directed":
        events = [(256, "impulse"), (2048, "impulse"), (256, "worst"), (2048, "worst"), (256, "alternate"),
                  (2048, "alternate"), (288, "square"), (2048, "rails"), (1024, "random"), (320, "small"),
                  (2016, "walk"), (512, "worst"), (1984, "impulse"), (256, "rails"), (2048, "square"),
                  (2048, "sums"), (1024, "sums"), (256, "sums")]
        return [(w, name, -1) for w, name in events]
    if args.plan == "sweep":
        chosen = [w for i, w in enumerate(lengths) if i % args.parts == args.part]
        weights = np.array(SWEEP_WEIGHTS, dtype=np.float64)
        names = rng.choice(PATTERNS, size=len(chosen), p=weights / weights.sum())
        return [(w, name, -1) for w, name in zip(chosen, names)]
    return [(int(rng.choice(lengths)), str(rng.choice(PATTERNS)), -1) for _ in range(args.events)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--plan", choices=("directed", "sweep", "random", "early"), required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--part", type=int, default=0, help="sweep: lengths whose index modulo PARTS is PART")
    parser.add_argument("--parts", type=int, default=1)
    parser.add_argument("--events", type=int, default=8, help="random: number of events")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if not 0 <= args.part < args.parts:
        parser.error("--part must be below --parts")

    rng = np.random.default_rng(args.seed)
    events = plan_events(args, rng)
    worst = WorstRows() if any(name == "worst" for _, name, _ in events) else None
    sums = SumRows() if any(name == "sums" for _, name, _ in events) else None
    if sums:
        sums.windows = 0

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    largest = 0.0
    largest_sum = 0.0
    with open(out, "wb") as stream:
        stream.write(FILE_MAGIC)
        stream.write(struct.pack("<i", len(events)))
        for full_w, name, end_at in events:
            window = make_window(rng, full_w, name, worst, sums)
            if window.min() < RAIL_LOW or window.max() > RAIL_HIGH:
                raise ValueError(f"{name} window of {full_w} leaves the 14-bit range")
            # the header holds the transformed length, the pattern, the last sample index plus one
            # (0 for a whole window) and the length that the readout was given
            w = full_w
            if end_at >= 0:
                w = cut_length(end_at)
                window = window[:, :w].copy()
                order = np.arange(w)[None, :] * CHANNELS + np.arange(CHANNELS)[:, None]
                window[order > end_at] = 0
            stream.write(struct.pack("<4i", w, PATTERNS.index(name), end_at + 1, full_w))
            stream.write(window.astype("<i2").tobytes())
            for channel in range(CHANNELS):
                bands = crs_float.dwt97(window[channel])
                check = crs_float.lifting97(window[channel])
                # the convolution and the float lifting steps must agree before either is trusted
                if max(float(np.max(np.abs(a - b))) for a, b in zip(bands, check)) > 1e-6:
                    raise ValueError(f"float filter bank and lifting steps differ, {name} window of {w}")
                reference = np.concatenate(bands)
                largest_sum = max(largest_sum, max(float(np.max(np.abs(v))) for v in neighbour_sums(window[channel])))
                largest = max(largest, float(np.max(np.abs(reference))))
                stream.write(reference.astype("<f8").tobytes())
        stream.write(END_MAGIC)
    print(f"{len(events)} events written to {out}, largest float coefficient {largest:.1f}, "
          f"largest neighbour sum {largest_sum / 8192:.2f} times full scale")
    return 0


if __name__ == "__main__":
    sys.exit(main())
