#!/usr/bin/env python3
import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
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


def run_tool(command, cwd, timeout, environment=None):
    # a proof tool runs in its own process group, so that a time-out also ends its solvers
    process = subprocess.Popen(command, cwd=cwd, env=environment, stdout=subprocess.PIPE,
                               stderr=subprocess.PIPE, text=True, start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None
    return subprocess.CompletedProcess(command, process.returncode, stdout, stderr)


def prove(row, work, timeout):
    # a survivor marked equivalent is checked against the unchanged RTL with eqy. The other files
    # are the same on both sides, so their modules are read as black boxes whose ports become
    # matched cut points, and constant tables left in the mutated file are mapped to logic,
    # because eqy skips a partition that holds a memory
    root = run_tests.ROOT
    if row["equivalent"].startswith("induct "):
        return prove_induction(row, work, timeout)
    if row["equivalent"].startswith("same "):
        return prove_same(row, work, timeout)
    top, *words = row["equivalent"].split()
    params = [word.split("=", 1) for word in words if "=" in word]
    sources = [word for word in words if word.endswith((".sv", ".v"))]
    rules = [root / word for word in words if word.endswith(".eqy")]
    if len(params) + len(sources) + len(rules) != len(words):
        return "undecided", "the test still passes and the equivalence column is not understood"
    missing = [str(path) for path in [root / word for word in sources] + rules if not path.is_file()]
    if missing:
        return "undecided", f"the test still passes and the proof files are missing: {' '.join(missing)}"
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
    # a proof over a whole unit takes longer than one test run
    result = run_tool(["eqy", "-j", "2", "-f", "proof.eqy"], root / work / "eqy",
                      max(timeout, 2400.0))
    if result is None:
        return "undecided", "the test still passes and the equivalence proof timed out"
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "equivalent", f"the test still passes, proved equal to the design by eqy ({top})"
    if "DONE (FAIL" in result.stdout:
        return "survived", f"the test still passes and eqy found no proof (see {work}/eqy)"
    return "undecided", f"the test still passes and eqy ended without a verdict (see {work}/eqy)"


def prove_same(row, work, timeout):
    # A fault in a constant function or parameter can leave every elaborated module unchanged.
    # The named top is elaborated from both copies at its own parameters, and each module's
    # netlist must be identical, apart from its source locations.
    root = run_tests.ROOT
    words = row["equivalent"].split()
    if len(words) != 2:
        return "undecided", "the test still passes and the equivalence column is not understood"
    top = words[1]
    proof = root / work / "same"
    proof.mkdir(exist_ok=True)
    macro = root / "dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v"

    def elaborate(name, folder):
        rtl = " ".join(str(path) for path in sorted(folder.glob("*.v")))
        (proof / f"{name}.ys").write_text(
            f"read_slang -I{folder} {rtl} {macro} --top {top} --keep-hierarchy\n"
            f"hierarchy -top {top}\nwrite_rtlil {name}.il\n")
        result = run_tool(["yosys", "-q", "-l", f"{name}.log", f"{name}.ys"], proof,
                          max(timeout, 1800.0))
        if result is None or result.returncode != 0:
            return None
        modules = {}
        module = None
        for line in (proof / f"{name}.il").read_text().splitlines():
            if line.startswith("module "):
                module = line.split()[1]
                modules[module] = []
            elif module and line.strip() == "end" and not line.startswith(" "):
                module = None
            elif module and not line.strip().startswith("attribute \\src "):
                modules[module].append(line)
        return modules

    with ThreadPoolExecutor(max_workers=2) as pool:
        gold, gate = pool.map(lambda pair: elaborate(*pair),
                              [("gold", root / "rtl"), ("gate", root / work / "rtl")])
    if gold is None or gate is None:
        return "undecided", f"the test still passes and {top} did not elaborate (see {work}/same)"
    if not gold or gold != gate:
        changed = set(gold) ^ set(gate) | {name for name in gold if gold[name] != gate.get(name)}
        return "undecided", (f"the test still passes and the netlists of {len(changed)} modules "
                             f"of {top} differ (see {work}/same)")
    for name in ("gold", "gate"):
        (proof / f"{name}.il").unlink()
    return "equivalent", (f"the test still passes, and all {len(gold)} modules of {top} elaborate "
                          "to the same netlists")


def prove_induction(row, work, timeout):
    # Equivalence from reset for any number of cycles: a miter of the two copies is proved by
    # k-induction. Every register is compared, except those named free=, whose values matter
    # only under a condition, and which a bound tap module compares under that condition. The
    # two copies start in the same state apart from the free registers, and in reset.
    root = run_tests.ROOT
    _, top, *words = row["equivalent"].split()
    sources = [root / word for word in words if word.endswith((".sv", ".v"))]
    free = [word[5:] for word in words if word.startswith("free=")]
    depth = [word[6:] for word in words if word.startswith("depth=")]
    cut = "cut" in words
    if len(sources) + len(free) + len(depth) + cut != len(words) or len(depth) > 1:
        return "undecided", "the test still passes and the induction column is not understood"
    missing = [str(path) for path in sources if not path.is_file()]
    if missing:
        return "undecided", f"the test still passes and the proof files are missing: {' '.join(missing)}"
    depth = int(depth[0]) if depth else 4
    proof = root / work / "induct"
    proof.mkdir(exist_ok=True)

    script = []
    for name, folder in (("gold", root / "rtl"), ("gate", root / work / "rtl")):
        rtl = " ".join(str(path) for path in sorted(folder.glob("*.v")))
        kept = "w:*" + "".join(f" w:{pattern} %d" for pattern in free)
        # with cut, the submodules of the top, which the fault leaves alone, become cut points:
        # their inputs are compared and their outputs are shared by the two copies. Without cut
        # the hierarchy is dissolved, because a tap may reach into a submodule.
        script += [f"read_slang -I{folder} {rtl} {' '.join(map(str, sources))} --top {top}"
                   + (" --keep-hierarchy" if cut else ""), f"hierarchy -top {top}"]
        if cut:
            script += [f"expose -evert {top}/t:crs_* {top}/t:crs_mutant_tap* %d",
                       f"hierarchy -top {top}"]
        script += ["proc", "flatten", "expose w:*u_tap*.tap",
                   "memory", f"expose -dff {kept}", "opt_clean",
                   f"rename {top} {name}", f"design -stash {name}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "miter -equiv -flatten gold gate miter", "hierarchy -top miter",
               "write_rtlil miter.il", "write_json miter.json"]
    (proof / "miter.ys").write_text("\n".join(script) + "\n")
    result = run_tool(["yosys", "-q", "-l", "miter.log", "miter.ys"], proof, timeout)
    if result is None:
        return "undecided", "the test still passes and the miter build timed out"
    if result.returncode != 0:
        return "undecided", f"the test still passes and the miter did not build (see {work}/induct)"

    ports = json.loads((proof / "miter.json").read_text())["modules"]["miter"]["ports"]
    inputs = {name: len(port["bits"]) for name, port in ports.items()
              if port["direction"] == "input" and name != "in_clk"}
    if "in_rst_n" not in inputs or "trigger" not in ports:
        return "undecided", "the test still passes and the miter has no in_rst_n or trigger"
    # ports of cut submodules carry hierarchical names, which need escaped identifiers
    names = {name: name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", name) else f"\\{name} "
             for name in inputs}
    declared = "".join(f",\n    input [{width - 1}:0] {names[name]}" for name, width in inputs.items())
    connected = "".join(f",\n      .{names[name]}({names[name]})" for name in inputs)
    (proof / "proof.sv").write_text(
        f"module proof (\n    input clk{declared}\n);\n\n"
        "  reg init = 1'b1;\n  wire trigger;\n\n"
        "  always @(posedge clk) init <= 1'b0;\n\n"
        f"  miter u_miter (\n      .in_clk(clk){connected},\n      .trigger(trigger)\n  );\n\n"
        "  always @(*) begin\n    if (init) begin\n      assume (!in_rst_n);\n"
        "      assume (!trigger);\n    end else begin\n      assert (!trigger);\n    end\n"
        "  end\n\nendmodule\n")
    # The base case runs in abc's bmc3, which finished the trigger's four steps from reset in
    # about a minute where the SMT solvers had not after ten. The induction step stays in smtbmc.
    # Each task has a .sby file of its own, because two sby runs of one file share its status
    # database, and running them at once corrupted it.
    common = ("[script]\nread_rtlil miter.il\nread -formal proof.sv\nprep -top proof\n\n"
              "[files]\nmiter.il\nproof.sv\n")
    (proof / "basecase.sby").write_text(
        f"[options]\nmode bmc\ndepth {depth}\n\n[engines]\nabc bmc3\n\n" + common)
    (proof / "induction.sby").write_text(
        f"[options]\nmode prove\ndepth {depth}\n\n[engines]\nsmtbmc --induction yices\n\n" + common)
    # abc hangs with TERM unset or dumb and a long TMPDIR, as in a clean CI shell
    scratch = tempfile.mkdtemp(prefix="mut", dir="/tmp")
    environment = dict(os.environ, TMPDIR=scratch)
    if os.environ.get("TERM", "dumb") == "dumb":
        environment["TERM"] = "xterm"

    def run(task):
        result = run_tool(["sby", "-f", f"{task}.sby"], proof, max(timeout, 1800.0), environment)
        if result is not None:
            (proof / f"{task}.log").write_text(result.stdout + result.stderr)
        return result

    try:
        with ThreadPoolExecutor(max_workers=2) as pool:
            base, step = pool.map(run, ["basecase", "induction"])
    finally:
        shutil.rmtree(scratch, ignore_errors=True)
    if base is not None and "DONE (FAIL" in base.stdout:
        return "survived", f"the test still passes and the miter fails from reset (see {work}/induct)"
    if base is None or step is None:
        return "undecided", "the test still passes and the induction proof timed out"
    # an induction step alone ends UNKNOWN in sby, so its pass is read from the summary
    if (base.returncode == 0 and "DONE (PASS" in base.stdout
            and "returned pass for induction" in step.stdout):
        return "equivalent", (f"the test still passes, proved equal from reset by {depth}-induction "
                              f"through {top}")
    return "undecided", f"the test still passes and the induction proof ended without a verdict (see {work}/induct)"


def main():
    global BUILD
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0, help="per-test wall-clock limit in s")
    parser.add_argument("--only", default="", help="run only the rows whose id matches this regex")
    parser.add_argument("--build", default="build/mutants", help="work folder, relative to the clone")
    args = parser.parse_args()
    BUILD = Path(args.build)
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
    idle = sorted({row["unit"] for row in rows} - active)
    if idle:
        print(f"ERROR: units with rows in {TABLE} that {ACTIVE} leaves out: {' '.join(idle)}")
        return 2
    selected = [row for row in rows if row["unit"] in active and re.search(args.only, row["id"])]
    missing = [row["id"] for row in selected if row["test"] not in tests]
    if missing:
        print(f"ERROR: rows without a test of {run_tests.TESTS_LIST}: {' '.join(missing)}")
        return 2
    if not selected:
        print(f"ERROR: no row of {TABLE} matches '{args.only}'")
        return 2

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

    counts = dict.fromkeys(["killed", "proved equal", "waived", "survived", "build errors",
                            "gone", "undecided"], 0)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, detail in pool.map(one, selected):
            note = ""
            if status == "killed":
                counts["killed"] += 1
            elif status == "equivalent":
                counts["proved equal"] += 1
            elif status in ("survived", "timeout") and row["waiver"]:
                counts["waived"] += 1
                note = f"  waived: {row['waiver']}"
            elif status in ("survived", "timeout"):
                counts["survived"] += 1
            elif status == "build-error":
                counts["build errors"] += 1
            elif status == "gone":
                counts["gone"] += 1
            else:
                counts["undecided"] += 1
            print(f"{status:12s} {row['id']}  {row['unit']}  {row['file']}:{row['line']}  "
                  f"{row['test']}  {detail}{note}", flush=True)

    # a row that does not build or has lost its line must be dealt with in the table, and an
    # undecided proof is no proof
    print(", ".join(f"{count} {name}" for name, count in counts.items()) +
          f" of {len(selected)} rows")
    failed = sum(counts[name] for name in ("survived", "build errors", "gone", "undecided"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
