#!/usr/bin/env python3
"""Write the TMR copy and voted synchronizer hooks of a unit's gate-level test from its routed netlist.

The routed netlist is flat, and its register cells carry a suffix that synthesis chooses, so the
register cells of every TMR copy (crs_tmr_word) and of every voted synchronizer (crs_sync_vote) are
read from the netlist rather than written into the wrapper. For each word or synchronizer the output
holds the three copies' register bits as wires, and a scope under its RTL name whose registers
(word_reg, or meta_reg and sync_reg) follow the netlist and take the testbench's flips. A word or
synchronizer that lacks a copy, a register or a bit, or whose name is no plain identifier, stops the
script with an error.
"""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# Flip-flops only, because the tie cells of their resets carry the register's name too. Each kind
# gives the generate loop and the instance inside it, and the registers of that instance.
KINDS = {
    "tmr": ("g_copy", "u_copy", ("word_reg",)),
    "sync": ("g_sync", "u_sync", ("meta_reg", "sync_reg")),
}
CELL = re.compile(
    r"^ sg13g2_(?:sdf|df)\w+ \\((\S+)\.(g_copy|g_sync)\[(\d)\]\.(u_copy|u_sync)/(\w+?)(?:\[(\d+)\])?(?:\$\S*)?) +\("
)
SCOPE_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")
COPIES = 3


def read_cells(path):
    # register cells by scope, then register, copy and bit
    scopes = {}
    with open(path) as netlist:
        for line in netlist:
            match = CELL.match(line)
            if not match:
                continue
            cell, scope, loop, copy, inner, register, bit = match.groups()
            kind = next((name for name, (kind_loop, kind_inner, _) in KINDS.items()
                         if (kind_loop, kind_inner) == (loop, inner)), None)
            if kind is None or register not in KINDS[kind][2]:
                continue
            if scope in scopes and scopes[scope][0] != kind:
                sys.exit(f"tmr_cells: {scope} holds both TMR copies and synchronizers")
            registers = scopes.setdefault(scope, (kind, defaultdict(lambda: defaultdict(dict))))[1]
            copy, bit = int(copy), int(bit or 0)
            if bit in registers[register][copy]:
                sys.exit(f"tmr_cells: two cells for {scope} {register} copy {copy} bit {bit}")
            registers[register][copy][bit] = cell
    if not any(kind == "tmr" for kind, _ in scopes.values()):
        sys.exit(f"tmr_cells: no TMR copy register in {path}")
    return scopes


def register_width(scope, register, copies):
    if sorted(copies) != list(range(COPIES)):
        sys.exit(f"tmr_cells: {scope} {register} has copies {sorted(copies)}")
    width = len(copies[0])
    for copy in range(COPIES):
        if sorted(copies[copy]) != list(range(width)):
            sys.exit(f"tmr_cells: {scope} {register} copy {copy} has bits {sorted(copies[copy])}")
    return width


def register_lines(name, pins, width):
    # the copies as wires, and tasks that force and release one bit of one copy
    lines = [f"  wire [{width - 1}:0] {name}[0:{COPIES - 1}];"]
    for copy in range(COPIES):
        lines.append(f"  assign {name}[{copy}] = {{")
        lines += [f"      {pin}," for pin in reversed(pins[copy][1:])]
        lines.append(f"      {pins[copy][0]}")
        lines.append("  };")
    lines += ["", f"  task automatic {name}_hold(input int copy, input int index, input logic value);"]
    lines.append("    case (copy)")
    for copy in range(COPIES):
        lines += [f"      {copy}:", "        case (index)"]
        for bit in range(width):
            pin = pins[copy][bit]
            lines.append(f"          {bit}: if (value) force {pin} = 1'b1; else force {pin} = 1'b0;")
        lines += ["          default: ;", "        endcase"]
    lines += ["      default: ;", "    endcase", "  endtask", ""]
    lines.append(f"  task automatic {name}_release(input int copy, input int index);")
    lines.append("    case (copy)")
    for copy in range(COPIES):
        lines += [f"      {copy}:", "        case (index)"]
        lines += [f"          {bit}: release {pins[copy][bit]};" for bit in range(width)]
        lines += ["          default: ;", "        endcase"]
    lines += ["      default: ;", "    endcase", "  endtask", ""]
    return lines


def follower_lines(name, register, width):
    # A write by the testbench holds the differing bits of the netlist copy until the falling edge
    # after the next rising one, by which time the copy's register cells have taken their next value.
    return [
        f"        logic [{width - 1}:0] {register};",
        f"        logic [{width - 1}:0] {register}_held = '0;",
        f"        logic {register}_due = 1'b0;",
        "",
        f"        always @({name}[copy]) {register} = {name}[copy];",
        "",
        f"        always @({register})",
        f"          for (int index = 0; index < {width}; index++)",
        f"            if ({register}[index] !== {name}[copy][index]) begin",
        f"              {name}_hold(copy, index, {register}[index]);",
        f"              {register}_held[index] = 1'b1;",
        "            end",
        "",
        f"        always @(posedge clk) {register}_due = |{register}_held;",
        "",
        "        always @(negedge clk)",
        f"          if ({register}_due) begin",
        f"            for (int index = 0; index < {width}; index++)",
        f"              if ({register}_held[index]) {name}_release(copy, index);",
        f"            {register}_held = '0;",
        f"            {register}_due = 1'b0;",
        "          end",
        "",
    ]


def scope_lines(instance, scope, kind, registers):
    if not SCOPE_NAME.match(scope):
        sys.exit(f"tmr_cells: {scope} is no plain name, so it gets no scope")
    loop, inner, names = KINDS[kind]
    missing = [register for register in names if register not in registers]
    if missing:
        sys.exit(f"tmr_cells: {scope} has no cells for {', '.join(missing)}")
    lines = []
    followers = []
    for register in names:
        width = register_width(scope, register, registers[register])
        pins = [[f"{instance}.\\{registers[register][copy][bit]} .Q" for bit in range(width)]
                for copy in range(COPIES)]
        name = f"gate_{scope}_{register}"
        lines += [f"  // {scope} {register}, {width} bit{'s' if width > 1 else ''} a copy", ""]
        lines += register_lines(name, pins, width)
        followers += follower_lines(name, register, width)
    lines += [
        f"  if (1) begin : {scope}",
        f"    for (genvar copy = 0; copy < {COPIES}; copy++) begin : {loop}",
        f"      if (1) begin : {inner}",
    ]
    lines += followers[:-1]
    lines += ["      end", "    end", "  end", ""]
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("instance", help="instance name of the routed netlist in the wrapper")
    parser.add_argument("output")
    args = parser.parse_args()

    scopes = read_cells(args.netlist)
    lines = [f"  // generated by dv/gate/tmr_cells.py from {args.netlist}, do not edit", ""]
    for scope in sorted(scopes):
        kind, registers = scopes[scope]
        lines += scope_lines(args.instance, scope, kind, registers)
    Path(args.output).write_text("\n".join(lines))


if __name__ == "__main__":
    main()
