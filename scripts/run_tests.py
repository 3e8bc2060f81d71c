#!/usr/bin/env python3
import argparse
import heapq
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path.cwd()
TESTS_LIST = "dv/tests.list"
KNOWN_LIST = "dv/known_failures.list"
TIMES_LIST = "dv/test_times.tsv"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage_exclusions.vlt"]
COVERAGE_TARGET = 90.0

RESULT_RE = re.compile(r"^RESULT (\S+) (PASS|FAIL)\b(.*)$")
CHECKS_RE = re.compile(r"\bchecks=(\d+)\b")
FAILURE_RE = re.compile(r"%Error|%Fatal|Assertion failed|assertion failed")


class ListError(Exception):
    pass


def read_lines(path):
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if text:
            yield number, text.split()


def read_tests(path):
    if not path.is_file():
        raise ListError(f"{path}: missing")
    tests = {}
    for number, words in read_lines(path):
        if len(words) < 4 or not re.fullmatch(r"\d+", words[3]):
            raise ListError(f"{path}:{number}: expected '<name> <dir> <top> <seed> [plusargs...]'")
        name, directory, top, seed = words[:4]
        if name in tests:
            raise ListError(f"{path}:{number}: test {name} listed twice")
        tests[name] = {
            "name": name,
            "dir": directory.rstrip("/"),
            "top": top,
            "seed": int(seed),
            "plusargs": words[4:],
        }
    return tests


def read_known(path, tests):
    known = {}
    if not path.exists():
        return known
    for number, words in read_lines(path):
        if len(words) < 2:
            raise ListError(f"{path}:{number}: expected '<test-name> <reason>'")
        if words[0] not in tests:
            raise ListError(f"{path}:{number}: {words[0]} is not in {TESTS_LIST}")
        known[words[0]] = " ".join(words[1:])
    return known


def read_times(path):
    times = {}
    if not path.is_file():
        return times
    for number, words in read_lines(path):
        if len(words) != 2 or not re.fullmatch(r"\d+(\.\d*)?", words[1]):
            raise ListError(f"{path}:{number}: expected '<test-name> <seconds>'")
        times[words[0]] = float(words[1])
    return times


def build_dir(build, directory, top):
    return Path(build) / directory.replace("/", "_") / top


def verilate(file_list, top, mdir, jobs, extra=(), fast="-O1", nice=0):
    mdir = Path(mdir)
    mdir.mkdir(parents=True, exist_ok=True)
    binary = mdir / f"V{top}"
    if binary.exists():
        binary.unlink()
    # Each generated file is compiled alone and through ccache where it is installed, so that a mutant's
    # build reuses the objects of every file that its fault leaves unchanged.
    make_flags = [f"OPT_FAST={fast}", f"OPT_GLOBAL={fast}"]
    if shutil.which("ccache"):
        make_flags.append("OBJCACHE=ccache")
    command = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
        "--x-assign", "unique", "--x-initial", "unique", "-O2", "-j", str(jobs), "--output-groups", "0",
        # gcc at -Os takes over 15 minutes on the top testbench's largest coroutine, so its fast code is built at -O1
        "-MAKEFLAGS", " ".join(make_flags),
        "-f", str(file_list), "--top", top, "-Mdir", str(mdir), *extra,
    ]
    log = mdir / "build.log"
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        status = subprocess.run((["nice", "-n", str(nice)] if nice else []) + command, cwd=ROOT, stdout=out,
                                stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL).returncode
    if status != 0 or not binary.is_file():
        return None, log
    return binary, log


def judge(output, top):
    results = [RESULT_RE.match(line) for line in output.splitlines()]
    results = [match for match in results if match]
    if len(results) != 1:
        return False, f"{len(results)} RESULT lines, expected 1"
    name, verdict, rest = results[0].groups()
    if name != top:
        return False, f"RESULT names {name}, expected {top}"
    if verdict != "PASS":
        return False, f"RESULT FAIL{rest}"
    checks = CHECKS_RE.search(rest)
    if not checks or int(checks.group(1)) == 0:
        return False, "PASS without a check count above 0"
    failure = FAILURE_RE.search(output)
    if failure:
        line = output[failure.start():].splitlines()[0]
        return False, f"PASS printed after an error: {line[:120]}"
    return True, f"checks={checks.group(1)}"


def run_test(test, binary, timeout, log, extra=()):
    command = [
        str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test['seed']}",
        f"+seed={test['seed']}", *test["plusargs"], *extra,
    ]
    started = time.monotonic()
    try:
        process = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                 stdin=subprocess.DEVNULL, timeout=timeout)
        output = process.stdout.decode(errors="replace")
        status = process.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        status = None
    seconds = time.monotonic() - started
    Path(log).parent.mkdir(parents=True, exist_ok=True)
    Path(log).write_text(" ".join(command) + "\n" + output)

    # the cycle watchdog ends in $fatal, which the failure pattern sees
    if status is None:
        return "timeout", f"wall-clock limit of {timeout} s", seconds
    passed, detail = judge(output, test["top"])
    failure = FAILURE_RE.search(output)
    if failure:
        detail = output[failure.start():].splitlines()[0][:160]
    if status < 0:
        return "fail", f"crashed with signal {-status}", seconds
    if status != 0:
        return "fail", f"exit {status}, {detail}", seconds
    return ("pass" if passed else "fail"), detail, seconds


def build_all(pairs, build, jobs, file_lists=None, extra=()):
    # the top-level builds are the long pole, so each build may use a few compile jobs
    per_build = max(1, min(4, jobs // 2))

    def one(pair):
        directory, top = pair
        file_list = (file_lists or {}).get(pair, Path(directory) / "files.f")
        if not (ROOT / file_list).is_file():
            return pair, None, f"{file_list} missing"
        binary, log = verilate(file_list, top, build_dir(build, directory, top), per_build, extra)
        return pair, binary, log

    with ThreadPoolExecutor(max_workers=min(jobs, len(pairs)) or 1) as pool:
        return {pair: (binary, log) for pair, binary, log in pool.map(one, pairs)}


# CPU slots shared by builds and tests, where a waiting build goes before any test
class Slots:
    def __init__(self, count):
        self.free = count
        self.builds_waiting = 0
        self.condition = threading.Condition()

    def take(self, count, build=False):
        with self.condition:
            self.builds_waiting += build
            while self.free < count or (not build and self.builds_waiting):
                self.condition.wait()
            self.builds_waiting -= build
            self.free -= count

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


# Each testbench's tests start as soon as it is built, the longest expected first, and
# (test, status, detail, seconds) comes back as each test ends.
def build_and_run(tests, build, jobs, extra, expected, run):
    index = {name: number for number, name in enumerate(tests)}
    groups = {}
    for test in tests.values():
        groups.setdefault((test["dir"], test["top"]), []).append(test)
    longest = max(expected.values(), default=0.0)
    weight = {}
    for group in groups.values():
        known = sorted(expected[test["name"]] for test in group if test["name"] in expected)
        median = known[len(known) // 2] if known else longest
        weight.update((test["name"], expected.get(test["name"], median)) for test in group)
    # the testbench with the most test time is built first, since its build and tests are the long pole
    pairs = sorted(groups, key=lambda pair: (-sum(weight[test["name"]] for test in groups[pair]), pair))

    # A build runs up to four compile jobs but holds one slot, because its elaboration is one process and
    # its compile often waits on one or two large files. Half the slots' worth of builds run at once, and
    # all but the first run at a lower priority, so that they take the cores that the first build and the
    # tests leave idle.
    per_build = max(1, min(4, jobs // 2))
    build_slots = 1
    builders = max(1, jobs // 2)
    slots = Slots(jobs)
    ready = []
    done = []
    state = {"builds": len(pairs)}
    condition = threading.Condition()

    def one_build(pair):
        binary, log = None, None
        slots.take(build_slots, build=True)
        try:
            directory, top = pair
            file_list = Path(directory) / "files.f"
            if (ROOT / file_list).is_file():
                binary, log = verilate(file_list, top, build_dir(build, directory, top), per_build, extra,
                                       nice=0 if pair == pairs[0] else 5)
            else:
                log = f"{file_list} missing"
        except Exception as error:
            log = f"the build raised {error!r}"
        finally:
            slots.give(build_slots)
            with condition:
                for test in groups[pair]:
                    heapq.heappush(ready, (-weight[test["name"]], index[test["name"]], test["name"], binary, log))
                state["builds"] -= 1
                condition.notify_all()

    def worker():
        while True:
            with condition:
                while not ready and state["builds"]:
                    condition.wait()
                if not ready:
                    return
                _, _, name, binary, log = heapq.heappop(ready)
            if binary is None:
                result = ("fail", f"build failed, see {log}", 0.0)
            else:
                slots.take(1)
                try:
                    result = run(tests[name], binary)
                except Exception as error:
                    result = ("fail", f"the runner raised {error!r}", 0.0)
                finally:
                    slots.give(1)
            with condition:
                done.append((tests[name], *result))
                condition.notify_all()

    pool = ThreadPoolExecutor(max_workers=builders)
    for pair in pairs:
        pool.submit(one_build, pair)
    workers = [threading.Thread(target=worker, daemon=True) for _ in range(jobs)]
    for thread in workers:
        thread.start()
    reported = 0
    while reported < len(tests):
        with condition:
            while len(done) == reported:
                condition.wait()
            finished = done[reported:]
        reported += len(finished)
        yield from finished
    pool.shutdown()


def rtl_file(name):
    path = Path(name)
    if path.is_absolute():
        path = path.relative_to(ROOT) if path.is_relative_to(ROOT) else path
    return str(path) if path.parent == Path("rtl") and path.suffix == ".v" else None


def read_info(path):
    lines = {}
    source = None
    for text in path.read_text().splitlines():
        tag, _, value = text.partition(":")
        if tag == "SF":
            source = rtl_file(value)
        elif tag == "DA" and source:
            number, hits = value.split(",")[:2]
            counts = lines.setdefault(source, {})
            counts[int(number)] = max(counts.get(int(number), 0), int(hits))
        elif tag not in ("TN", "DA", "BRDA", "BRF", "BRH", "LF", "LH", "end_of_record"):
            raise ValueError(f"{path}: unparsed line: {text[:80]}")
    return lines


def read_points(path):
    # points of every module variant and instance are summed by file, line, point and kind
    points = {}
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise ValueError(f"{path}: unparsed line: {text[:80]}")
        fields = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if field)
        page = fields.get("page", "").split("/")[0]
        # ignore and illegal bins of a covergroup are not goals
        if fields.get("bin_type") in ("ignore", "illegal"):
            continue
        key = (page, fields.get("f"), int(fields.get("l", 0)), fields.get("n"),
               fields.get("o") or fields.get("bin") or "")
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def list_words(file_list):
    # words of a Verilator file list with its nested -f lists expanded
    words = (ROOT / file_list).read_text().split()
    for index, word in enumerate(words):
        if index and words[index - 1] == "-f":
            yield from list_words(word)
        elif word != "-f":
            yield word


def declared_covers(file_lists):
    # every cover property and covergroup in the testbench sources must reach the data
    pattern = re.compile(r"^\s*(?:\w+\s*:\s*)?(cover\s+property|covergroup)\b")
    found = set()
    for file_list in file_lists:
        for word in list_words(file_list):
            if word.startswith("dv/") and word.endswith((".sv", ".svh")) and (ROOT / word).is_file():
                for number, text in enumerate((ROOT / word).read_text().splitlines(), 1):
                    if pattern.match(text.split("//", 1)[0]):
                        found.add((word, number))
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def shown(hit, total):
    return f"{percent(hit, total):6.1f}" if total else "     -"


def report_coverage(directory, data_files, file_lists, absent=(), known=()):
    directory = Path(directory)
    file_lists = [file_list for file_list in file_lists if (ROOT / file_list).is_file()]
    built = {word for file_list in file_lists for word in list_words(file_list) if rtl_file(word)}
    merged = directory / "merged.dat"
    info = directory / "coverage.info"
    if not data_files:
        return ["no coverage data was written"]
    for command in (["verilator_coverage", "--write", str(merged), *map(str, data_files)],
                    ["verilator_coverage", "--write-info", str(info), str(merged)]):
        if subprocess.run(command, cwd=ROOT).returncode != 0:
            return [f"{' '.join(command[:2])} failed"]
    try:
        lines = read_info(info)
        points = read_points(merged)
    except (ValueError, OSError) as error:
        return [str(error)]

    branches = {}
    covers = {}
    for (page, source, line, _, kind, *_), hits in points.items():
        if page == "v_branch" and rtl_file(source):
            branches.setdefault(rtl_file(source), []).append(hits > 0)
        elif page in ("v_user", "v_covergroup"):
            source = Path(source or "")
            source = str(source.relative_to(ROOT) if source.is_relative_to(ROOT) else source)
            covers[(source, line, kind)] = covers.get((source, line, kind), 0) + hits
    reached = {(source, line) for source, line, _ in covers}
    missing = sorted(declared_covers(file_lists) - reached)

    rows = ["file                              lines hit/total      %  branches hit/total      %"]
    problems = []
    totals = [0, 0, 0, 0]
    for source in sorted(str(path.relative_to(ROOT)) for path in ROOT.glob("rtl/*.v")):
        if source not in lines and source in built:
            rows.append(f"{source:32}  built, holds no line or branch point")
            continue
        if source not in lines:
            rows.append(f"{source:32}  no coverage data, no test builds it")
            problems.append(f"{source}: no coverage data")
            continue
        line_hits = [hits > 0 for hits in lines[source].values()]
        counts = [sum(line_hits), len(line_hits), sum(branches.get(source, [])),
                  len(branches.get(source, []))]
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append(f"{source:32} {counts[0]:6}/{counts[1]:<6} {shown(*counts[:2])}"
                    f"  {counts[2]:9}/{counts[3]:<6} {shown(*counts[2:])}")
    line_total, branch_total = percent(*totals[:2]), percent(*totals[2:])
    rows.append(f"{'total':32} {totals[0]:6}/{totals[1]:<6} {line_total:6.1f}"
                f"  {totals[2]:9}/{totals[3]:<6} {branch_total:6.1f}")
    for name, value in (("line", line_total), ("branch", branch_total)):
        if value < COVERAGE_TARGET:
            problems.append(f"{name} coverage {value:.1f}% is under the {COVERAGE_TARGET:.0f}% target")

    rows.append(f"cover points: {sum(hits > 0 for hits in covers.values())} of {len(covers)} hit")
    if not covers:
        problems.append("no cover points in the data")
    for source, line in missing:
        rows.append(f"  not in the data: {source}:{line}")
        problems.append(f"cover point not in the coverage data: {source}:{line}")
    for (source, line, kind), hits in sorted(covers.items()):
        name = f"{source}:{line} {kind}"
        if hits == 0:
            rows.append(f"  not hit: {name}")
            problems.append(f"cover point not hit: {name}")
    # a known failure may stop before it writes data, the rest must write theirs
    for name in absent:
        rows.append(f"no coverage data from {name}")
        if name not in known:
            problems.append(f"{name} wrote no coverage data")
    (directory / "coverage.rpt").write_text("\n".join(rows + problems) + "\n")
    print("\n".join(rows))
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", help="run the tests whose name matches this regular expression")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", help="build folder, build/test by default")
    parser.add_argument("--timeout", type=float, default=600.0, help="per-test wall-clock limit in s")
    parser.add_argument("--coverage", metavar="DIR",
                        help="build with line, branch and user coverage into DIR/build, keep each "
                        "run's data in DIR/data and report the merged coverage of rtl/*.v")
    parser.add_argument("--compare", metavar="FILE",
                        help="verdicts of a run on another build (its verdicts.tsv); a test whose verdict "
                        "differs between the two builds fails")
    parser.add_argument("--times", default=TIMES_LIST, metavar="FILE",
                        help=f"seconds per test of an earlier run (its times.tsv), by which the longest tests "
                        f"start first; a test not in it counts as the median of its testbench's tests "
                        f"({TIMES_LIST} by default)")
    args = parser.parse_args()
    build_flags = []
    if args.coverage:
        build_flags = COVERAGE_FLAGS
        args.build = args.build or str(Path(args.coverage) / "build")
        data = ROOT / args.coverage / "data"
        data.mkdir(parents=True, exist_ok=True)
        for stale in data.glob("*.dat"):
            stale.unlink()
    args.build = args.build or "build/test"

    try:
        tests = read_tests(ROOT / TESTS_LIST)
        known = read_known(ROOT / KNOWN_LIST, tests)
        expected = read_times(ROOT / args.times)
    except ListError as error:
        print(f"ERROR: {error}")
        return 2
    if args.only:
        tests = {name: test for name, test in tests.items() if re.search(args.only, name)}
    if not tests:
        print("ERROR: no test selected")
        print("0 passed, 0 failed")
        return 2

    pairs = sorted({(test["dir"], test["top"]) for test in tests.values()})

    def one(test, binary):
        log = ROOT / args.build / "logs" / f"{test['name']}.log"
        extra = [f"+verilator+coverage+file+{data / test['name']}.dat"] if args.coverage else []
        return run_test(test, binary, args.timeout, log, extra)

    others = {}
    if args.compare:
        try:
            others = dict(line.split("\t")[:2] for line in Path(args.compare).read_text().splitlines() if line)
        except (OSError, ValueError) as error:
            print(f"ERROR: {args.compare}: {error}")
            return 2

    passed = failed = known_failed = differ = 0
    verdicts = []
    times = {}
    for test, status, detail, seconds in build_and_run(tests, ROOT / args.build, args.jobs, build_flags,
                                                       expected, one):
        name = test["name"]
        verdicts.append(f"{name}\t{status}\t{detail}")
        times[name] = seconds
        if args.compare and (status == "pass") != (others.get(name) == "pass"):
            differ += 1
            print(f"DIFFERS     {name}  {status} here, {others.get(name, 'not run')} on the other build",
                  flush=True)
        if name in known and status == "pass":
            failed += 1
            print(f"FIXED       {name}  passes but is listed in {KNOWN_LIST}: take it off", flush=True)
        elif name in known:
            known_failed += 1
            print(f"KNOWN-FAIL  {name}  {status}: {detail}  [{known[name]}]  {seconds:.1f} s", flush=True)
        elif status == "pass":
            passed += 1
            print(f"PASS        {name}  {detail}  {seconds:.1f} s", flush=True)
        else:
            failed += 1
            print(f"FAIL        {name}  {status}: {detail}  {seconds:.1f} s", flush=True)

    (ROOT / args.build).mkdir(parents=True, exist_ok=True)
    (ROOT / args.build / "verdicts.tsv").write_text("".join(line + "\n" for line in verdicts))
    (ROOT / args.build / "times.tsv").write_text("".join(f"{name}\t{times[name]:.1f}\n" for name in tests))
    print(f"known failures: {known_failed}")
    if args.compare:
        print(f"verdicts that differ from {args.compare}: {differ}")
    print(f"{passed} passed, {failed} failed")
    if args.coverage:
        file_lists = [Path(directory) / "files.f" for directory, _ in pairs]
        absent = [name for name in tests if not (data / f"{name}.dat").is_file()]
        problems = report_coverage(ROOT / args.coverage, sorted(data.glob("*.dat")), file_lists,
                                   absent, known)
        for problem in problems:
            print(f"COVERAGE FAIL  {problem}")
        print(f"coverage {'FAIL' if problems else 'PASS'}, report in {args.coverage}/coverage.rpt")
        return 1 if failed or differ or problems else 0
    return 1 if failed or differ else 0


if __name__ == "__main__":
    sys.exit(main())
