#!/usr/bin/env python3
import argparse
import math
import re
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "scripts"))
import run_tests  # noqa: E402

COUNTS_RE = re.compile(r"^instance (\d): impacts injected (\d+), triggers (\d+), retriggers (\d+), records (\d+), "
                       r"drops (\d+) \(DROP_SLOT (\d+), DROP_DESC (\d+), DROP_DESC_ERR (\d+)\), "
                       r"truncated (\d+)$", re.M)
FIELDS = ("impacts", "triggers", "retriggers", "records", "drops", "drop_slot", "drop_desc", "drop_desc_err",
          "truncated")
EDGES_RE = re.compile(r"^instance (\d): drop interrupts (\d+), DROP_DESC releases told to the model (\d+)$", re.M)
ORDER_RE = re.compile(r"has event \d+ after event \d+|before the previous record's")
DEFAULT_POLL = 200
TARGET = 0.01


def binomial_cdf(k, n, p):
    if p <= 0.0:
        return 1.0
    if p >= 1.0:
        return 1.0 if k >= n else 0.0
    total = 0.0
    for i in range(k + 1):
        total += math.exp(math.lgamma(n + 1) - math.lgamma(i + 1) - math.lgamma(n - i + 1)
                          + i * math.log(p) + (n - i) * math.log1p(-p))
    return min(total, 1.0)


# upper end of the two-sided 95 percent Clopper-Pearson interval, the p at which k or fewer has probability 0.025
def upper_bound(k, n):
    if n == 0:
        return 1.0
    if k >= n:
        return 1.0
    low, high = k / n, 1.0
    for _ in range(100):
        middle = (low + high) / 2
        if binomial_cdf(k, n, middle) > 0.025:
            low = middle
        else:
            high = middle
    return high


def fraction(counts):
    return counts["drops"] / counts["triggers"] if counts["triggers"] else float("nan")


def line(name, counts):
    return (f"{name}: impacts {counts['impacts']}, triggers {counts['triggers']}, retriggers "
            f"{counts['retriggers']}, records {counts['records']}, drops {counts['drops']} (slot "
            f"{counts['drop_slot']}, descriptor {counts['drop_desc']}, descriptor error "
            f"{counts['drop_desc_err']}), truncated {counts['truncated']}, dropped "
            f"{100.0 * fraction(counts):.2f} percent")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--events", type=int, default=100, help="impacts per instance and seed")
    parser.add_argument("--seeds", default="1 2", help="seeds, separated by spaces")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/traffic")
    parser.add_argument("--timeout", type=float, help="wall-clock limit per seed in s")
    parser.add_argument("--pages", type=int, default=64, help="payload ring size in 4 KB pages")
    parser.add_argument("--desc-log2", type=int, default=8, help="log2 of the descriptor count")
    parser.add_argument("--slow-seeds", default="", help="seeds run with a held-back consumer and a small descriptor ring")
    parser.add_argument("--slow-events", type=int, help="impacts per instance and slow seed, --events when not given")
    parser.add_argument("--slow-poll", type=int, default=500000, help="cycles between the slow consumer's polls")
    parser.add_argument("--slow-desc-log2", type=int, default=2)
    args = parser.parse_args()
    seeds = [int(seed) for seed in args.seeds.split()]
    slow_seeds = [int(seed) for seed in args.slow_seeds.split()]
    slow_events = args.slow_events or args.events
    out = run_tests.ROOT / args.out

    binary, log = run_tests.verilate("dv/top/dual/files.f", "tb_dual", out / "obj", args.jobs)
    if binary is None:
        print(f"traffic: testbench build failed, see {log}")
        return 1

    def one(run):
        slow, seed = run
        events = slow_events if slow else args.events
        desc_log2 = args.slow_desc_log2 if slow else args.desc_log2
        poll = args.slow_poll if slow else DEFAULT_POLL
        # about 16 s of wall time per impact and instance pair at 600 events/s, doubled for a loaded machine
        timeout = args.timeout or 600.0 + 35.0 * events
        name = f"slow_seed_{seed}" if slow else f"seed_{seed}"
        test = {"top": "tb_dual", "seed": seed,
                "plusargs": ["+test=sustained", f"+events={events}", "+rate=600", "+w=2048", "+p=512",
                             "+holdoff=1024", f"+pages={args.pages}", f"+desc_log2={desc_log2}", f"+poll={poll}",
                             "+verilator+error+limit+100"]}
        status, detail, seconds = run_tests.run_test(test, binary, timeout, out / f"{name}.log")
        return slow, seed, name, status, detail, seconds

    totals = {slow: dict.fromkeys(FIELDS, 0) for slow in (False, True)}
    extra = {slow: {"edges": 0, "releases": 0, "order": 0, "counted": 0} for slow in (False, True)}
    failed = []
    print(f"traffic: payload ring of {args.pages} pages ({args.pages * 4} KB) on every run; {1 << args.desc_log2} "
          f"descriptors and a consumer polling every {DEFAULT_POLL} cycles on seeds {args.seeds}")
    if slow_seeds:
        print(f"traffic: {1 << args.slow_desc_log2} descriptors and a consumer polling every {args.slow_poll} cycles "
              f"on slow seeds {args.slow_seeds}, {slow_events} impacts per instance")
    runs = [(True, seed) for seed in slow_seeds] + [(False, seed) for seed in seeds]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for slow, seed, name, status, detail, seconds in pool.map(one, runs):
            text = (out / f"{name}.log").read_text(errors="replace")
            found = COUNTS_RE.findall(text)
            found_edges = EDGES_RE.findall(text)
            violations = len(ORDER_RE.findall(text))
            extra[slow]["order"] += violations
            if status != "pass":
                failed.append(name)
                print(f"{name}: {status.upper()} {detail}, {seconds:.0f} s, log {args.out}/{name}.log")
            if len(found) != 2 or len(found_edges) != 2:
                failed.append(name)
                print(f"{name}: {len(found)} of 2 count lines, {len(found_edges)} of 2 interrupt lines")
                continue

            # a seed that failed a check still counts its triggers and drops
            extra[slow]["counted"] += 1
            counts = dict.fromkeys(FIELDS, 0)
            for row in found:
                values = dict(zip(FIELDS, map(int, row[1:])))
                if values["triggers"] != values["records"] + values["drops"]:
                    failed.append(name)
                    print(f"{name} instance {row[0]}: triggers {values['triggers']}, records "
                          f"{values['records']} + drops {values['drops']}")
                for field, value in values.items():
                    counts[field] += value
                    totals[slow][field] += value
            for row in found_edges:
                extra[slow]["edges"] += int(row[1])
                extra[slow]["releases"] += int(row[2])
            print(line(name, counts) + f", order violations {violations}, {status}, {seconds:.0f} s")

    verdict = 0
    for slow, count in ((False, len(seeds)), (True, len(slow_seeds))):
        if count == 0:
            continue
        total = totals[slow]
        label = "slow seeds" if slow else "seeds"
        bound = upper_bound(total["drops"], total["triggers"])
        print(line(f"{extra[slow]['counted']} of {count} {label} counted, "
                   f"{slow_events if slow else args.events} impacts per instance", total))
        print(f"{label}: drop interrupts {extra[slow]['edges']}, DROP_DESC releases told to the model "
              f"{extra[slow]['releases']}, order violations {extra[slow]['order']}")
        print(f"{label}: drop rate {total['drops']} of {total['triggers']} triggers, {100.0 * fraction(total):.2f} "
              f"percent, upper end of the 95 percent Clopper-Pearson interval {100.0 * bound:.2f} percent, "
              f"{'below' if bound < TARGET else 'not below'} the 1 percent target")
        if extra[slow]["order"]:
            print(f"traffic: FAIL, {extra[slow]['order']} records out of order on the {label}")
            verdict = 1
        if slow:
            # a held-back consumer drops by design, so the drop target is not judged, but the ring must have filled
            print("slow seeds: drop target not judged, the consumer is held back to fill the descriptor ring")
            if total["drop_desc"] == 0:
                print("traffic: FAIL, the descriptor ring never filled on the slow seeds (no DROP_DESC)")
                verdict = 1
        elif not bound < TARGET:
            print("traffic: FAIL, the target is fewer than 1 percent of triggers dropped, and the upper end is not below it")
            verdict = 1
    failed = sorted(set(failed))
    if failed:
        print(f"traffic: FAIL, {' '.join(failed)} did not pass")
        verdict = 1
    if verdict == 0:
        print("traffic: PASS")
    return verdict


if __name__ == "__main__":
    sys.exit(main())
