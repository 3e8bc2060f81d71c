#!/usr/bin/env python3
import json
import sys
from pathlib import Path

work = Path(sys.argv[1])
metrics = {}
for path in sorted(work.glob("logs/**/*.json")):
    try:
        metrics.update(json.loads(path.read_text()))
    except (ValueError, AttributeError):
        continue

checks = {key: value for key, value in metrics.items()
          if key.startswith("finish__timing__") and key.split("__")[3] == "ws"}
checks.update({key: value for key, value in metrics.items() if key.startswith("detailedroute__route__drc_errors")})
problems = []
if not any("setup" in key for key in checks) or not any("hold" in key for key in checks):
    problems.append("no final setup or hold slack in the flow's metrics")
if "detailedroute__route__drc_errors" not in checks:
    problems.append("no router DRC count in the flow's metrics")
for key, value in sorted(checks.items()):
    bad = value < 0 if "timing" in key else value != 0
    print(f"{'FAIL' if bad else 'ok  '} {key} = {value}")
    if bad:
        problems.append(key)
for problem in problems:
    print(f"FAIL {problem}")
sys.exit(1 if problems else 0)
