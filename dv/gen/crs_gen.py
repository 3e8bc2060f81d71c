#!/usr/bin/env python3
"""Stimulus for Courser-IEC: ADC streams of plate events and random tree banks.

ADC stream file (.adc, or gzip-compressed .adc.gz), little-endian. An 8-byte magic b"CRSADC1\\n", then
records, each opened by a 16-bit header whose bits 15:13 give the kind and
bits 12:0 a count n (1 to 8191):

    kind 1  n frames follow, 16 * n signed 16-bit codes, channels 0 to 15,
            one word per cycle with s_adc_valid high
    kind 2  n cycles with s_adc_valid low
    kind 3  n single words follow, each a 16-bit channel tag and a signed
            16-bit code, one per cycle (lost words, wrong tags)
    header 0 ends the stream

Tree bank file (.bank), text, one item per line, '#' starts a comment:

    bank <b> id <software id> trees <count> classes <count>
    root <tree> <node>
    node <index> <56-bit word in hexadecimal>
    end
"""

import argparse
import csv
import gzip
import struct
from pathlib import Path

import numpy as np

import crs_plate

MAGIC = b"CRSADC1\n"
KIND_FRAMES = 1
KIND_IDLE = 2
KIND_WORDS = 3
MAX_COUNT = 8191

EVENT_KINDS = ("impact", "clipped", "thermal", "emi", "noise")
DEFAULT_MIX = {"impact": 0.55, "clipped": 0.1, "thermal": 0.15, "emi": 0.1, "noise": 0.1}


class StreamWriter:
    def __init__(self, path):
        self.file = gzip.open(path, "wb", compresslevel=6) if str(path).endswith(".gz") else open(path, "wb")
        self.file.write(MAGIC)
        self.cycles = 0
        self.frames = 0

    def frames_block(self, codes):
        """codes is (frames, 16) int16."""
        codes = np.ascontiguousarray(codes, dtype="<i2")
        for start in range(0, codes.shape[0], MAX_COUNT):
            chunk = codes[start:start + MAX_COUNT]
            self.file.write(struct.pack("<H", (KIND_FRAMES << 13) | chunk.shape[0]))
            self.file.write(chunk.tobytes())
            self.cycles += 16 * chunk.shape[0]
            self.frames += chunk.shape[0]

    def idle(self, cycles):
        while cycles > 0:
            count = min(cycles, MAX_COUNT)
            self.file.write(struct.pack("<H", (KIND_IDLE << 13) | count))
            self.cycles += count
            cycles -= count

    def words(self, tagged):
        """tagged is a list of (channel, code)."""
        for start in range(0, len(tagged), MAX_COUNT):
            chunk = tagged[start:start + MAX_COUNT]
            self.file.write(struct.pack("<H", (KIND_WORDS << 13) | len(chunk)))
            for channel, code in chunk:
                self.file.write(struct.pack("<Hh", channel & 15, int(code)))
            self.cycles += len(chunk)

    def close(self):
        self.file.write(struct.pack("<H", 0))
        self.file.close()


def read_stream(path):
    """Yields (valid, channel, code) per cycle, for checks and tools."""
    data = gzip.open(path).read() if str(path).endswith(".gz") else Path(path).read_bytes()
    if data[:8] != MAGIC:
        raise ValueError(f"{path}: not an ADC stream")
    at = 8
    while True:
        (header,) = struct.unpack_from("<H", data, at)
        at += 2
        kind, count = header >> 13, header & MAX_COUNT
        if header == 0:
            return
        if kind == KIND_FRAMES:
            codes = np.frombuffer(data, dtype="<i2", count=16 * count, offset=at)
            at += 32 * count
            for index, code in enumerate(codes):
                yield 1, index % 16, int(code)
        elif kind == KIND_IDLE:
            for _ in range(count):
                yield 0, 0, 0
        elif kind == KIND_WORDS:
            for _ in range(count):
                channel, code = struct.unpack_from("<Hh", data, at)
                at += 4
                yield 1, channel, code
        else:
            raise ValueError(f"{path}: bad record header {header:#06x} at byte {at - 2}")


# events

def event_signals(rng, kind, length, reference_rms, snr_db):
    """Returns the event's (16, length) signal in LSB and its description."""
    peak = reference_rms * 10.0 ** (snr_db / 20.0)
    info = {"kind": kind, "snr_db": round(snr_db, 2), "source_x": "", "source_y": ""}
    if kind in ("impact", "clipped"):
        source = crs_plate.random_source(rng)
        duration = rng.uniform(1.0e-6, 8.0e-6)
        waves, _ = crs_plate.impact_waves(rng, source, duration, rng.uniform(0.1, 0.3))
        if kind == "clipped":
            peak = rng.uniform(1.5, 6.0) * crs_plate.FULL_SCALE
            info["snr_db"] = ""
        signals = np.zeros((crs_plate.CHANNELS, length))
        span = min(length, waves.shape[1])
        signals[:, :span] = waves[:, :span]
        info["source_x"] = round(float(source[0]), 4)
        info["source_y"] = round(float(source[1]), 4)
    elif kind == "thermal":
        signals = crs_plate.thermal_snap(rng, length)
    elif kind == "emi":
        signals = crs_plate.emi_spike(rng, length)
    else:
        signals = crs_plate.noise_burst(rng, length)
    return peak * signals, info


def pick_kinds(rng, count, mix):
    names = list(mix)
    weights = np.array([mix[name] for name in names], dtype=float)
    return [names[i] for i in rng.choice(len(names), size=count, p=weights / weights.sum())]


def onsets(rng, count, spacing, rate, first):
    """Event onset frames, packed at a fixed spacing or Poisson at a rate."""
    if rate:
        gaps = rng.exponential(crs_plate.SAMPLE_RATE / rate, size=count)
        gaps = np.maximum(gaps, 1).astype(np.int64)
    else:
        gaps = np.full(count, spacing, dtype=np.int64)
    gaps[0] = first
    return np.cumsum(gaps)


def faulty_words(rng, frame_codes, tag_error_rate, gap_rate):
    """Cycle list of one frame with optional lost, duplicated or mis-tagged words and gaps."""
    words = [(c, frame_codes[c]) for c in range(crs_plate.CHANNELS)]
    if rng.random() < tag_error_rate:
        fault = rng.integers(0, 3)
        at = int(rng.integers(0, crs_plate.CHANNELS))
        if fault == 0:
            del words[at]
        elif fault == 1:
            words.insert(at, words[at])
        else:
            words[at] = (int(rng.integers(0, 16)), words[at][1])
    cycles = []
    for word in words:
        cycles.append(word)
        if rng.random() < gap_rate:
            cycles.append(("idle", int(rng.integers(1, 40))))
    return cycles


def silent_channels(mask):
    return [c for c in range(crs_plate.CHANNELS) if (mask >> c) & 1]


def write_frames(writer, rng, codes, tag_error_rate, gap_rate):
    if not tag_error_rate and not gap_rate:
        writer.frames_block(codes)
        return
    pending = []
    writer.frames += codes.shape[0]
    for frame in codes:
        for item in faulty_words(rng, frame, tag_error_rate, gap_rate):
            if item[0] == "idle":
                writer.words(pending)
                pending = []
                writer.idle(item[1])
            else:
                pending.append(item)
    writer.words(pending)


def generate_stream(path, events_path, rng, count, args, first_event=0):
    noise_rms = args.noise_lsb
    offsets = rng.uniform(-args.dc_lsb, args.dc_lsb, size=crs_plate.CHANNELS)
    kinds = pick_kinds(rng, count, args.mix)
    starts = onsets(rng, count, args.spacing, args.rate, args.lead_in) if count else np.zeros(0, np.int64)
    tail = args.spacing if not args.rate else int(crs_plate.SAMPLE_RATE / args.rate)
    total = int(starts[-1]) + tail if count else args.lead_in
    block = 4096
    active = []
    records = []
    upcoming = 0

    writer = StreamWriter(path)
    if args.idle_lead:
        writer.idle(args.idle_lead)
    for start in range(0, total, block):
        end = min(total, start + block)

        # events are drawn in onset order, so the draw does not depend on the block size
        while upcoming < count and starts[upcoming] < end:
            onset = int(starts[upcoming])
            snr_db = rng.uniform(args.snr_min, args.snr_max)
            length = min(block, total - onset)
            reference = noise_rms if args.reference_lsb is None else args.reference_lsb
            waves, info = event_signals(rng, kinds[upcoming], length, reference, snr_db)
            info.update({"event": first_event + upcoming, "stream": Path(path).name, "onset_frame": onset})
            records.append(info)
            active.append((onset, waves))
            upcoming += 1

        values = np.tile(offsets[:, None], (1, end - start))
        for onset, waves in active:
            low = max(start, onset)
            high = min(end, onset + waves.shape[1])
            if low < high:
                values[:, low - start:high - start] += waves[:, low - onset:high - onset]
        active = [(onset, waves) for onset, waves in active if onset + waves.shape[1] > end]
        values += noise_rms * rng.standard_normal(values.shape)
        codes = crs_plate.quantize(values)
        codes[silent_channels(args.silent)] = 0
        write_frames(writer, rng, codes.T, args.tag_error_rate, args.gap_rate)
    writer.close()

    with open(events_path, "w", newline="") as out:
        fields = ["event", "stream", "onset_frame", "kind", "snr_db", "source_x", "source_y"]
        table = csv.DictWriter(out, fieldnames=fields)
        table.writeheader()
        table.writerows(records)
    return writer.frames, writer.cycles


# tree banks

# value ranges of the feature vector entries, for thresholds that split real data
FEATURE_RANGES = (
    [(0, 8192)] * 16 + [(-1, 1024)] * 16 + [(-1, 15)] * 4 + [(0, 1024), (0, 16), (0, 2000), (-64, 512)]
    + [(0, 1024)] * 16 + [(-2048, 0)] * 6 + [(0, 8192), (0, 15)]
)


def random_bank(rng, bank, trees, classes, max_depth=8, score_range=2000, software_id=None):
    """Random ensemble; every tree stays within max_depth node reads."""
    nodes = {}
    roots = []
    next_node = int(rng.integers(0, 64))

    def grow(depth):
        nonlocal next_node
        index = next_node
        next_node += 1
        leaf = depth == max_depth or (depth > 1 and rng.random() < 0.25)
        if leaf:
            cls = int(rng.integers(0, classes))
            score = int(rng.integers(-score_range, score_range + 1))
            nodes[index] = (1 << 55) | (cls << 52) | (score & 0xFFFF)
            return index
        feature = int(rng.integers(0, 64))
        low, high = FEATURE_RANGES[feature]
        threshold = int(rng.integers(low, high + 1))
        nodes[index] = 0
        left = grow(depth + 1)
        right = grow(depth + 1)
        nodes[index] = (feature << 49) | ((threshold & 0xFFFF) << 33) | (left << 13) | right
        return index

    for _ in range(trees):
        roots.append(grow(1))
    if next_node > 8192:
        raise ValueError("ensemble does not fit 8,192 nodes")
    software_id = int(rng.integers(0, 65536)) if software_id is None else software_id
    return {"bank": bank, "id": software_id, "trees": trees, "classes": classes, "roots": roots, "nodes": nodes}


def write_bank(path, bank):
    with open(path, "w") as out:
        out.write(f"bank {bank['bank']} id {bank['id']} trees {bank['trees']} classes {bank['classes']}\n")
        for tree, node in enumerate(bank["roots"]):
            out.write(f"root {tree} {node}\n")
        for index in sorted(bank["nodes"]):
            out.write(f"node {index} {bank['nodes'][index]:014x}\n")
        out.write("end\n")


def read_bank(path):
    bank = {"roots": [], "nodes": {}}
    for line in Path(path).read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if words[0] == "bank":
            bank.update(bank=int(words[1]), id=int(words[3]), trees=int(words[5]), classes=int(words[7]))
        elif words[0] == "root":
            bank["roots"].append(int(words[2]))
        elif words[0] == "node":
            bank["nodes"][int(words[1])] = int(words[2], 16)
    return bank


def parse_mix(text):
    mix = {}
    for item in text.split(","):
        name, weight = item.split("=")
        if name not in EVENT_KINDS:
            raise argparse.ArgumentTypeError(f"unknown event kind {name}")
        mix[name] = float(weight)
    return mix


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--events", type=int, default=20, help="events to generate")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build/gen", help="output folder")
    parser.add_argument("--name", default="events", help="file name stem")
    parser.add_argument("--shard-events", type=int, default=500, help="events per stream file")
    parser.add_argument("--mix", type=parse_mix, default=DEFAULT_MIX, help="kind=weight,...")
    parser.add_argument("--snr-min", type=float, default=6.0, help="lowest peak SNR in dB")
    parser.add_argument("--snr-max", type=float, default=46.0, help="highest peak SNR in dB")
    parser.add_argument("--noise-lsb", type=float, default=3.0, help="noise RMS in LSB")
    parser.add_argument("--reference-lsb", type=float, help="RMS that the SNR refers to, the noise RMS by default")
    parser.add_argument("--silent", type=lambda text: int(text, 0), default=0,
                        help="mask of channels held at code 0 throughout")
    parser.add_argument("--dc-lsb", type=float, default=20.0, help="largest channel offset in LSB")
    parser.add_argument("--spacing", type=int, default=4096, help="frames between onsets when packed")
    parser.add_argument("--shard-spacing", type=lambda text: [int(word) for word in text.split(",")],
                        help="frames between onsets per shard, comma-separated, in place of --spacing")
    parser.add_argument("--rate", type=float, default=0.0, help="Poisson events per second instead")
    parser.add_argument("--lead-in", type=int, default=16384,
                        help="frames before the first onset, for the offset and noise floor to settle")
    parser.add_argument("--idle-lead", type=int, default=0, help="idle cycles before the first frame")
    parser.add_argument("--tag-error-rate", type=float, default=0.0, help="faulty frames per frame")
    parser.add_argument("--gap-rate", type=float, default=0.0, help="idle gaps per word")
    parser.add_argument("--gzip", action="store_true", help="write .adc.gz streams")
    parser.add_argument("--trees", type=int, default=32, help="trees per bank")
    parser.add_argument("--classes", type=int, default=5, help="classes per bank")
    parser.add_argument("--workers", type=int, default=1, help="processes sharing the shards")
    parser.add_argument("--worker", type=int, default=0,
                        help="this process writes the shards s with s %% workers == worker, worker 0 the banks")
    args = parser.parse_args()
    if not 0 <= args.worker < args.workers:
        parser.error("--worker must be below --workers")
    if args.shard_spacing and len(args.shard_spacing) < -(-args.events // args.shard_events):
        parser.error("--shard-spacing needs one spacing per shard")

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    # every worker draws the banks so that the shards see the same generator state
    for bank in (0, 1):
        drawn = random_bank(rng, bank, args.trees, args.classes)
        if args.worker == 0:
            write_bank(out / f"{args.name}_bank{bank}.bank", drawn)

    shards = max(1, -(-args.events // args.shard_events))
    for shard in range(args.worker, shards, args.workers):
        count = min(args.shard_events, args.events - shard * args.shard_events)
        stem = out / f"{args.name}_{shard:03d}"
        shard_rng = np.random.default_rng([args.seed, shard])
        stream = Path(f"{stem}.adc.gz" if args.gzip else f"{stem}.adc")
        shard_args = argparse.Namespace(**vars(args))
        if args.shard_spacing:
            shard_args.spacing = args.shard_spacing[shard]
        frames, cycles = generate_stream(stream, Path(f"{stem}.csv"), shard_rng, count, shard_args,
                                         first_event=shard * args.shard_events)
        print(f"{stream}: {count} events, {frames} frames, {cycles} cycles")


if __name__ == "__main__":
    main()
