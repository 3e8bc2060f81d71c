#!/usr/bin/env python3
"""Log2 energy entries of published records against the float64 9/7 by direct convolution.

Input, text written by the top-level testbench:

    stream <scene> <w> <first event number>
    record <event> <w> <entries 56 to 62 as signed Q8.8>
    <w lines of 16 window samples from the reference model>

Exit status 0 when every entry is within the limit, 1 when one is not, 2 when
the file holds no record or does not parse.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import crs_float  # noqa: E402

ENTRY_NAMES = [f"{band}/total" for band in crs_float.BANDS] + ["total"]


def read_dump(path):
    streams = []
    records = []
    lines = Path(path).read_text().splitlines()
    at = 0
    while at < len(lines):
        words = lines[at].split()
        at += 1
        if not words:
            continue
        if words[0] == "stream" and len(words) == 4:
            streams.append((int(words[3]), words[1], int(words[2])))
        elif words[0] == "record" and len(words) == 10:
            event, w = int(words[1]), int(words[2])
            entries = np.array([int(word) for word in words[3:]], dtype=np.float64)
            window = np.array([[int(word) for word in line.split()] for line in lines[at:at + w]])
            if window.shape != (w, crs_float.CHANNELS):
                raise ValueError(f"{path}: record of event {event} has a window of shape {window.shape}")
            at += w
            records.append({"event": event, "w": w, "entries": entries, "window": window})
        else:
            raise ValueError(f"{path}:{at}: unparsed line: {lines[at - 1][:80]}")
    return streams, records


def scene_of(streams, event):
    scene = "none"
    for first, name, w in sorted(streams):
        if first <= event:
            scene = f"{name} W={w}"
    return scene


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump")
    parser.add_argument("--limit", type=float, default=1.0 / 64.0, help="largest error in log2 units")
    parser.add_argument("--show", type=int, default=20, help="entries over the limit printed at most")
    args = parser.parse_args()

    try:
        streams, records = read_dump(args.dump)
    except (OSError, ValueError) as error:
        print(f"energy check: {error}")
        return 2
    if not records:
        print(f"energy check: {args.dump} holds no record")
        return 2

    worst = {}
    over = 0
    zero_bands = 0
    compared = 0
    for record in records:
        energy = crs_float.band_energies(record["window"])
        total = energy.sum()
        reference = np.append(np.log2(np.where(energy > 0, energy, 1.0)) - np.log2(total), np.log2(total))
        seen = record["entries"] / 256.0
        scene = scene_of(streams, record["event"])
        for entry in range(7):
            # L(0) = 0 makes a silent band's ratio -L(E_total), which no float value matches, so the
            # float band only has to be below 0.1 LSB in every coefficient
            if entry < 6 and record["entries"][entry] == -record["entries"][6]:
                zero_bands += 1
                coefficients = record["w"] >> min(entry + 1, crs_float.LEVELS)
                if energy[entry] > 256.0 * 0.01 * coefficients * crs_float.CHANNELS:
                    over += 1
                    print(f"energy check: event {record['event']} ({scene}) entry {56 + entry} shows a silent band, "
                          f"float64 energy {energy[entry] / 256.0:.3f} LSB squared")
                continue
            error = abs(seen[entry] - reference[entry])
            compared += 1
            key = (scene, "ratio" if entry < 6 else "total")
            if error > worst.get(key, (-1.0,))[0]:
                worst[key] = (error, record["event"], 56 + entry)
            if error > args.limit:
                over += 1
                if over <= args.show:
                    print(f"energy check: event {record['event']} ({scene}) entry {56 + entry} "
                          f"({ENTRY_NAMES[entry]}): {seen[entry]:.5f}, float64 {reference[entry]:.5f}, "
                          f"off by {error:.5f}")

    for (scene, kind), (error, event, entry) in sorted(worst.items()):
        print(f"energy check: {scene}: worst {kind} error {error:.5f} (event {event}, entry {entry})")
    overall = max(worst.values())
    print(f"energy check: log2 worst error {overall[0]:.5f} (event {overall[1]}, entry {overall[2]}) against "
          f"float64 convolution over {compared} entries of {len(records)} records, {zero_bands} silent bands "
          f"not compared, {over} over {args.limit:.5f}")
    return 1 if over else 0


if __name__ == "__main__":
    sys.exit(main())
