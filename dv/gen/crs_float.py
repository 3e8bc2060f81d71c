#!/usr/bin/env python3
"""float64 reference: 9/7 filter bank by direct convolution, float features, the same trees."""

import argparse
import ctypes
import json
import struct
import sys
from pathlib import Path

import numpy as np

import crs_gen

CHANNELS = 16
LEVELS = 5
BANDS = ("D1", "D2", "D3", "D4", "D5", "A5")

# CDF 9/7 analysis taps, low-pass DC gain 1 and high-pass Nyquist gain 2
LOW_TAPS = np.array([0.026748757410810, -0.016864118442875, -0.078223266528990, 0.266864118442875,
                     0.602949018236360, 0.266864118442875, -0.078223266528990, -0.016864118442875,
                     0.026748757410810])
HIGH_TAPS = np.array([0.091271763114250, -0.057543526228500, -0.591271763114250, 1.115087052457000,
                      -0.591271763114250, -0.057543526228500, 0.091271763114250])

EVENT_MAGIC = b"CRSEVT1\n"
ENERGY_UNIT = 2.0**14


def analysis_level(x):
    """One level: whole-sample symmetric extension, convolution, decimation."""
    padded = np.pad(x, 4, mode="reflect")
    low = np.convolve(padded, LOW_TAPS[::-1], mode="valid")[0::2]
    high = np.convolve(padded[1:-1], HIGH_TAPS[::-1], mode="valid")[1::2]
    return low[: x.size // 2], high[: x.size // 2]


def dwt97(x):
    """Float coefficients of one channel, bands D1 to D5 then A5."""
    bands = []
    low = np.asarray(x, dtype=np.float64)
    for _ in range(LEVELS):
        low, high = analysis_level(low)
        bands.append(high)
    bands.append(low)
    return bands


# the design's 16-bit mantissas over 2^shift, in the order alpha, beta, gamma, delta, K, 1/K
QUANTIZED = (-25987 / 2**14, -27777 / 2**19, 28931 / 2**15, 29066 / 2**16, 20155 / 2**14, 26637 / 2**15)


def lifting97(x, constants=None):
    """The same transform by float lifting steps, for the self-test, or with other constants."""
    alpha, beta = -1.586134342059924, -0.052980118572961
    gamma, delta, kappa = 0.882911075530934, 0.443506852043971, 1.230174104914001
    inverse = 1.0 / kappa
    if constants:
        alpha, beta, gamma, delta, kappa, inverse = constants
    bands = []
    low = np.asarray(x, dtype=np.float64)
    for _ in range(LEVELS):
        even, odd = low[0::2].copy(), low[1::2].copy()
        odd += alpha * (even + np.append(even[1:], even[-1]))
        even += beta * (np.insert(odd[:-1], 0, odd[0]) + odd)
        odd += gamma * (even + np.append(even[1:], even[-1]))
        even += delta * (np.insert(odd[:-1], 0, odd[0]) + odd)
        bands.append(odd * kappa)
        low = even * inverse
    bands.append(low)
    return bands


def band_energies(window):
    """Energy per band over all channels, in the fixed-point unit of 2^-14 LSB squared."""
    energy = np.zeros(len(BANDS))
    for channel in range(CHANNELS):
        for band, values in enumerate(dwt97(window[:, channel])):
            energy[band] += ENERGY_UNIT * np.sum(values**2)
    return energy


def time_features(window, thresholds):
    """Feature entries 0 to 55 and 63 from a (W, 16) window."""
    x = window.astype(np.float64)
    magnitude = np.abs(x)
    over = (x**2) * 4096.0 > thresholds[None, :].astype(np.float64)
    features = np.zeros(64)
    first = np.full(CHANNELS, -1)
    last = np.full(CHANNELS, -1)
    for channel in range(CHANNELS):
        hits = np.flatnonzero(over[:, channel])
        if hits.size:
            first[channel], last[channel] = hits[0], hits[-1]
    peak = magnitude.max(axis=0)
    features[0:16] = peak
    features[16:32] = first
    arrived = sorted((first[c], c) for c in range(CHANNELS) if first[c] >= 0)
    for i in range(4):
        features[32 + i] = arrived[i][1] if i < len(arrived) else -1
    features[36] = arrived[-1][0] - arrived[0][0] if arrived else 0
    features[37] = len(arrived)
    features[38] = min(32767, int(np.sum((x == 8191) | (x == -8192))))
    top = int(np.argmax(peak))
    features[39] = int(np.argmax(magnitude[:, top] == peak[top])) - first[top] if first[top] >= 0 else -1
    features[40:56] = np.where(first >= 0, last - first + 1, 0)
    features[63] = top
    return features


def features_float(window, thresholds, energies):
    features = time_features(window, thresholds)
    if energies:
        energy = band_energies(window)
        total = energy.sum()
        for band in range(len(BANDS)):
            features[56 + band] = 256.0 * (np.log2(energy[band]) - np.log2(total)) if energy[band] > 0 else 0.0
        features[62] = 256.0 * np.log2(total) if total > 0 else 0.0
    return features


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def classify(bank, features, trees, classes):
    """Walk every tree; returns class (15 when unclassified), margin and scores."""
    scores = np.zeros(8, dtype=np.int64)
    if trees == 0:
        return 15, 0, scores
    malformed = False
    for tree in range(trees):
        node = bank["roots"][tree] if tree < len(bank["roots"]) else 0
        for _ in range(8):
            word = bank["nodes"].get(node, 0)
            if (word >> 55) & 1:
                scores[(word >> 52) & 7] += signed16(word)
                break
            node = (word >> 13) & 0x1FFF if features[(word >> 49) & 63] < signed16(word >> 33) else word & 0x1FFF
        else:
            malformed = True
    best = int(np.argmax(scores[:classes]))
    others = np.delete(scores[:classes], best)
    margin = int(scores[best] - others.max())
    return (15 if malformed else best), margin, scores


def first_split(bank, features_a, features_b, trees):
    """First internal node where two feature vectors take different branches: (tree, feature, threshold)."""
    for tree in range(trees):
        node = bank["roots"][tree] if tree < len(bank["roots"]) else 0
        for _ in range(8):
            word = bank["nodes"].get(node, 0)
            if (word >> 55) & 1:
                break
            feature, threshold = (word >> 49) & 63, signed16(word >> 33)
            left = features_a[feature] < threshold
            if left != (features_b[feature] < threshold):
                return tree, feature, threshold
            node = (word >> 13) & 0x1FFF if left else word & 0x1FFF
    return None


def read_events(path):
    """Events dumped by crs_run: header, descriptor, thresholds and window."""
    data = Path(path).read_bytes()
    if data[:8] != EVENT_MAGIC:
        raise ValueError(f"{path}: not an event dump")
    at = 8
    while at < len(data):
        header = struct.unpack_from("<8i", data, at)
        at += 32
        desc = np.frombuffer(data, dtype="<u8", count=32, offset=at)
        at += 256
        thresholds = np.frombuffer(data, dtype="<u8", count=16, offset=at)
        at += 128
        w = header[2]
        window = np.frombuffer(data, dtype="<i2", count=w * CHANNELS, offset=at).reshape(w, CHANNELS)
        at += 2 * w * CHANNELS
        yield {"index": header[0], "event": header[1], "w": w, "bank": header[3], "flags": header[4],
               "bits": header[5], "desc": desc, "thresholds": thresholds, "window": window}


def descriptor_fields(desc):
    features = np.array([signed16(int(desc[10 + i // 4]) >> (16 * (i % 4))) for i in range(64)])
    scores = np.array([int(np.int32(np.uint32((int(desc[6 + i // 2]) >> (32 * (i % 2))) & 0xFFFFFFFF)))
                       for i in range(8)])
    return int((int(desc[3]) >> 16) & 15), features, scores


# fixed-point comparison through the model's own arithmetic

class FixedModel:
    def __init__(self, library):
        self.lib = ctypes.CDLL(str(library))
        self.lib.crs_log2_q8.argtypes = [ctypes.c_uint64]
        self.lib.crs_log2_q8.restype = ctypes.c_int

    def dwt97(self, x):
        w = len(x)
        lengths = [w >> (b + 1) for b in range(LEVELS)] + [w >> LEVELS]
        coefs = [np.zeros(n, dtype=np.int32) for n in lengths]
        fines = [np.zeros(n, dtype=np.int32) for n in lengths]
        coef_pointers = (ctypes.c_void_p * 6)(*[c.ctypes.data for c in coefs])
        fine_pointers = (ctypes.c_void_p * 6)(*[f.ctypes.data for f in fines])
        samples = np.ascontiguousarray(x, dtype=np.int32)
        self.lib.crs_dwt97_forward(ctypes.c_void_p(samples.ctypes.data), ctypes.c_int(w), coef_pointers,
                                   fine_pointers)
        return coefs, fines

    def energy(self, band, fine):
        """Band energy of one channel's fine values, squares rounded to the accumulator, in 2^-14 LSB squared."""
        drop = 2 * (self.lib.crs_fine_fraction(band) - self.lib.crs_energy_fraction(band))
        square = fine.astype(np.int64) ** 2
        return int(np.sum((square + (1 << (drop - 1))) >> drop)) << self.lib.crs_energy_shift(band)

    def log2(self, energy):
        return self.lib.crs_log2_q8(ctypes.c_uint64(int(energy)))


def build_library(root, build):
    """Shared library of the model's arithmetic for the fixed-point checks."""
    import subprocess
    build.mkdir(parents=True, exist_ok=True)
    library = build / "libcrs_dsp.so"
    source = root / "dv" / "model" / "crs_dsp.c"
    if not library.exists() or library.stat().st_mtime < source.stat().st_mtime:
        subprocess.run(["gcc", "-std=c99", "-O2", "-shared", "-fPIC", "-o", str(library), str(source), "-lm"],
                       check=True)
    return library


def wavelet_errors(fixed, window):
    """Largest |fixed - float| per band over the channels of one window, and the log2 errors."""
    worst = np.zeros(len(BANDS))
    energy_fixed = np.zeros(len(BANDS), dtype=object)
    energy_float = np.zeros(len(BANDS))
    for channel in range(CHANNELS):
        x = window[:, channel].astype(np.int64)
        coefs, fines = fixed.dwt97(x)
        for band, reference in enumerate(dwt97(x)):
            worst[band] = max(worst[band], float(np.max(np.abs(coefs[band] - reference))))
            energy_fixed[band] += fixed.energy(band, fines[band])
            energy_float[band] += ENERGY_UNIT * float(np.sum(reference**2))
    total_fixed = sum(energy_fixed)
    total_float = energy_float.sum()
    log_errors = []
    for band in range(len(BANDS)):
        if energy_fixed[band] > 0 and energy_float[band] > 0:
            ratio_fixed = (fixed.log2(energy_fixed[band]) - fixed.log2(total_fixed)) / 256.0
            ratio_float = np.log2(energy_float[band]) - np.log2(total_float)
            log_errors.append(abs(ratio_fixed - ratio_float))
    return worst, max(log_errors) if log_errors else 0.0


def ratio_errors(energy, reference):
    """|log2(E_b / E_total)| errors of float energies against the reference energies."""
    energy, reference = np.asarray(energy, dtype=np.float64), np.asarray(reference)
    return np.abs(np.log2(energy / energy.sum()) - np.log2(reference / reference.sum()))


def step_errors(fixed, x):
    """Ratio errors of one channel against float64: 16-bit constants in float lifting, the model's fine values
    squared in float with an exact logarithm, and the model's entries."""
    _, fines = fixed.dwt97(x)
    energy_float = [ENERGY_UNIT * float(np.sum(values**2)) for values in dwt97(x)]
    constants = ratio_errors([np.sum(v**2) for v in lifting97(x, QUANTIZED)], energy_float)
    fines_only = ratio_errors([np.sum((f / 2.0**fixed.lib.crs_fine_fraction(band))**2)
                               for band, f in enumerate(fines)], energy_float)
    energy_fixed = [fixed.energy(band, fines[band]) for band in range(len(BANDS))]
    total_fixed, total_float = sum(energy_fixed), sum(energy_float)
    model = np.zeros(len(BANDS))
    for band in range(len(BANDS)):
        if energy_fixed[band] > 0 and energy_float[band] > 0:
            ratio_fixed = (fixed.log2(energy_fixed[band]) - fixed.log2(total_fixed)) / 256.0
            model[band] = abs(ratio_fixed - np.log2(energy_float[band] / total_float))
    return constants, fines_only, model


def print_steps(label, tables):
    for name, table in zip(("16-bit constants", "fine values", "model"), tables):
        worst = table.max(axis=1)
        over = int(np.sum(worst > 1.0 / 64))
        print(f"{label} {name}: worst {worst.max():.4f}, over 1/64 in {over} of {len(worst)} "
              f"({over / len(worst) * 100:.2f} percent), worst per band "
              + " ".join(f"{b} {e:.4f}" for b, e in zip(BANDS, table.max(axis=0))))


def noise_study(fixed, windows, seed):
    """Log2 ratio errors of one 3-LSB noise channel per window length, of one spike at every position of a W = 256
    window and of noise-free slow waves, each step's share beside the model's entries."""
    rng = np.random.default_rng(seed)
    print(f"3-LSB noise on one channel, {windows} windows per length, limit 1/64")
    for w in (256, 512, 1024, 2048):
        tables = np.zeros((3, windows, len(BANDS)))
        for window in range(windows):
            x = np.clip(np.rint(3.0 * rng.standard_normal(w)), -8192, 8191).astype(np.int64)
            tables[:, window] = step_errors(fixed, x)
        print_steps(f"W {w}", tables)
    print("one spike on one channel at each of the 256 positions, W = 256")
    for height in (20, 30, 50, 100):
        tables = np.zeros((3, 256, len(BANDS)))
        for position in range(256):
            x = np.zeros(256, dtype=np.int64)
            x[position] = height
            tables[:, position] = step_errors(fixed, x)
        print_steps(f"spike {height} LSB", tables)
    print(f"one noise-free decaying slow wave on one channel, {windows // 10} per length")
    for w in (256, 512, 1024, 2048):
        tables = np.zeros((3, windows // 10, len(BANDS)))
        n = np.arange(w)
        for wave in range(windows // 10):
            height, period, decay, phase = (rng.uniform(10, 300), rng.uniform(20, 1500), rng.uniform(50, 3000),
                                            rng.uniform(0, 2 * np.pi))
            x = np.rint(height * np.exp(-n / decay) * np.sin(2 * np.pi * n / period + phase)).astype(np.int64)
            tables[:, wave] = step_errors(fixed, x)
        print_steps(f"W {w} wave", tables)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("events", nargs="?", help="event dump written by crs_run --dump")
    parser.add_argument("--noise-study", type=int, metavar="WINDOWS",
                        help="only the log2 ratio errors of 3-LSB noise on one channel, this many windows per length")
    parser.add_argument("--bank0")
    parser.add_argument("--bank1")
    parser.add_argument("--energies", action="store_true", help="entries 56 to 62 from the 9/7 energies")
    parser.add_argument("--wavelet-check", action="store_true", help="compare the model's 9/7 with the float one")
    parser.add_argument("--build", default="build/gen")
    parser.add_argument("--label", default="", help="prefix of every printed event line")
    parser.add_argument("--json", help="write the totals, worst errors and disagreements to this file")
    args = parser.parse_args()
    if args.noise_study:
        noise_study(FixedModel(build_library(Path(__file__).resolve().parents[2], Path(args.build))), args.noise_study, 1)
        return 0
    if not args.events:
        parser.error("an event dump is needed")

    banks = [crs_gen.read_bank(path) if path else {"roots": [], "nodes": {}} for path in (args.bank0, args.bank1)]
    fixed = None
    if args.wavelet_check:
        root = Path(__file__).resolve().parents[2]
        fixed = FixedModel(build_library(root, Path(args.build)))

    total = agree = agree_release = feature_errors = 0
    disagreements = []
    worst = np.zeros(len(BANDS))
    worst_log = 0.0
    for event in read_events(args.events):
        desc = event["desc"]
        model_class, model_features, _ = descriptor_fields(desc)
        bank = banks[event["bank"]]
        trees = bank.get("trees", 0)
        classes = bank.get("classes", 2)
        features = features_float(event["window"], event["thresholds"], args.energies)
        float_class, margin, _ = classify(bank, features, trees, classes)
        total += 1
        if float_class == model_class:
            agree += 1
        else:
            line = (f"{args.label}event {event['event']} (trigger {event['index']}): model class {model_class}, "
                    f"float class {float_class}, float margin {margin}")
            split = first_split(bank, model_features, features, trees)
            if split:
                tree, feature, threshold = split
                line += (f", tree {tree} splits feature {feature} at {threshold}: model {model_features[feature]}, "
                         f"float {features[feature]:.2f}")
            disagreements.append(line)
            print(line)

        # the release reads 0 in entries 56 to 62 on both sides
        if args.energies:
            release_model = model_features.astype(np.float64)
            release_float = features.copy()
            release_model[56:63] = 0
            release_float[56:63] = 0
            agree_release += (classify(bank, release_model, trees, classes)[0]
                              == classify(bank, release_float, trees, classes)[0])
        mismatch = np.flatnonzero(np.rint(features[:56]) != model_features[:56])
        if mismatch.size:
            feature_errors += 1
            print(f"{args.label}event {event['event']}: time-domain features differ at {mismatch.tolist()}")
        if fixed:
            band_worst, log_error = wavelet_errors(fixed, event["window"])
            worst = np.maximum(worst, band_worst)
            worst_log = max(worst_log, log_error)

    share = agree / total if total else 0.0
    print(f"events {total}, class agreement {agree} ({100.0 * share:.2f}%)")
    if fixed:
        print("largest 9/7 error in LSB: " + ", ".join(f"{b} {e:.3f}" for b, e in zip(BANDS, worst)))
        print(f"largest log2 ratio error: {worst_log:.5f}")
    if args.json:
        summary = {"events": total, "agree": agree, "agree_release": agree_release if args.energies else None,
                   "feature_errors": feature_errors, "disagreements": disagreements,
                   "worst_97": worst.tolist() if fixed else None, "worst_log2": worst_log if fixed else None}
        Path(args.json).write_text(json.dumps(summary, indent=1) + "\n")
    return 0 if total else 1


if __name__ == "__main__":
    sys.exit(main())
