#!/usr/bin/env python3
import re
import sys
from pathlib import Path

project = Path(sys.argv[1])
top = sys.argv[2]

modules = {}
for line in (project / "rtl/crs_top.f").read_text().splitlines():
    line = line.split("//")[0].strip()
    if not line or line.startswith("+"):
        continue
    text = (project / line).read_text()
    text = re.sub(r"//.*", "", text)
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    for name in re.findall(r"^\s*module\s+(\w+)", text, flags=re.M):
        modules[name] = (line, text)

if top not in modules:
    sys.exit(f"unit_files: no module {top} in rtl/crs_top.f")

# modules reached from the top through instantiations
needed = set()
pending = [top]
while pending:
    name = pending.pop()
    if name in needed:
        continue
    needed.add(name)
    text = modules[name][1]
    for child in re.findall(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", text, flags=re.M):
        if child in modules and child not in needed:
            pending.append(child)

# listed in the order of the file list
files = [path for name, (path, _) in modules.items() if name in needed]
print("\n".join(dict.fromkeys(files)))
