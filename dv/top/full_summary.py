#!/usr/bin/env python3
import re
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "gen"))
import crs_float  # noqa: E402
import crs_gen  # noqa: E402

LATENCY_LIMIT = 80000
AGREEMENT_TARGET = 99.5
RESULT_RE = re.compile(r"^RESULT tb_top (PASS|FAIL)")


def read_log(path):
    records = {}
    latencies = []
    triggers = None
    ended = False
    for line in path.read_text().splitlines():
        words = line.split()
        if words[0] == "record":
            index, event, timestamp, klass, margin, flags, errors = words[1:]
            records[int(event)] = {"index": int(index), "timestamp": int(timestamp), "class": int(klass),
                                   "margin": int(margin), "flags": int(flags, 16), "errors": int(errors)}
        elif words[0] == "latency":
            latencies.append(int(words[2]))
        elif words[0] == "triggers":
            triggers = int(words[1])
        elif words[0] == "end":
            ended = True
    return records, latencies, triggers, ended


def main():
    out, shards, events, seed, started = Path(sys.argv[1]), int(sys.argv[2]), int(sys.argv[3]), sys.argv[4], \
        int(sys.argv[5])
    banks = [crs_gen.read_bank(out / f"events_bank{b}.bank") for b in (0, 1)]
    triggers = records = exact = compared = agree = agree_release = 0
    uncompared = []
    latencies = []
    disagreements = []
    problems = []

    for shard in range(shards):
        stem = out / f"events_{shard:03d}"
        label = f"shard {shard:03d}"
        try:
            sim = stem.with_suffix(".sim").read_text()
            log, shard_latencies, shard_triggers, ended = read_log(stem.with_suffix(".records"))
            dump = {int(event["desc"][1]) & 0xFFFFFFFFFFFF: event
                    for event in crs_float.read_events(stem.with_suffix(".evt"))}
        except (OSError, ValueError, IndexError) as error:
            problems.append(f"{label}: {error}")
            continue
        verdicts = [match.group(1) for match in map(RESULT_RE.match, sim.splitlines()) if match]
        if verdicts != ["PASS"]:
            first_error = next((line for line in sim.splitlines() if "%Error" in line or "%Fatal" in line), "")
            problems.append(f"{label}: testbench result {verdicts or 'missing'} {first_error[:160]}")
        if not ended or shard_triggers is None:
            problems.append(f"{label}: record log not closed, the testbench stopped early")
        triggers += shard_triggers or 0
        records += len(log)
        latencies += shard_latencies
        bank_index = int(stem.with_suffix(".config").read_text().split()[5])
        bank = banks[bank_index]
        trees = bank.get("trees", 0)
        classes = bank.get("classes", 2)

        for event_number, record in sorted(log.items()):
            exact += record["errors"] == 0
            # the windows come from the model run alone, whose slot releases assume an idle memory, so its
            # trigger list can part from the testbench's; an event is compared only where both agree on the
            # first-hit time, the class and the margin
            event = dump.get(record["timestamp"])
            word3 = int(event["desc"][3]) if event is not None else 0
            if event is None or (word3 >> 16) & 15 != record["class"] or (word3 >> 24) & 0xFFFFFF != record["margin"]:
                uncompared.append(f"{label} event {event_number} (time {record['timestamp']})")
                continue
            features = crs_float.features_float(event["window"], event["thresholds"], True)
            float_class, margin, _ = crs_float.classify(bank, features, trees, classes)
            release = features.copy()
            release[56:63] = 0
            release_class = crs_float.classify(bank, release, trees, classes)[0]
            compared += 1
            agree += float_class == record["class"]
            agree_release += release_class == record["class"]
            if float_class != record["class"]:
                disagreements.append(f"{label} event {event_number} (time {record['timestamp']}): RTL class "
                                     f"{record['class']} margin {record['margin']} flags {record['flags']:04x}, "
                                     f"float class {float_class} margin {margin}, float with entries 56 to 62 "
                                     f"at 0 gives {release_class}")

    share = 100.0 * agree / compared if compared else 0.0
    share_release = 100.0 * agree_release / compared if compared else 0.0
    print(f"Courser-IEC full run of the RTL (tb_top, test stream), seed {seed}, {shards} shards of up to 25 events")
    print(f"events generated      {events}")
    print(f"triggers              {triggers}")
    print(f"records               {records}")
    print(f"bit-exact with model  {exact} of {records}")
    print(f"class agreement       {agree} of {compared} records, {share:.2f}% (target {AGREEMENT_TARGET}%), "
          f"float64 pipeline with its 9/7 energy features")
    print(f"                      {agree_release} of {compared}, {share_release:.2f}% with entries 56 to 62 "
          f"read as 0 on the float side, as the release's RTL reads them")
    for line in disagreements:
        print(f"  disagreement: {line}")
    if latencies:
        print(f"decision latency      worst {max(latencies)}, mean {np.mean(latencies):.0f} cycles over "
              f"{len(latencies)} records (limit {LATENCY_LIMIT})")
    else:
        print("decision latency      no record measured")
    print(f"not compared          {len(uncompared)} records with no matching event in the model-alone run")
    for line in uncompared:
        print(f"  not compared: {line}")
    for line in problems:
        print(f"  problem: {line}")
    print(f"wall time             {time.time() - started:.0f} s")

    failed = list(problems)
    if not compared:
        failed.append("no record was compared")
    if uncompared:
        failed.append(f"{len(uncompared)} records left out of the class comparison")
    if exact != records:
        failed.append(f"{records - exact} records differ from the model")
    if share < AGREEMENT_TARGET:
        failed.append(f"class agreement {share:.2f}% below {AGREEMENT_TARGET}%")
    if not latencies or max(latencies) > LATENCY_LIMIT:
        failed.append("decision latency above the limit or not measured")
    print("RESULT full_rtl " + ("FAIL" if failed else "PASS") + f" ({len(failed)} failed checks)")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
