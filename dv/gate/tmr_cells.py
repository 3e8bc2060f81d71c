#!/usr/bin/env python3
"""Write the TMR copy hooks of a unit's gate-level test from its routed netlist.

The routed netlist is flat, and its register cells carry a suffix that synthesis chooses, so the
cells of every TMR copy are read from the netlist rather than written into the wrapper. For each
TMR word the output holds the copies' register bits as wires, and a scope under the word's RTL
name whose word_reg follows the netlist and takes the testbench's flips. A word that lacks a copy
or a bit, or whose name is no plain identifier, stops the script with an error.
"""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# flip-flops only, because the tie cells of their resets carry the register's name too
CELL = re.compile(r"^ sg13g2_(?:sdf|df)\w+ \\((\S+)\.g_copy\[(\d)\]\.u_copy/word_reg\[(\d+)\]\S*) +\(")
WORD_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")
COPIES = 3


def read_cells(path):
    # register cells of every TMR copy, by word, copy and bit
    words = defaultdict(lambda: defaultdict(dict))
    with open(path) as netlist:
        for line in netlist:
            match = CELL.match(line)
            if not match:
                continue
            cell, word, copy, bit = match.group(1), match.group(2), int(match.group(3)), int(match.group(4))
            if bit in words[word][copy]:
                sys.exit(f"tmr_cells: two cells for {word} copy {copy} bit {bit}")
            words[word][copy][bit] = cell
    if not words:
        sys.exit(f"tmr_cells: no TMR copy register in {path}")
    return words


def word_width(word, copies):
    if sorted(copies) != list(range(COPIES)):
        sys.exit(f"tmr_cells: {word} has copies {sorted(copies)}")
    width = len(copies[0])
    for copy in range(COPIES):
        if sorted(copies[copy]) != list(range(width)):
            sys.exit(f"tmr_cells: {word} copy {copy} has bits {sorted(copies[copy])}")
    return width


def word_lines(instance, word, copies):
    if not WORD_NAME.match(word):
        sys.exit(f"tmr_cells: {word} is no plain name, so it gets no scope")
    width = word_width(word, copies)
    pins = [[f"{instance}.\\{copies[copy][bit]} .Q" for bit in range(width)] for copy in range(COPIES)]
    lines = [f"  // {word}, {width} bits a copy", ""]
    lines.append(f"  wire [{width - 1}:0] gate_{word}_copy[0:{COPIES - 1}];")
    for copy in range(COPIES):
        lines.append(f"  assign gate_{word}_copy[{copy}] = {{")
        lines += [f"      {pin}," for pin in reversed(pins[copy][1:])]
        lines.append(f"      {pins[copy][0]}")
        lines.append("  };")
    lines += ["", f"  task automatic gate_{word}_hold(input int copy, input int index, input logic value);"]
    lines.append("    case (copy)")
    for copy in range(COPIES):
        lines += [f"      {copy}:", "        case (index)"]
        for bit in range(width):
            pin = pins[copy][bit]
            lines.append(f"          {bit}: if (value) force {pin} = 1'b1; else force {pin} = 1'b0;")
        lines += ["          default: ;", "        endcase"]
    lines += ["      default: ;", "    endcase", "  endtask", ""]
    lines.append(f"  task automatic gate_{word}_release(input int copy, input int index);")
    lines.append("    case (copy)")
    for copy in range(COPIES):
        lines += [f"      {copy}:", "        case (index)"]
        lines += [f"          {bit}: release {pins[copy][bit]};" for bit in range(width)]
        lines += ["          default: ;", "        endcase"]
    lines += ["      default: ;", "    endcase", "  endtask", ""]
    # the scope of the RTL's copy registers: a write holds the differing bits of the netlist copy
    # until the falling edge after the next rising one, by which time the voter has refreshed the
    # copy's register cells
    lines += [
        f"  if (1) begin : {word}",
        f"    for (genvar copy = 0; copy < {COPIES}; copy++) begin : g_copy",
        "      if (1) begin : u_copy",
        f"        logic [{width - 1}:0] word_reg;",
        f"        logic [{width - 1}:0] held = '0;",
        "        logic release_due = 1'b0;",
        "",
        f"        always @(gate_{word}_copy[copy]) word_reg = gate_{word}_copy[copy];",
        "",
        "        always @(word_reg)",
        f"          for (int index = 0; index < {width}; index++)",
        f"            if (word_reg[index] !== gate_{word}_copy[copy][index]) begin",
        f"              gate_{word}_hold(copy, index, word_reg[index]);",
        "              held[index] = 1'b1;",
        "            end",
        "",
        "        always @(posedge clk) release_due = |held;",
        "",
        "        always @(negedge clk)",
        "          if (release_due) begin",
        f"            for (int index = 0; index < {width}; index++)",
        f"              if (held[index]) gate_{word}_release(copy, index);",
        "            held = '0;",
        "            release_due = 1'b0;",
        "          end",
        "      end",
        "    end",
        "  end",
        "",
    ]
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("instance", help="instance name of the routed netlist in the wrapper")
    parser.add_argument("output")
    args = parser.parse_args()

    words = read_cells(args.netlist)
    lines = [f"  // generated by dv/gate/tmr_cells.py from {args.netlist}, do not edit", ""]
    for word in sorted(words):
        lines += word_lines(args.instance, word, words[word])
    Path(args.output).write_text("\n".join(lines))


if __name__ == "__main__":
    main()
