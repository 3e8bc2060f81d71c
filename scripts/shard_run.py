#!/usr/bin/env python3
import argparse
import json
import math
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import run_tests

ROOT = run_tests.ROOT
TOPS = {"full": "tb_stream", "traffic": "tb_dual", "upsets": "tb_top", "reconfig": "tb_top"}
FILES = {"full": "dv/top/stream/files.f", "traffic": "dv/top/dual/files.f", "upsets": "dv/top/files.f",
         "reconfig": "dv/top/files.f"}
# tb_top holds one coroutine too large for gcc above -O1; tb_dual at -O2 has not been built to the end
FAST = {"full": "-O2", "traffic": "-O1", "upsets": "-O1", "reconfig": "-O1"}
SCALE_RE = re.compile(r"^SCALE (\w+) (-?\d+)$")
COUNTS_RE = re.compile(r"^instance (\d): impacts injected (\d+), triggers (\d+), retriggers (\d+), records (\d+), "
                       r"drops (\d+) \(DROP_SLOT (\d+), DROP_DESC (\d+), DROP_DESC_ERR (\d+)\), truncated (\d+)$")
EDGES_RE = re.compile(r"^instance (\d): drop interrupts (\d+), DROP_DESC releases told to the model (\d+)$")
STALL_RE = re.compile(r"^stall: consumers held for (\d+) cycles, both rings of both instances full$")
FINISH_RE = re.compile(r"\$finish at ([\d.]+)(ps|ns|us|ms|s); walltime ([\d.]+) s")
CPU_RE = re.compile(r"Verilator: cpu ([\d.]+) s")
UNITS = {"ps": 1e-12, "ns": 1e-9, "us": 1e-6, "ms": 1e-3, "s": 1.0}
CLOCK_PERIOD = 15.625e-9
ORDER_RE = re.compile(r"has event \d+ after event \d+|before the previous record's")
FIELDS = ("impacts", "triggers", "retriggers", "records", "drops", "drop_slot", "drop_desc", "drop_desc_err",
          "truncated")
SHARD_EVENTS = 50
HOLDOFF = 1024
LATENCY_LIMIT = 80000
AGREEMENT_TARGET = 99.5
DROP_TARGET = 0.01
DEFAULT_TIMEOUT = 14400.0


# shard lists, rebuilt from the arguments alone so that --summary reads a run in progress

def full_shards(args, out):
    shards = []
    for shard in range(-(-args.events // SHARD_EVENTS)):
        # 23 and 57 are coprime, so 57 shards reach every W
        w = 256 + 32 * ((shard * 23) % 57)
        p = min(max(w // 4, 128), 1024)
        stem = out / f"events_{shard:03d}"
        # the next onset comes after the previous trigger's window and hold-off
        shards.append({"name": stem.name, "log": f"{stem.name}.sim", "seed": shard + 1, "group": "full",
                       "bank": shard % 2, "spacing": w + HOLDOFF,
                       "plusargs": ["+test=stream", f"+adc={stem}.adc", f"+bank0={out}/events_bank0.bank",
                                    f"+bank1={out}/events_bank1.bank", f"+w={w}", f"+p={p}", f"+holdoff={HOLDOFF}",
                                    f"+bank={shard % 2}", f"+record_log={stem}.records", f"+event_log={stem}.evt",
                                    "+verilator+error+limit+1000"]})
    return shards


def traffic_shards(args, out):
    groups = (("seeds", "seed", args.seeds, args.events, args.desc_log2, 200, []),
              ("slow seeds", "slow_seed", args.slow_seeds, args.slow_events or args.events, args.slow_desc_log2,
               args.slow_poll, []),
              ("stall seeds", "stall_seed", args.stall_seeds, args.events, args.stall_desc_log2, 200,
               [f"+stall={args.stall_after}"]))
    shards = []
    for group, prefix, seeds, events, desc_log2, poll, extra in groups:
        for seed in map(int, seeds.split()):
            shards.append({"name": f"{prefix}_{seed}", "log": f"{prefix}_{seed}.log", "seed": seed, "group": group,
                           "events": events,
                           "plusargs": ["+test=sustained", f"+events={events}", "+rate=600", "+w=2048", "+p=512",
                                        "+holdoff=1024", f"+pages={args.pages}", f"+desc_log2={desc_log2}",
                                        f"+poll={poll}", *extra, "+verilator+error+limit+100"]})
    return shards


def scale_shards(args, out):
    return [{"name": f"seed_{seed}", "log": f"seed_{seed}.log", "seed": seed, "group": args.mode,
             "plusargs": [f"+test={args.mode}_scale", f"+events={args.events}", "+verilator+error+limit+100"]}
            for seed in map(int, args.seeds.split())]


# per-shard checks, each returning its problems and adding to the totals

def check_full(shard, text, out, totals):
    sys.path.insert(0, str(ROOT / "dv" / "gen"))
    import crs_float
    import crs_gen
    if "banks" not in totals:
        totals["banks"] = [crs_gen.read_bank(out / f"events_bank{bank}.bank") for bank in (0, 1)]
    stem = out / shard["name"]
    problems = []
    records = {}
    latencies = []
    ended = False
    triggers = None
    for line in stem.with_suffix(".records").read_text().splitlines():
        words = line.split()
        try:
            if words[0] == "record" and len(words) == 8:
                index, event, timestamp, klass, margin = map(int, words[1:6])
                records[event] = {"index": index, "timestamp": timestamp, "class": klass, "margin": margin,
                                  "flags": int(words[6], 16), "errors": int(words[7])}
            elif words[0] == "latency" and len(words) == 3:
                latencies.append((int(words[2]), int(words[1])))
            elif words[0] == "triggers" and len(words) == 2:
                triggers = int(words[1])
            elif words[0] == "end" and len(words) == 2:
                ended = True
            else:
                raise ValueError
        except (ValueError, IndexError):
            problems.append(f"unparsed record log line: {line[:80]}")
    if not ended or triggers is None:
        problems.append("record log not closed, the testbench stopped early")
    totals["triggers"] = totals.get("triggers", 0) + (triggers or 0)
    totals["records"] = totals.get("records", 0) + len(records)
    totals["exact"] = totals.get("exact", 0) + sum(record["errors"] == 0 for record in records.values())
    by_index = {record["index"]: event for event, record in records.items()}
    for latency, index in latencies:
        totals.setdefault("latencies", []).append((latency, f"{shard['name']} event {by_index.get(index, '?')}"))

    bank = totals["banks"][shard["bank"]]
    trees, classes = bank.get("trees", 0), bank.get("classes", 2)
    # the testbench writes its own model's event of every record it checked, keyed by the model's trigger index
    dump = {event["index"]: event for event in crs_float.read_events(stem.with_suffix(".evt"))}
    for number, record in sorted(records.items()):
        label = f"{shard['name']} event {number} (time {record['timestamp']})"
        event = dump.get(record["index"])
        if event is None or event["event"] != number:
            problems.append(f"{label} has no event in the testbench's event dump, so it is not compared")
            continue
        features = crs_float.features_float(event["window"], event["thresholds"], True)
        float_class, margin, _ = crs_float.classify(bank, features, trees, classes)
        totals["compared"] = totals.get("compared", 0) + 1
        totals["agree"] = totals.get("agree", 0) + (float_class == record["class"])
        if float_class != record["class"]:
            totals.setdefault("disagreements", []).append(
                f"{label}: RTL class {record['class']} margin {record['margin']} flags {record['flags']:04x}, "
                f"float64 class {float_class} margin {margin}")
    return problems


def final_full(args, totals):
    records, compared, agree = totals.get("records", 0), totals.get("compared", 0), totals.get("agree", 0)
    share = 100.0 * agree / compared if compared else 0.0
    latencies = totals.get("latencies", [])
    worst = max(latencies) if latencies else None
    lines = [f"triggers {totals.get('triggers', 0)}, records {records}, "
             f"bit-exact with the model {totals.get('exact', 0)} of {records}",
             f"class agreement with the float64 pipeline {agree} of {compared}, {share:.2f}% "
             f"(target {AGREEMENT_TARGET}%)"]
    lines += [f"  disagreement: {line}" for line in totals.get("disagreements", [])]
    lines.append(f"decision latency worst {worst[0]} cycles ({worst[1]}) over {len(latencies)} records "
                 f"(limit {LATENCY_LIMIT})" if worst else "decision latency not measured")
    failed = []
    if totals.get("exact", 0) != records:
        failed.append(f"{records - totals.get('exact', 0)} records differ from the model")
    if not compared or share < AGREEMENT_TARGET:
        failed.append(f"class agreement {share:.2f}% below {AGREEMENT_TARGET}% or nothing compared")
    if not worst or worst[0] > LATENCY_LIMIT:
        failed.append("decision latency above the limit or not measured")
    return lines, failed


def check_traffic(shard, text, out, totals):
    lines = [line for line in text.splitlines() if line.startswith("instance ")]
    counts = [match for match in map(COUNTS_RE.match, lines) if match]
    edges = [match for match in map(EDGES_RE.match, lines) if match]
    problems = [f"unparsed line: {line[:80]}" for line in lines if not COUNTS_RE.match(line) and not EDGES_RE.match(line)]
    if len(counts) != 2 or len(edges) != 2:
        return problems + [f"{len(counts)} of 2 count lines, {len(edges)} of 2 interrupt lines"]
    group = totals.setdefault(shard["group"], {"shards": 0, "order": 0, "edges": 0, "releases": 0, "stalls": 0,
                                               "instances": [dict.fromkeys(FIELDS, 0) for _ in range(2)]})
    group["shards"] += 1
    group["order"] += len(ORDER_RE.findall(text))
    for match in edges:
        group["edges"] += int(match.group(2))
        group["releases"] += int(match.group(3))
    for match in counts:
        values = dict(zip(FIELDS, map(int, match.groups()[1:])))
        if values["triggers"] != values["records"] + values["drops"]:
            problems.append(f"instance {match.group(1)}: triggers {values['triggers']}, records "
                            f"{values['records']} + drops {values['drops']}")
        for field, value in values.items():
            group["instances"][int(match.group(1)) - 1][field] += value
    if shard["group"] == "stall seeds":
        stalls = [STALL_RE.match(line) for line in text.splitlines() if line.startswith("stall:")]
        if len(stalls) != 1 or not stalls[0]:
            problems.append("no single line reporting a stall that filled both rings of both instances")
        group["stalls"] += 1
    return problems


def upper_bound(k, n):
    # upper end of the two-sided 95 percent Clopper-Pearson interval, the p at which k or fewer has probability 0.025
    def cdf(p):
        return sum(math.exp(math.lgamma(n + 1) - math.lgamma(i + 1) - math.lgamma(n - i + 1) + i * math.log(p)
                            + (n - i) * math.log1p(-p)) for i in range(k + 1))
    if n == 0 or k >= n:
        return 1.0
    low, high = k / n, 1.0
    for _ in range(100):
        low, high = ((low + high) / 2, high) if cdf((low + high) / 2) > 0.025 else (low, (low + high) / 2)
    return high


def final_traffic(args, totals):
    lines, failed = [], [] if "seeds" in totals else ["no shard of SEEDS counted"]
    for name in ("seeds", "slow seeds", "stall seeds"):
        group = totals.get(name)
        if not group:
            continue
        both = {field: sum(instance[field] for instance in group["instances"]) for field in FIELDS}
        bound = upper_bound(both["drops"], both["triggers"])
        for number, instance in enumerate(group["instances"], 1):
            lines.append(f"{name}, instance {number}: " + ", ".join(f"{field} {instance[field]}" for field in FIELDS))
        lines.append(f"{name}: {group['shards']} shards, drops {both['drops']} of {both['triggers']} triggers "
                     f"({100.0 * both['drops'] / max(both['triggers'], 1):.2f} percent, upper end of the 95 percent "
                     f"Clopper-Pearson interval {100.0 * bound:.2f} percent), drop interrupts {group['edges']}, "
                     f"DROP_DESC releases told to the model {group['releases']}, order violations {group['order']}")
        if group["order"]:
            failed.append(f"{group['order']} records out of timestamp order on the {name}")
        if name == "seeds":
            if not bound < DROP_TARGET:
                failed.append("the upper end of the drop rate is not below 1 percent")
            short = [number for number, instance in enumerate(group["instances"], 1)
                     if instance["triggers"] < args.min_triggers]
            if short:
                failed.append(f"instance {' and '.join(map(str, short))} under {args.min_triggers} triggers")
        elif both["drop_desc"] == 0 or (name == "stall seeds" and both["truncated"] == 0):
            failed.append(f"the rings never filled on the {name} (DROP_DESC {both['drop_desc']}, "
                          f"TRUNCATED {both['truncated']})")
    return lines, failed


def check_scale(shard, text, out, totals):
    lines = [line for line in text.splitlines() if line.startswith("SCALE")]
    matches = [SCALE_RE.match(line) for line in lines]
    for match in filter(None, matches):
        key, value = match.group(1), int(match.group(2))
        sums = totals.setdefault("sums", {})
        # a maximum such as sweep_max_cycles carries _max inside its name as well as at its end
        is_max = key.endswith("_max") or "_max_" in key
        sums[key] = max(sums.get(key, value), value) if is_max else sums.get(key, 0) + value
    return [f"unparsed line: {line[:80]}" for line, match in zip(lines, matches) if not match] + \
        ([] if lines else ["no SCALE line"])


def final_scale(args, totals):
    return [f"{key} {value}" for key, value in sorted(totals.get("sums", {}).items())], []


CHECKS = {"full": (full_shards, check_full, final_full), "traffic": (traffic_shards, check_traffic, final_traffic),
          "upsets": (scale_shards, check_scale, final_scale), "reconfig": (scale_shards, check_scale, final_scale)}


def run(args, out, shards):
    top = TOPS[args.mode]
    for stale in [*out.glob("*.status"), *out.glob("*.records"), *out.glob("*.evt"),
                  *(out / shard["log"] for shard in shards)]:
        stale.unlink(missing_ok=True)
    binary, log = run_tests.verilate(FILES[args.mode], top, out / "obj", args.jobs, fast=FAST[args.mode])
    if binary is None:
        print(f"{args.mode}: testbench build failed, see {log}")
        return False
    if args.mode == "full":
        # shard s is drawn from (seed, s) alone, so a shorter run is a prefix of the full set
        spacing = ",".join(str(shard["spacing"]) for shard in shards)
        generators = [subprocess.Popen(
            [sys.executable, str(ROOT / "dv" / "gen" / "crs_gen.py"), "--events", str(args.events),
             "--shard-events", str(SHARD_EVENTS), "--shard-spacing", spacing, "--seed", str(args.seed),
             "--out", str(out), "--name", "events", "--trees", "64", "--classes", "8", "--workers", str(args.jobs),
             "--worker", str(worker)],
            stdout=(out / f"gen_{worker}.log").open("w"), stderr=subprocess.STDOUT) for worker in range(args.jobs)]
        if any(process.wait() for process in generators):
            print(f"full: stimulus generation failed, see {out}/gen_*.log")
            return False

    def one(shard):
        # about 16 s of wall time per impact pair on a loaded machine, doubled
        timeout = args.timeout or (600.0 + 35.0 * shard["events"] if "events" in shard else DEFAULT_TIMEOUT)
        status, detail, seconds = run_tests.run_test(
            {"top": top, "seed": shard["seed"], "plusargs": shard["plusargs"]}, binary, timeout, out / shard["log"])
        (out / f"{shard['name']}.status").write_text(json.dumps({"status": status, "detail": detail,
                                                                  "seconds": round(seconds)}) + "\n")
        print(f"{shard['name']}: {status} {detail}, {seconds:.0f} s", flush=True)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(one, shards))
    return True


def summarise(args, out, shards):
    _, check, final = CHECKS[args.mode]
    totals = {}
    failed = []
    finished = 0
    rates = []
    for shard in shards:
        name, log = shard["name"], out / shard["log"]
        text = log.read_text(errors="replace") if log.is_file() else ""
        status = out / f"{name}.status"
        if status.is_file():
            result = json.loads(status.read_text())
        elif len([line for line in text.splitlines() if run_tests.RESULT_RE.match(line)]) == 1:
            # a run of the scripts this one replaced, which kept no exit status
            passed, detail = run_tests.judge(text, TOPS[args.mode])
            result = {"status": "pass" if passed else "fail", "detail": f"{detail}, exit status not recorded"}
        else:
            continue
        finished += 1
        speed, cpu = FINISH_RE.search(text), CPU_RE.search(text)
        if speed and cpu:
            # the simulator reports the finish time to two or three digits, so the cycle count is rounded alike
            cycles = float(speed.group(1)) * UNITS[speed.group(2)] / CLOCK_PERIOD
            rates.append((cycles, float(speed.group(3)), float(cpu.group(1))))
        if result["status"] != "pass":
            failed.append(f"{name}: {result['status']} {result['detail']}")
        try:
            failed += [f"{name}: {problem}" for problem in check(shard, text, out, totals)]
        except (OSError, ValueError, IndexError, KeyError) as error:
            failed.append(f"{name}: {error}")
    lines, final_failed = final(args, totals)
    done = finished == len(shards)
    print(f"{args.mode}: {finished} of {len(shards)} shards finished in {out}")
    if not done:
        print(f"{args.mode}: NOT FINISHED, every figure below is partial and not final")
    if rates:
        cycles, wall, cpu = (sum(rate[k] for rate in rates) for k in range(3))
        print(f"{args.mode}: {cycles:.4g} design cycles, {cycles / cpu:.0f} per second of the simulator's CPU time "
              f"and {cycles / wall:.0f} per second of its wall time, summed over {len(rates)} shards")
    for line in lines:
        print(("partial, " if not done else "") + line)
    for line in failed:
        print(f"FAIL {line}")
    for line in final_failed:
        print(f"{'FAIL' if done else 'not met so far'} {line}")
    verdict = "NOT FINISHED" if not done else ("FAIL" if failed or final_failed else "PASS")
    print(f"RESULT {args.mode} {verdict} ({len(failed) + len(final_failed)} failed checks)")
    return verdict == "PASS"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mode", choices=sorted(TOPS), required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", help="build/<mode> by default")
    parser.add_argument("--events", type=int, help="full: events in all (20,000); traffic: impacts per instance "
                        "and seed (100); upsets and reconfig: events per shard (25)")
    parser.add_argument("--seed", type=int, default=1, help="full: stimulus seed")
    parser.add_argument("--seeds", default="1 2", help="traffic, upsets and reconfig: one shard per seed")
    parser.add_argument("--timeout", type=float, help="wall-clock limit per shard in s")
    parser.add_argument("--summary", action="store_true", help="summarise the shards in --out and run nothing")
    parser.add_argument("--pages", type=int, default=64, help="traffic: payload ring size in 4 KB pages")
    parser.add_argument("--desc-log2", type=int, default=8, help="traffic: log2 of the descriptor count")
    parser.add_argument("--min-triggers", type=int, default=2000, help="traffic: triggers per instance over the seeds")
    parser.add_argument("--slow-seeds", default="", help="traffic: seeds with a consumer polling every --slow-poll")
    parser.add_argument("--slow-events", type=int)
    parser.add_argument("--slow-poll", type=int, default=500000)
    parser.add_argument("--slow-desc-log2", type=int, default=2)
    parser.add_argument("--stall-seeds", default="", help="traffic: seeds whose consumers stop after impact "
                        "--stall-after until both rings of both instances are full")
    parser.add_argument("--stall-after", type=int, default=5)
    parser.add_argument("--stall-desc-log2", type=int, default=4)
    args = parser.parse_args()
    args.events = args.events or {"full": 20000, "traffic": 100}.get(args.mode, SHARD_EVENTS)
    out = ROOT / (args.out or f"build/{args.mode}")
    out.mkdir(parents=True, exist_ok=True)
    os.environ.update(OMP_NUM_THREADS="1", OPENBLAS_NUM_THREADS="1", MKL_NUM_THREADS="1")
    shards = CHECKS[args.mode][0](args, out)
    if not args.summary and not run(args, out, shards):
        return 1
    return 0 if summarise(args, out, shards) else 1


if __name__ == "__main__":
    sys.exit(main())
