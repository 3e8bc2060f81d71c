#!/usr/bin/env python3
"""Write dv/top/tb_top_control_table.svh, the register table of the control and data upset tests.

The rows are drawn from the design description's register lists: every list-table whose header has a
Protection column, the table of registers with check bits, and the paragraph that lists the control state
without check bits. A bare name takes the path of the name before it in the same cell, and an instance name
(no register suffix) becomes the path of the bare names after it. TMR words are not rows, because their
copies register themselves in the testbench. Names with a wildcard and instances are not registers and are
listed in the output as not drawn. Names are below the unit that the table's first header cell gives
("Registers (below ``u_tree``)") or that the sentence before the table gives, and a range of numbered registers
(``s1_valid_reg`` to ``s4_valid_reg``) stands for every register in it. A table whose first header cell says
"(below each ``crs_ram_secded``)" names registers relative to a module, and each of its rows stands for the same
registers below every instance of that module in the elaborated design (the instances are the paths of the module's
own flops, without their generate blocks).
A row is data when its table says it holds event data or samples, or its cell begins with "Data:", or its
name is one of a pipeline's data fields, or it is in a table of data registers with their bit counts; every
other row is control state. A protection given as "As above" is the protection of the row above. A register
named in full takes its row over a wildcard or an instance that covers it too, and a register that
dv/top/control_extra.txt splits into fields is drawn field by field.

Names with a wildcard and instance names are matched against the flops of the elaborated design
(scripts/list_flops.py), and so is the whole table: every flop that is not a copy of a TMR word or a word of a
memory must be named by a row, or the generator lists it and fails.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
import list_flops  # noqa: E402

DOC = Path("doc/design.rst")
OUT = Path("dv/top/tb_top_control_table.svh")
EXTRA = Path("dv/top/control_extra.txt")

UNITS = {"u_capture", "u_trigger", "u_dwt_sched", "u_dwt53", "u_dwt97", "u_rice", "u_feature", "u_tree",
         "u_record", "u_regfile", "u_front_end", "u_timebase"}
NAME_RE = re.compile(r"``([A-Za-z0-9_.\[\]*]+)``")
DATA_WORDS = re.compile(r"(sample|data|coef|code|sum|score|margin|feature|peak|energy|word_reg|buffer)")
TRIGGER_UNIT = "u_trigger"
# rows of the check-bit table that hold samples, features, results, payload or codes
SECDED_DATA = re.compile(r"\((?:[^)]*)(sample|feature|result|payload|bits the packer|start, end|length)")
# units whose registers a protection table lists, so their summary in the paragraph is not drawn again
PROSE_SKIP = {"u_capture", "u_record", "u_rice", "u_dwt97"}
# names that stand for several flops, matched against the elaborated design
PATTERN_REASONS = ("wildcard", "instance or port, not a register")
# prefix of the names of a table that is relative to each instance of a module
MODULE_MARK = "@"
# flops that need no row: the copies of TMR words and the words of memories
COPY_RE = re.compile(r"\.g_copy\[\d+\]\.u_copy\.")
MEMORY_RE = re.compile(r"\.mem_array$")


def kind_of(protection):
    text = protection.lower()
    if "tmr" in text:
        return "TMR"
    if "secded" in text or "check bits" in text or "secded check" in text:
        return "SECDED"
    if "parity" in text:
        return "PARITY"
    if "compared" in text or "inverted copy" in text:
        return "COMPARED"
    if text.startswith("none"):
        return "NONE"
    if text.startswith("as above"):
        return "ABOVE"
    return None


def register_like(base):
    return base.endswith("_reg") or base in ("skid_data", "skid_check", "skid_index", "skid_ue")


def names_in(cell, prefix):
    """Full names below crs_top of the register names in one table cell, and the names left out."""
    drawn, left = [], []
    unit = prefix
    path = []
    stack = []
    for token in re.finditer(r"``([^`]+)``|\(|\)", cell):
        if token.group(0) == "(":
            stack.append(path)
            continue
        if token.group(0) == ")":
            path = stack.pop() if stack else []
            continue
        name = token.group(1)
        parts = name.split(".")
        if parts[0] in UNITS:
            unit = parts[0]
            parts = parts[1:]
            path = []
            if not parts:
                continue
        if "*" in name and re.fullmatch(r"[A-Za-z0-9_.\[\]*]+", name) and name[0] not in ".[":
            relative = parts if len(parts) > 1 else path + parts
            left.append((".".join(([unit] if unit else []) + relative), "wildcard"))
            continue
        if "*" in name or name[0] in ".[" or not re.fullmatch(r"[A-Za-z0-9_.\[\]]+", name):
            left.append((name, "wildcard or part of a name"))
            continue
        relative = parts if len(parts) > 1 else path + parts
        if len(parts) > 1:
            path = parts[:-1]
        full = ".".join(([unit] if unit else []) + relative)
        if not register_like(relative[-1]):
            path = parts
            left.append((full, "instance or port, not a register"))
            continue
        drawn.append(full)
    return drawn, left


def tables(lines):
    """Each list-table as (prefix sentence, header, rows), rows as lists of cell texts."""
    i = 0
    context = ""
    while i < len(lines):
        line = lines[i]
        if line.strip() and not line.startswith(" ") and not line.startswith(".."):
            context = line
        if line.startswith(".. list-table::"):
            rows = []
            i += 1
            while i < len(lines) and (lines[i].startswith(" ") or not lines[i].strip()):
                text = lines[i]
                if text.startswith("   * - "):
                    rows.append([text[7:]])
                elif text.startswith("     - ") and rows:
                    rows[-1].append(text[7:])
                elif text.startswith("       ") and rows:
                    rows[-1][-1] += " " + text.strip()
                i += 1
            if rows:
                yield context, rows[0], rows[1:]
            continue
        i += 1


def default_prefix(context, header):
    module = re.search(r"\(below each ``(crs_\w+)``\)", header[0])
    if module:
        return MODULE_MARK + module.group(1)
    match = re.search(r"\(below ``(u_\w+)``\)", header[0]) or \
        re.search(r"Names (?:are|of the \w+ are) below ``(u_\w+)``", context)
    return match.group(1) if match else ""


def instances(modules):
    """Paths of every instance of each module: the paths of its own flops without the register and the generate
    blocks (g_*) that hold it."""
    found = {}
    for name, module in modules.items():
        parts = name.split(".")[:-1]
        while parts and parts[-1].startswith("g_"):
            parts.pop()
        if parts:
            found.setdefault(module, set()).add(".".join(parts))
    return found


def expand_modules(rows, left, modules):
    """A row named relative to a module becomes one row per instance of the module that has the register (a register
    of one generate branch is in some instances only)."""
    found = instances(modules)
    expanded = []
    for row in rows:
        if not row[0].startswith(MODULE_MARK):
            expanded.append(row)
            continue
        module, relative = row[0][len(MODULE_MARK):].split(".", 1)
        named = [f"{path}.{relative}" for path in sorted(found.get(module, ()))]
        named = [name for name in named if any(flop_pattern(name).fullmatch(flop) for flop in modules)]
        if not named:
            left.append((f"{relative} below each {module}", "names no flop of the elaborated design"))
        expanded += [(name,) + tuple(row[1:]) for name in named]
    return expanded


def expand_ranges(cell):
    """Write each range of numbered registers (``s1_valid_reg`` to ``s4_valid_reg``) out in full."""
    def expand(match):
        path, first, last = match.group(1), match.group(2), match.group(3)
        a = re.fullmatch(r"([a-z]+)(\d+)(_[\w*]*_reg|_reg)", first)
        b = re.fullmatch(r"([a-z]+)(\d+)(_[\w*]*_reg|_reg)", last)
        if not a or not b or a.group(1) != b.group(1) or a.group(3) != b.group(3) or int(a.group(2)) >= int(b.group(2)):
            return match.group(0)
        numbers = range(int(a.group(2)), int(b.group(2)) + 1)
        # the first keeps its path, and the names after it take that path as bare names do
        return ", ".join(f"``{path if n == int(a.group(2)) else ''}{a.group(1)}{n}{a.group(3)}``" for n in numbers)
    return re.sub(r"``((?:[\w\[\]]+\.)*)([\w*]+)`` to ``([\w*]+)``", expand, cell)


def draw(doc_text):
    lines = doc_text.splitlines()
    rows, left = [], []
    section = ""
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.fullmatch(r"[-~=^]{4,}", lines[index + 1] or ""):
            section = line
    for context, header, body in tables(lines):
        header_text = " ".join(header).lower()
        prefix = default_prefix(context, header)
        if "protection" in header_text:
            kind = None
            for cells in body:
                if len(cells) < 3:
                    continue
                kind = kind if kind_of(cells[1]) == "ABOVE" else kind_of(cells[1])
                drawn, dropped = names_in(expand_ranges(cells[0]), prefix)
                # check registers named with their protection (``level_parity_reg``) belong to the row's unit
                # and a check register named with a path is below the table's unit
                if drawn and kind not in (None, "TMR"):
                    unit = drawn[0].rsplit(".", 1)[0]
                    checks, _ = names_in(cells[1], "")
                    drawn += [f"{unit}.{name}" if "." not in name else
                              (name if name.split(".")[0] in UNITS or not prefix else f"{prefix}.{name}")
                              for name in checks]
                if kind is None:
                    left += dropped
                    left += [(n, f"protection '{cells[1][:40]}' not understood") for n in drawn]
                    continue
                if kind == "TMR":
                    left += [entry for entry in dropped if entry[1] not in PATTERN_REASONS]
                    continue
                data = ("event data" in cells[2].lower() or cells[0].startswith("Data:") or
                        "data register" in cells[1].lower() or cells[1].strip().lower() == "none, data")
                pipeline = "pipeline register" in cells[2].lower() or "pipeline register" in cells[1].lower()
                drawn += [name for name, reason in dropped if reason in PATTERN_REASONS and
                          not any(other.startswith(name + ".") for other in drawn)]
                left += [entry for entry in dropped if entry[1] not in PATTERN_REASONS]
                for name in drawn:
                    if "." not in name:
                        left.append((name, "no unit path"))
                        continue
                    rows.append((name, kind, ("DATA" if data else ("PIPELINE" if pipeline else "CONTROL")),
                                 cells[0][:60]))
        elif [cell.strip().lower() for cell in header[1:2]] == ["bits"]:
            # data registers listed with their bit counts
            for cells in body:
                drawn, dropped = names_in(expand_ranges(cells[0]), prefix)
                drawn += [name for name, reason in dropped if reason in PATTERN_REASONS]
                left += [entry for entry in dropped if entry[1] not in PATTERN_REASONS]
                for name in drawn:
                    if "." in name:
                        rows.append((name, "NONE", "DATA", "data register, " + cells[1].strip()))
        elif "entry and check bits" in header_text:
            for cells in body:
                drawn, dropped = names_in(cells[0], prefix)
                left += dropped
                held = SECDED_DATA.search(cells[0]) is not None
                for name in drawn:
                    kind = "COMPARED" if "compared" in cells[2].lower() else "SECDED"
                    check = "check" in name.rsplit(".", 1)[1]
                    rows.append((name, kind, "DATA" if held and not check else "CONTROL", "check bits"))

    # the paragraph listing control state without check bits, unit by unit
    for paragraph in doc_text.split("\n\n"):
        if not paragraph.startswith("Control state of these units has no check bits"):
            continue
        body = paragraph.split(":", 1)[1]
        body = body.split(". An upset there")[0]
        for part in re.split(r";\s*", body):
            match = re.match(r"\s*in ``(u_[\w.]+)``(.*)", part, re.S)
            if not match:
                continue
            unit, rest = match.group(1), match.group(2)
            if unit in PROSE_SKIP:
                continue
            drawn, dropped = names_in(rest, unit)
            left += dropped
            for name in drawn:
                rows.append((name, "NONE", "CONTROL", "control state without check bits"))
    return rows, left


def flop_pattern(name):
    """A name of the description as a pattern over flop names: a wildcard spans one name part, [*] any index,
    and an instance stands for every flop below it."""
    text = re.escape(name).replace(r"\[\*\]", r"\[\d+\]").replace(r"\*\*", ".+").replace(r"\*", r"[^.]*")
    return re.compile(text + r"(\..+)?")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--doc", type=Path, default=DOC)
    parser.add_argument("--out", type=Path, default=OUT)
    parser.add_argument("--extra", type=Path, default=EXTRA)
    parser.add_argument("--flops", type=Path, help="flop list of scripts/list_flops.py, made afresh when not given")
    parser.add_argument("--check", action="store_true",
                        help="fail only when the table in --out is not what is generated; the control tests fail on "
                             "the flops that no row names")
    parser.add_argument("--pdk-root", default="/opt/pdk")
    args = parser.parse_args()
    rows, left = draw(args.doc.read_text())
    if args.flops is None:
        args.flops = Path("build/flops/crs_top.flops")
        subprocess.run([sys.executable, str(Path(__file__).parent / "list_flops.py"), "--out", str(args.flops),
                        "--pdk-root", args.pdk_root], check=True)
    widths, modules, array_names = {}, {}, set()
    for number, line in enumerate(args.flops.read_text().splitlines(), 1):
        words = line.split()
        if len(words) not in (3, 4) or not words[1].isdigit() or words[3:] not in ([], ["array"]):
            sys.exit(f"{args.flops}:{number}: expected 'name width module' or 'name width module array'")
        widths[words[0]] = int(words[1])
        modules[words[0]] = words[2]
        if words[3:] == ["array"]:
            array_names.add(words[0])
    if not widths:
        sys.exit(f"{args.flops}: no flops")
    rows = expand_modules(rows, left, modules)

    # registers the testbench names where the description gives no name, each with its reason
    excluded = {}
    arrays = set(array_names)
    fields = {}
    if args.extra.exists():
        for number, line in enumerate(args.extra.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if words[0] == "exclude" and len(words) >= 3:
                excluded[words[1]] = " ".join(words[2:])
            elif words[0] == "row" and len(words) >= 4:
                rows.append((words[1], words[2], words[3], "named in " + str(args.extra)))
            elif words[0] == "array" and len(words) == 2:
                arrays.add(words[1])
            elif words[0] == "field" and len(words) == 6 and words[2].isdigit() and words[3].isdigit():
                fields.setdefault(words[1], []).append((int(words[2]), int(words[3]), words[4], words[5]))
            else:
                sys.exit(f"{args.extra}:{number}: expected 'row NAME KIND CLASS', 'field NAME LSB BITS KIND CLASS', "
                         "'array NAME' or 'exclude NAME REASON'")

    # each name, wildcard or instance becomes the flops it names; the first row that names a flop decides it
    needing = [name for name in widths if not COPY_RE.search(name) and not MEMORY_RE.search(name)]
    # a register named in full takes its row over a wildcard or instance that also covers it
    seen = {}
    rows = [row for row in rows if row[0] in widths] + [row for row in rows if row[0] not in widths]
    for name, kind, group, source in rows:
        if name in excluded:
            left.append((name, "excluded: " + excluded[name]))
            continue
        pattern = flop_pattern(name)
        matches = [flop for flop in needing if flop == name or pattern.fullmatch(flop)]
        if not matches:
            left.append((name, "names no flop of the elaborated design"))
        for flop in matches:
            base = flop.rsplit(".", 1)[1]
            group_of = group
            if group == "PIPELINE":
                data = DATA_WORDS.search(base) is not None and "has_" not in base and "valid" not in base
                group_of = "DATA" if data else "CONTROL"
            if flop not in seen:
                seen[flop] = (kind, group_of, source)
            elif group == "DATA" and seen[flop][0] == "NONE":
                # a row that declares data (a table of data registers with their bit counts among them) decides the
                # class of an unprotected register, and a pipeline row's guess from the name does not
                seen[flop] = ("NONE", "DATA", source)
    uncovered = [name for name in needing if name not in seen]

    # a register whose fields differ in protection or class is drawn field by field, and its fields must tile it
    for name, parts in fields.items():
        if name not in widths or name in arrays:
            sys.exit(f"{args.extra}: fields of {name}, which is no register of the elaborated design")
        covered = sorted((lsb, bits) for lsb, bits, _, _ in parts)
        ends = [lsb + bits for lsb, bits in covered]
        if covered[0][0] != 0 or ends[-1] != widths[name] or any(covered[i + 1][0] != ends[i] for i in range(len(ends) - 1)):
            sys.exit(f"{args.extra}: the fields of {name} do not cover its {widths[name]} bits exactly once")
        seen.setdefault(name, (parts[0][2], parts[0][3], "fields"))

    out = ["// generated by scripts/gen_control_table.py from the design description, do not edit",
           "// rows: CTL_ROW(name below crs_top, protection, accepted flags, scope, class)"]
    number = 0
    for name, (kind, group, source) in seen.items():
        scope = "CTL_TRIGGER" if name.startswith(TRIGGER_UNIT + ".") else "CTL_MAIN"
        flags = "CTL_TREE" if name.startswith("u_tree.") else "CTL_UE"
        if name in fields:
            for lsb, bits, field_kind, field_group in sorted(fields[name]):
                out.append(f"      {number}: `CTL_FIELD({name}, {lsb}, {bits}, CTL_{field_kind}, {flags}, {scope}, "
                           f"CTL_{field_group})")
                number += 1
            continue
        macro = "CTL_ARRAY" if name in arrays else "CTL_ROW"
        out.append(f"      {number}: `{macro}({name}, CTL_{kind}, {flags}, {scope}, CTL_{group})")
        number += 1
    out.append("      // not drawn:")
    for name, reason in sorted(set(left)):
        out.append(f"      //   {name}: {reason}")
    out.append(f"      // flops of the elaborated design that no row names ({len(uncovered)}):")
    for name in uncovered:
        out.append(f"      //   {name} ({widths[name]} bits)")
    out.append(f"`define CTL_UNCOVERED {len(uncovered)}")
    text = "\n".join(out) + "\n"
    if args.check:
        if not args.out.exists() or args.out.read_text() != text:
            sys.exit(f"{args.out}: not what the generator gives for this description and design, run it again")
    else:
        args.out.write_text(text)
    counts = {}
    for name, (kind, group, _) in seen.items():
        for field_kind, field_group in ([(part[2], part[3]) for part in fields[name]] if name in fields else [(kind, group)]):
            counts[(field_kind, field_group)] = counts.get((field_kind, field_group), 0) + 1
    print(f"{args.out}: {sum(counts.values())} rows " + ", ".join(f"{k[1].lower()} {k[0].lower()} {v}" for k, v in sorted(counts.items())) +
          f", {len(set(left))} names not drawn")
    if uncovered:
        units = sorted({re.sub(r"\[\d+\]", "[*]", name.rsplit(".", 1)[0]) for name in uncovered})
        print(f"{len(uncovered)} flops of the elaborated design are named by no row, below: " + ", ".join(units))
        if not args.check:
            sys.exit(1)


if __name__ == "__main__":
    main()
