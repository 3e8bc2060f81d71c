#!/usr/bin/env python3
"""List every flop and register array of the elaborated crs_top, one "name width module" line each ("array" after an
array), the module being the one whose source holds the register."""
import argparse
import json
import subprocess
import sys
from pathlib import Path

FILE_LIST = Path("rtl/crs_top.f")
MACRO_MODELS = ["ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_2048x64_c2_bm_bist.v",
                "ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v"]


def elaborate(pdk_root, work):
    """Elaborate with slang, keep the processes' flops apart ($dff only) and write the netlist as JSON."""
    sources = [line.strip() for line in FILE_LIST.read_text().splitlines()
               if line.strip() and not line.startswith("+") and not line.startswith("//")]
    models = " ".join(f"-v {pdk_root}/{model}" for model in MACRO_MODELS)
    netlist = work / "crs_top.json"
    script = (f"plugin -i slang; read_slang -I rtl --top crs_top {' '.join(sources)} {models}; "
              f"proc; opt_clean; write_json {netlist}")
    result = subprocess.run(["yosys", "-q", "-l", str(work / "yosys.log"), "-p", script],
                            capture_output=True, text=True)
    if result.returncode != 0 or not netlist.exists():
        sys.exit(f"list_flops: elaboration failed, see {work / 'yosys.log'}\n{result.stderr[-2000:]}")
    return json.loads(netlist.read_text())["modules"]["crs_top"]


def source_module(cell):
    """The module that holds a register, from the source file of its process ("rtl/crs_scrub.v:40.3")."""
    source = cell.get("attributes", {}).get("src", "")
    return Path(source.split(":", 1)[0]).stem or "unknown"


def flops(module):
    """Flops by the name of the register they belong to, register arrays with their total width, and the module of
    each."""
    names = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name"):
            continue
        for bit in net["bits"]:
            if isinstance(bit, int):
                names.setdefault(bit, []).append(name)
    widths = {}
    modules = {}
    arrays = set()
    for cell_name, cell in module["cells"].items():
        if cell["type"] not in ("$dff", "$sdff", "$dffe", "$sdffe", "$adff", "$aldff"):
            if "dff" in cell["type"]:
                sys.exit(f"list_flops: unexpected flop type {cell['type']}")
            continue
        # the register the process drives, where it is a whole net of its own (an output port is named below the
        # module that holds it, not by the net it drives in the parent)
        driver = cell_name[len("$driver$"):] if cell_name.startswith("$driver$") else None
        for bit in cell["connections"]["Q"]:
            if bit not in names:
                sys.exit(f"list_flops: a flop bit of {cell['type']} drives no named net")
            if driver in names[bit]:
                name = driver
            else:
                # the register's own name ends in _reg where it has one, else the shortest name
                name = sorted(names[bit], key=lambda n: (not n.endswith("_reg"), len(n), n))[0]
            widths[name] = widths.get(name, 0) + 1
            modules[name] = source_module(cell)
    for name, memory in module.get("memories", {}).items():
        if name.startswith("$"):
            continue
        widths[name] = memory["width"] * memory["size"]
        modules[name] = source_module(memory)
        arrays.add(name)
    return widths, modules, arrays


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=Path("build/flops/crs_top.flops"))
    parser.add_argument("--pdk-root", default="/opt/pdk")
    args = parser.parse_args()
    args.out.parent.mkdir(parents=True, exist_ok=True)
    widths, modules, arrays = flops(elaborate(args.pdk_root, args.out.parent))
    args.out.write_text("".join(f"{name} {widths[name]} {modules[name]}{' array' if name in arrays else ''}\n"
                                for name in sorted(widths)))
    print(f"{args.out}: {len(widths)} registers, {sum(widths.values())} bits")


if __name__ == "__main__":
    main()
