#!/usr/bin/env python3
import json
import sys
from pathlib import Path

work = Path(sys.argv[1])
unit = sys.argv[2]
corners = ("slow", "fast")
logs = work / "logs" / "ihp-sg13g2" / unit / "base"
reports = work / "reports" / "ihp-sg13g2" / unit / "base"
problems = []


def load_metrics(name):
    path = logs / name
    if not path.is_file():
        problems.append(f"{path} missing")
        return {}
    return json.loads(path.read_text())


route = load_metrics("5_2_route.json")
final = load_metrics("6_report.json")

# per-corner slack and unrouted nets come from the final report hook
figures = {}
figures_path = reports / "6_pnr_figures.rpt"
if figures_path.is_file():
    for line in figures_path.read_text().splitlines():
        words = line.split()
        try:
            if len(words) == 3 and words[0] in ("setup_slack", "hold_slack"):
                figures[(words[0], words[1])] = float(words[2])
            elif len(words) == 2 and words[0] == "unrouted_nets":
                figures[("unrouted_nets", None)] = int(words[1])
            else:
                raise ValueError
        except ValueError:
            problems.append(f"unparsed line in {figures_path}: {line!r}")
else:
    problems.append(f"{figures_path} missing")

checks = []
for corner in corners:
    for kind in ("setup_slack", "hold_slack"):
        checks.append((f"{kind} {corner}", figures.get((kind, corner)), lambda value: value >= 0))
checks.append(("unrouted nets", figures.get(("unrouted_nets", None)), lambda value: value == 0))
checks.append(("router DRC violations", route.get("detailedroute__route__drc_errors"), lambda value: value == 0))
checks.append(("routed nets", route.get("detailedroute__route__net"), lambda value: value > 0))
checks.append(("setup slack, all corners", final.get("finish__timing__setup__ws"), lambda value: value >= 0))
checks.append(("hold slack, all corners", final.get("finish__timing__hold__ws"), lambda value: value >= 0))

for name, value, good in checks:
    if value is None:
        problems.append(f"{name}: no figure")
        continue
    passed = good(value)
    print(f"{'ok  ' if passed else 'FAIL'} {name} = {value}")
    if not passed:
        problems.append(name)

for name in ("finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell",
             "finish__design__instance__utilization"):
    if name in final:
        print(f"     {name} = {final[name]}")
    else:
        problems.append(f"{name}: no figure")

for problem in problems:
    print(f"FAIL {problem}")
sys.exit(1 if problems else 0)
