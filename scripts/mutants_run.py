#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

TABLE = "dv/mutants.tsv"
ACTIVE = "dv/mutants_active.list"
MAX_WAIVERS = 2
BUILD = Path("build/mutants")


def read_table(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) < 8 or not re.fullmatch(r"\d+", fields[3]):
            raise run_tests.ListError(f"{path}:{number}: expected 8 tab-separated columns")
        row = dict(zip(["id", "unit", "file", "line", "kind", "old", "new", "test"], fields[:8]))
        row["line"] = int(row["line"])
        row["waiver"] = ""
        row["equivalent"] = ""
        for extra in fields[8:]:
            if extra.startswith("waived:") and extra[7:].strip():
                row["waiver"] = extra[7:].strip()
            elif extra.startswith("equivalent:") and extra[11:].strip():
                row["equivalent"] = extra[11:].strip()
            elif extra.strip():
                raise run_tests.ListError(f"{path}:{number}: unknown column '{extra}'")
        rows.append(row)
    return rows


def rewrite_file_list(source, rtl_copy, target):
    words = []
    for line in Path(source).read_text().splitlines():
        # a nested list of rtl/ gets its own rewritten copy, or the test would build the unchanged design
        nested = re.fullmatch(r"-f\s+(rtl/\S+)", line.strip())
        if nested:
            inner = Path(target).parent / f"nested_{Path(nested.group(1)).name}"
            rewrite_file_list(run_tests.ROOT / nested.group(1), rtl_copy, inner)
            words.append(f"-f {inner}")
            continue
        line = re.sub(r"^rtl/", f"{rtl_copy}/", line.strip())
        line = re.sub(r"^(\+incdir\+|-I\s*)rtl(/|$)", rf"\g<1>{rtl_copy}\2", line)
        words.append(line)
    Path(target).write_text("\n".join(words) + "\n")


def mutate(row, test, timeout):
    root = run_tests.ROOT
    work = BUILD / row["id"]
    shutil.rmtree(root / work, ignore_errors=True)
    shutil.copytree(root / "rtl", root / work / "rtl")
    target = root / work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    if row["line"] > len(lines) or row["old"] not in lines[row["line"] - 1]:
        return "gone", f"line {row['line']} of {row['file']} no longer holds the old text"
    lines[row["line"] - 1] = lines[row["line"] - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    file_list = work / "files.f"
    rewrite_file_list(root / test["dir"] / "files.f", work / "rtl", root / file_list)
    binary, log = run_tests.verilate(file_list, test["top"], root / work / "obj", 1)
    if binary is None:
        return "build-error", f"see {log}"
    status, detail, _ = run_tests.run_test(test, binary, timeout, root / work / "run.log")
    if status == "pass" and row["equivalent"]:
        return prove(row, work, timeout)
    if status == "pass":
        return "survived", "the test still passes"
    if status == "timeout":
        return "timeout", detail
    return "killed", detail


def prove(row, work, timeout):
    # a survivor marked equivalent is checked against the unchanged RTL with eqy. The other files
    # are the same on both sides, so their modules are read as black boxes whose ports become
    # matched cut points, and constant tables left in the mutated file are mapped to logic,
    # because eqy skips a partition that holds a memory
    root = run_tests.ROOT
    if row["equivalent"].startswith("bounded "):
        return prove_bounded(row, work, timeout)
    top, *words = row["equivalent"].split()
    params = [word.split("=", 1) for word in words if "=" in word]
    sources = [word for word in words if word.endswith((".sv", ".v"))]
    rules = [root / word for word in words if word.endswith(".eqy")]
    if len(params) + len(sources) + len(rules) != len(words):
        return "survived", "the test still passes and the equivalence column is not understood"
    missing = [str(path) for path in [root / word for word in sources] + rules if not path.is_file()]
    if missing:
        return "survived", f"the test still passes and the proof files are missing: {' '.join(missing)}"
    chparam = "".join(f"chparam -set {name} {value} {top}\n" for name, value in params)
    macro = root / "dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v"

    # files of rtl/ named in the column are read whole from each side's own copy, views from dv/
    def side(folder):
        whole = [folder / row["file"]] + [(folder if word.startswith("rtl/") else root) / word
                                          for word in sources]
        others = sorted(path for path in (folder / "rtl").glob("*.v") if path not in whole)
        return (f"read_verilog -sv -I{folder / 'rtl'} {' '.join(map(str, whole))}\n"
                f"read_verilog -sv -lib -I{folder / 'rtl'} {' '.join(map(str, others))}\n"
                f"read_verilog -lib {macro}\n{chparam}prep -top {top}\nmemory_map\n")

    (root / work / "eqy").mkdir(exist_ok=True)
    config = root / work / "eqy" / "proof.eqy"
    extra = "".join("\n" + path.read_text() for path in rules)
    config.write_text(f"[gold]\n{side(root)}\n[gate]\n{side(root / work)}{extra}\n"
                      "[strategy sat]\nuse sat\ndepth 5\n")
    try:
        # a proof over a whole unit takes longer than one test run
        result = subprocess.run(["eqy", "-j", "2", "-f", "proof.eqy"], cwd=root / work / "eqy",
                                capture_output=True, text=True, timeout=max(timeout, 2400.0))
    except subprocess.TimeoutExpired:
        return "survived", "the test still passes and the equivalence proof timed out"
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "equivalent", f"the test still passes, proved equal to the design by eqy ({top})"
    return "survived", f"the test still passes and eqy found no proof (see {work}/eqy)"


def prove_bounded(row, work, timeout):
    # equivalence from reset over a stated number of cycles, seen through a view module that
    # keeps to the consumer's protocol
    root = run_tests.ROOT
    _, view_top, view_file, depth = row["equivalent"].split()
    macro = root / "dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v"
    script = []
    for name, folder in (("gold", root / "rtl"), ("gate", root / work / "rtl")):
        sources = " ".join(str(path) for path in sorted(folder.glob("*.v")))
        view = "" if view_file == "-" else f" {root / view_file}"
        script += [f"read_verilog -sv -I{folder} {sources}{view}",
                   f"read_verilog -lib {macro}",
                   f"hierarchy -top {view_top}", "proc", "flatten", "opt_clean",
                   f"rename {view_top} {name}", f"design -stash {name}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "miter -equiv -flatten -make_outputs gold gate miter", "hierarchy -top miter",
               "memory", "opt -fast",
               f"sat -verify -seq {depth} -set-at 1 in_rst_n 0 -set-init-zero -prove trigger 0 miter"]
    (root / work / "bounded.ys").write_text("\n".join(script) + "\n")
    try:
        result = subprocess.run(["yosys", "-q", "bounded.ys"], cwd=root / work,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "survived", "the test still passes and the bounded proof timed out"
    if result.returncode == 0:
        return "equivalent", (f"the test still passes, proved equal from reset for {depth} cycles "
                              f"through {view_top}")
    return "survived", f"the test still passes and the bounded proof failed (see {work}/bounded.ys)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0, help="per-test wall-clock limit in s")
    parser.add_argument("--only", default="", help="run only the rows whose id matches this regex")
    args = parser.parse_args()
    root = run_tests.ROOT

    try:
        tests = run_tests.read_tests(root / run_tests.TESTS_LIST)
        rows = read_table(root / TABLE)
        if not (root / ACTIVE).is_file():
            raise run_tests.ListError(f"{ACTIVE}: missing")
        active = {words[0] for _, words in run_tests.read_lines(root / ACTIVE)}
    except (run_tests.ListError, FileNotFoundError) as error:
        print(f"ERROR: {error}")
        return 2

    waivers = [row for row in rows if row["waiver"]]
    if len(waivers) > MAX_WAIVERS:
        print(f"ERROR: {len(waivers)} waived rows, at most {MAX_WAIVERS} are allowed")
        return 2
    unknown = sorted(active - {row["unit"] for row in rows})
    if unknown:
        print(f"ERROR: active units without rows in {TABLE}: {' '.join(unknown)}")
        return 2
    selected = [row for row in rows if row["unit"] in active and re.search(args.only, row["id"])]
    missing = [row["id"] for row in selected if row["test"] not in tests]
    if missing:
        print(f"ERROR: rows without a test of {run_tests.TESTS_LIST}: {' '.join(missing)}")
        return 2
    if not selected:
        print(f"no unit is listed in {ACTIVE}, so no mutant runs")
        print("0 killed, 0 survived")
        return 0

    # a mutant counts only against a test that passes on the unchanged design
    needed = sorted({row["test"] for row in selected})
    pairs = sorted({(tests[name]["dir"], tests[name]["top"]) for name in needed})
    builds = run_tests.build_all(pairs, root / BUILD / "baseline", args.jobs)
    broken = []
    for name in needed:
        test = tests[name]
        binary, log = builds[(test["dir"], test["top"])]
        if binary is None:
            broken.append(f"{name} (build failed, see {log})")
            continue
        status, detail, _ = run_tests.run_test(test, binary, args.timeout,
                                               root / BUILD / "baseline" / f"{name}.log")
        if status != "pass":
            broken.append(f"{name} ({status}: {detail})")
    if broken:
        print("ERROR: these tests fail on the unchanged design: " + ", ".join(broken))
        return 2

    def one(row):
        return row, *mutate(row, tests[row["test"]], args.timeout)

    killed = survived = unjudged = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, detail in pool.map(one, selected):
            note = ""
            if status in ("killed", "equivalent"):
                killed += 1
            elif status in ("survived", "timeout") and row["waiver"]:
                note = f"  waived: {row['waiver']}"
            elif status in ("survived", "timeout"):
                survived += 1
            else:
                unjudged += 1
            print(f"{status:12s} {row['id']}  {row['unit']}  {row['file']}:{row['line']}  "
                  f"{row['test']}  {detail}{note}", flush=True)

    if unjudged:
        print(f"{unjudged} rows did not build or lost their line, and leave the table")
    print(f"{killed} killed or proved equivalent, {survived} survived")
    return 1 if survived or unjudged else 0


if __name__ == "__main__":
    sys.exit(main())
