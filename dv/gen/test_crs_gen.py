#!/usr/bin/env python3
"""Self-tests of the stimulus generator and the float64 pipeline."""

import argparse
import sys
import tempfile
import traceback
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import crs_float  # noqa: E402
import crs_gen  # noqa: E402
import crs_plate  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
WINDOW_LENGTHS = range(256, 2049, 32)


def full_scale_windows(rng, w):
    k = np.arange(w)
    yield rng.integers(-8192, 8192, size=w)
    yield np.where(k % 2, 8191, -8192)
    yield np.where((k // 2) % 2, 8191, -8192)
    yield np.where((k // 8) % 2, 8191, -8192)
    yield np.where(k < w // 2, 8191, -8192)
    yield rng.integers(-3, 4, size=w)


def test_convolution_matches_lifting(context):
    rng = np.random.default_rng(1)
    worst = 0.0
    for w in WINDOW_LENGTHS:
        for x in full_scale_windows(rng, w):
            for a, b in zip(crs_float.dwt97(x), crs_float.lifting97(x)):
                worst = max(worst, float(np.max(np.abs(a - b))))
    assert worst < 1e-8, f"convolution and lifting differ by {worst}"


def test_filter_gains(context):
    assert abs(crs_float.LOW_TAPS.sum() - 1.0) < 1e-9
    nyquist = np.sum(crs_float.HIGH_TAPS * (-1.0) ** np.arange(crs_float.HIGH_TAPS.size))
    assert abs(abs(nyquist) - 2.0) < 1e-9, f"high-pass Nyquist gain {nyquist}"


def test_fixed_97_within_two_lsb(context):
    fixed = context["fixed"]
    rng = np.random.default_rng(2)
    worst = np.zeros(6)
    for w in WINDOW_LENGTHS:
        for x in full_scale_windows(rng, w):
            coefs, fines = fixed.dwt97(x)
            for band, reference in enumerate(crs_float.dwt97(x)):
                worst[band] = max(worst[band], float(np.max(np.abs(coefs[band] - reference))))
                scale = 2.0 ** fixed.lib.crs_fine_fraction(band)
                assert np.max(np.abs(fines[band] / scale - reference)) <= 2.0
    print("    9/7 worst error per band (LSB): " + " ".join(f"{e:.3f}" for e in worst))
    assert np.all(worst <= 2.0), f"9/7 error {worst}"


def test_log2_table(context):
    fixed = context["fixed"]
    rng = np.random.default_rng(3)
    values = np.concatenate([np.arange(1, 5000), rng.integers(1, 2**52, size=20000, dtype=np.int64)])
    worst = max(abs(fixed.log2(int(v)) / 256.0 - np.log2(float(v))) for v in values)
    assert worst < 1.0 / 128, f"log2 error {worst}"
    assert fixed.log2(0) == 0


def test_stream_round_trip(context):
    rng = np.random.default_rng(4)
    frames = rng.integers(-8192, 8192, size=(40, 16)).astype(np.int16)
    tagged = [(14, 100), (15, -5), (1, 7), (2, 2), (2, 3)]
    path = Path(context["scratch"]) / "round.adc"
    writer = crs_gen.StreamWriter(path)
    writer.frames_block(frames)
    writer.idle(9000)
    writer.words(tagged)
    writer.close()
    cycles = list(crs_gen.read_stream(path))
    assert len(cycles) == 640 + 9000 + 5
    assert [c[2] for c in cycles[:640]] == frames.reshape(-1).tolist()
    assert [c[1] for c in cycles[:32]] == list(range(16)) * 2
    assert all(c[0] == 0 for c in cycles[640:9640])
    assert [(c[1], c[2]) for c in cycles[9640:]] == tagged


def test_quantize_saturates(context):
    codes = crs_plate.quantize(np.array([-1e6, -8192.4, -0.5, 0.49, 8190.6, 1e6]))
    assert codes.tolist() == [-8192, -8192, 0, 0, 8191, 8191]


def test_arrival_delays(context):
    rng = np.random.default_rng(5)
    f = crs_plate.frequencies()
    for trial in range(4):
        source = crs_plate.random_source(rng)
        waves, distances = crs_plate.impact_waves(rng, source, 3.0e-6, 0.0)
        spectrum = np.abs(np.fft.rfft(waves[int(np.argmin(distances))], crs_plate.FFT_LENGTH))
        dominant = f[int(np.argmax(spectrum[1:])) + 1]
        group = crs_plate.group_speed(crs_plate.flexural_phase_speed, f)
        speed = float(np.interp(dominant, f, group))
        for channel in range(crs_plate.CHANNELS):
            envelope = np.abs(np.fft.ifft(np.fft.fft(waves[channel]) * (np.arange(waves.shape[1]) < waves.shape[1] // 2) * 2))
            peak = int(np.argmax(envelope))
            expected = distances[channel] / speed * crs_plate.SAMPLE_RATE
            assert abs(peak - expected) < 0.25 * expected + 40, \
                f"trial {trial} channel {channel}: envelope peak at {peak}, group delay {expected:.0f}"


def test_extensional_arrives_first(context):
    rng = np.random.default_rng(6)
    source = np.array([0.05, 0.05])
    far = int(np.argmax(np.hypot(*(crs_plate.SENSORS - source).T)))
    waves, distances = crs_plate.impact_waves(rng, source, 3.0e-6, 0.3)
    a0_only, _ = crs_plate.impact_waves(np.random.default_rng(6), source, 3.0e-6, 0.0)
    s0 = waves[far] - a0_only[far]
    first_s0 = int(np.argmax(np.abs(s0) > 0.2 * np.abs(s0).max()))
    first_a0 = int(np.argmax(np.abs(a0_only[far]) > 0.2 * np.abs(a0_only[far]).max()))
    expected_s0 = distances[far] / 5300.0 * crs_plate.SAMPLE_RATE
    assert first_s0 < first_a0, f"S0 at {first_s0}, A0 at {first_a0}"
    assert abs(first_s0 - expected_s0) < 0.15 * expected_s0 + 40, f"S0 at {first_s0}, expected {expected_s0:.0f}"


def test_thermal_and_emi_shapes(context):
    rng = np.random.default_rng(7)
    snap = crs_plate.thermal_snap(rng, 4096)
    spectrum = np.abs(np.fft.rfft(snap, axis=1)) ** 2
    f = np.fft.rfftfreq(4096, 1.0 / crs_plate.SAMPLE_RATE)
    assert spectrum[:, f < 50e3].sum() > 0.9 * spectrum.sum(), "thermal snap is not slow"
    assert np.count_nonzero(np.abs(snap).max(axis=1) > 0) >= 8
    spike = crs_plate.emi_spike(rng, 4096)
    assert np.all(np.abs(spike).max(axis=1) > 0.5), "EMI spike misses a channel"
    assert np.all(np.abs(spike[:, 8:]) == 0), "EMI spike is not short"


def test_bank_file_and_depth(context):
    rng = np.random.default_rng(8)
    bank = crs_gen.random_bank(rng, 1, 64, 8)
    path = Path(context["scratch"]) / "trees.bank"
    crs_gen.write_bank(path, bank)
    loaded = crs_gen.read_bank(path)
    assert loaded["nodes"] == bank["nodes"] and loaded["roots"] == bank["roots"]
    assert (loaded["trees"], loaded["classes"], loaded["id"]) == (64, 8, bank["id"])

    def depth(node):
        word = bank["nodes"][node]
        if (word >> 55) & 1:
            return 1
        return 1 + max(depth((word >> 13) & 0x1FFF), depth(word & 0x1FFF))

    assert max(depth(root) for root in bank["roots"]) <= 8


def test_classify_rules(context):
    leaf = lambda cls, score: (1 << 55) | (cls << 52) | (score & 0xFFFF)  # noqa: E731
    bank = {"roots": [0, 3], "nodes": {0: (5 << 49) | ((-3 & 0xFFFF) << 33) | (1 << 13) | 2,
                                        1: leaf(1, 100), 2: leaf(2, -7), 3: leaf(0, 100)}}
    features = np.zeros(64)
    features[5] = -4
    assert crs_float.classify(bank, features, 2, 3)[:2] == (0, 0), "tie goes to the lower class"
    features[5] = -3
    assert crs_float.classify(bank, features, 2, 3)[:2] == (0, 100)
    assert crs_float.classify(bank, features, 0, 3)[0] == 15


def test_workers_write_the_same_shards(context):
    import subprocess
    scratch = Path(context["scratch"])
    common = [sys.executable, str(ROOT / "dv/gen/crs_gen.py"), "--events", "6", "--shard-events", "2", "--seed", "4",
              "--lead-in", "600", "--spacing", "700", "--trees", "4"]
    subprocess.run(common + ["--out", str(scratch / "one"), "--name", "w"], check=True, capture_output=True)
    for worker in range(2):
        subprocess.run(common + ["--out", str(scratch / "two"), "--name", "w", "--workers", "2", "--worker",
                                 str(worker)], check=True, capture_output=True)
    names = sorted(path.name for path in (scratch / "one").iterdir())
    assert names == sorted(path.name for path in (scratch / "two").iterdir()), "workers wrote other files"
    assert len(names) == 8, names
    for name in names:
        assert (scratch / "one" / name).read_bytes() == (scratch / "two" / name).read_bytes(), f"{name} differs"


def test_shard_spacing(context):
    """Each shard takes its own spacing from --shard-spacing, and the event table gives the onsets."""
    import csv
    import subprocess
    scratch = Path(context["scratch"]) / "spaced"
    subprocess.run([sys.executable, str(ROOT / "dv/gen/crs_gen.py"), "--events", "6", "--shard-events", "3", "--seed",
                    "6", "--lead-in", "500", "--shard-spacing", "700,1300", "--trees", "4", "--out", str(scratch),
                    "--name", "s"], check=True, capture_output=True)
    for shard, spacing in ((0, 700), (1, 1300)):
        with open(scratch / f"s_{shard:03d}.csv") as table:
            onsets = [int(row["onset_frame"]) for row in csv.DictReader(table)]
        assert onsets == [500 + spacing * i for i in range(3)], f"shard {shard} onsets {onsets}"
        frames = sum(1 for _ in crs_gen.read_stream(scratch / f"s_{shard:03d}.adc")) // 16
        assert frames == 500 + 3 * spacing, f"shard {shard} has {frames} frames"


def test_silent_channels_and_energy_check(context):
    """Silent channels stay at code 0, and the energy check passes float entries and flags a wrong one."""
    import subprocess
    scratch = Path(context["scratch"])
    subprocess.run([sys.executable, str(ROOT / "dv/gen/crs_gen.py"), "--events", "1", "--seed", "5", "--out",
                    str(scratch), "--name", "quiet", "--lead-in", "300", "--spacing", "600", "--noise-lsb", "0",
                    "--reference-lsb", "3", "--snr-min", "40", "--snr-max", "40", "--mix", "impact=1", "--dc-lsb",
                    "0", "--silent", "0xFF00"], check=True, capture_output=True)
    codes = np.array([code for _, _, code in crs_gen.read_stream(scratch / "quiet_000.adc")]).reshape(-1, 16)
    assert not codes[:, 8:].any(), "a silent channel carries a nonzero code"
    assert np.abs(codes[:, :8]).max() >= 0.5 * 3.0 * 10.0 ** 2, "the impact is far below its reference level"

    window = codes[250:506]
    energy = crs_float.band_energies(window)
    entries = [int(np.rint(256.0 * (np.log2(e) - np.log2(energy.sum())))) for e in energy]
    entries.append(int(np.rint(256.0 * np.log2(energy.sum()))))
    results = []
    for shift in (0, 6):
        dump = scratch / f"records{shift}.txt"
        lines = ["stream quiet 256 1", "record 1 256 " + " ".join(str(e + (shift if i == 2 else 0))
                                                               for i, e in enumerate(entries))]
        lines += [" ".join(str(v) for v in row) for row in window]
        dump.write_text("\n".join(lines) + "\n")
        results.append(subprocess.run([sys.executable, str(ROOT / "dv/gen/crs_energy_check.py"), str(dump)],
                                      capture_output=True, text=True).returncode)
    assert results == [0, 1], f"energy check returned {results} for exact and off-by-6/256 entries"


def test_model_agreement(context):
    """Generator, model run and float pipeline end to end on a short stream."""
    import subprocess
    scratch = Path(context["scratch"])
    runner = context["runner"]
    subprocess.run([sys.executable, str(ROOT / "dv/gen/crs_gen.py"), "--events", "12", "--seed", "9",
                    "--out", str(scratch), "--name", "agree", "--trees", "16"], check=True, capture_output=True)
    dump = scratch / "agree.evt"
    result = subprocess.run([str(runner), "--energies", "--bank0", str(scratch / "agree_bank0.bank"),
                             "--bank1", str(scratch / "agree_bank1.bank"), "--set", "w=1024,p=256,holdoff=1024",
                             "--dump", str(dump), str(scratch / "agree_000.adc")],
                            check=True, capture_output=True, text=True)
    triggers = int(result.stdout.split("triggers ")[1].split()[0])
    events = list(crs_float.read_events(dump))
    times = [int(event["desc"][1]) & 0xFFFFFFFFFFFF for event in events]
    import csv
    with open(scratch / "agree_000.csv") as table:
        for row in csv.DictReader(table):
            # the first frame of the stream has time 1
            onset = int(row["onset_frame"]) + 1
            if row["snr_db"] == "" or float(row["snr_db"]) >= 26.0:
                assert any(onset <= t <= onset + 2500 for t in times), \
                    f"event {row['event']} ({row['kind']}) at frame {onset} has no trigger"
    banks = [crs_gen.read_bank(scratch / f"agree_bank{b}.bank") for b in (0, 1)]
    count = agree = 0
    for event in crs_float.read_events(dump):
        model_class, model_features, _ = crs_float.descriptor_fields(event["desc"])
        bank = banks[event["bank"]]
        features = crs_float.features_float(event["window"], event["thresholds"], True)
        assert np.array_equal(np.rint(features[:56]), model_features[:56]), "time-domain features differ"
        assert np.all(np.abs(features[56:63] - model_features[56:63]) <= 2.0), "log2 features off by over 1/128"
        count += 1
        agree += crs_float.classify(bank, features, bank["trees"], bank["classes"])[0] == model_class
    assert count == triggers and agree >= count - 1, f"{agree} of {count} classes agree"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build/model/test"))
    args = parser.parse_args()
    build = Path(args.build)

    import subprocess
    build.mkdir(parents=True, exist_ok=True)
    runner = build / "crs_run"
    subprocess.run(["gcc", "-std=c99", "-O2", "-o", str(runner)]
                   + [str(ROOT / "dv/model" / name) for name in ("crs_run.c", "crs_model.c", "crs_dsp.c",
                                                                 "crs_stream.c")] + ["-lm"], check=True)
    tests = [(name, function) for name, function in globals().items() if name.startswith("test_")]
    passed = failed = 0
    with tempfile.TemporaryDirectory() as scratch:
        context = {"fixed": crs_float.FixedModel(crs_float.build_library(ROOT, build)), "scratch": scratch,
                   "runner": runner}
        for name, function in tests:
            try:
                function(context)
                print(f"PASS {name}")
                passed += 1
            except Exception:
                print(f"FAIL {name}")
                traceback.print_exc(limit=2, file=sys.stdout)
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
