#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path.cwd()
TESTS_LIST = "dv/tests.list"
KNOWN_LIST = "dv/known_failures.list"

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


def build_dir(build, directory, top):
    return Path(build) / directory.replace("/", "_") / top


def verilate(file_list, top, mdir, jobs):
    mdir = Path(mdir)
    mdir.mkdir(parents=True, exist_ok=True)
    binary = mdir / f"V{top}"
    if binary.exists():
        binary.unlink()
    command = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
        "--x-assign", "unique", "--x-initial", "unique", "-O2", "-j", str(jobs),
        "-f", str(file_list), "--top", top, "-Mdir", str(mdir),
    ]
    log = mdir / "build.log"
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        status = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL).returncode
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


def run_test(test, binary, timeout, log):
    command = [
        str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test['seed']}",
        f"+seed={test['seed']}", *test["plusargs"],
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


def build_all(pairs, build, jobs, file_lists=None):
    per_build = max(1, jobs // max(1, min(jobs, len(pairs))))

    def one(pair):
        directory, top = pair
        file_list = (file_lists or {}).get(pair, Path(directory) / "files.f")
        if not (ROOT / file_list).is_file():
            return pair, None, f"{file_list} missing"
        binary, log = verilate(file_list, top, build_dir(build, directory, top), per_build)
        return pair, binary, log

    with ThreadPoolExecutor(max_workers=min(jobs, len(pairs)) or 1) as pool:
        return {pair: (binary, log) for pair, binary, log in pool.map(one, pairs)}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", help="run the tests whose name matches this regular expression")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--timeout", type=float, default=600.0, help="per-test wall-clock limit in s")
    args = parser.parse_args()

    try:
        tests = read_tests(ROOT / TESTS_LIST)
        known = read_known(ROOT / KNOWN_LIST, tests)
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
    builds = build_all(pairs, ROOT / args.build, args.jobs)

    def one(test):
        binary, log = builds[(test["dir"], test["top"])]
        if binary is None:
            return test, "fail", f"build failed, see {log}", 0.0
        log = ROOT / args.build / "logs" / f"{test['name']}.log"
        return (test, *run_test(test, binary, args.timeout, log))

    passed = failed = known_failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, status, detail, seconds in pool.map(one, tests.values()):
            name = test["name"]
            if name in known and status == "pass":
                failed += 1
                print(f"FIXED       {name}  passes but is listed in {KNOWN_LIST}: take it off", flush=True)
            elif name in known:
                known_failed += 1
                print(f"KNOWN-FAIL  {name}  {status}: {detail}  [{known[name]}]", flush=True)
            elif status == "pass":
                passed += 1
                print(f"PASS        {name}  {detail}  {seconds:.1f} s", flush=True)
            else:
                failed += 1
                print(f"FAIL        {name}  {status}: {detail}  {seconds:.1f} s", flush=True)

    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
