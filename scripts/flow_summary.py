#!/usr/bin/env python3
"""Summary of a layout run: timing, router DRC, routed nets and area."""

import json
import re
import sys
from pathlib import Path

# Metric name endings and what a clean run needs of them
CHECKS = [
    ("timing__setup__ws", "setup worst slack", lambda value: value >= 0),
    ("timing__setup__tns", "setup total negative slack", lambda value: value >= 0),
    ("timing__hold__ws", "hold worst slack", lambda value: value >= 0),
    ("timing__hold__tns", "hold total negative slack", lambda value: value >= 0),
    ("route__drc_errors", "router DRC violations", lambda value: value == 0),
    ("route__net", "routed nets", None),
    ("route__net__special", "special nets", None),
    ("antenna__violating__nets", "antenna violations", lambda value: value == 0),
    ("design__instance__area", "cell area", None),
    ("design__instance__count", "instances with fill", None),
]


def read_metrics(logs):
    """Merge the flow's metric files, later steps over earlier ones."""
    metrics = {}
    for path in sorted(logs.rglob("*.json")):
        try:
            data = json.loads(path.read_text())
        except (OSError, ValueError):
            continue
        if isinstance(data, dict):
            metrics.update({key: value for key, value in data.items()
                            if isinstance(value, (int, float))})
    return metrics


def latest_value(metrics, ending):
    """The value of the last flow stage that reports this metric."""
    order = ["floorplan", "globalplace", "detailedplace", "cts", "globalroute",
             "detailedroute", "finish"]
    best = None
    for key, value in metrics.items():
        if not key.endswith(ending) or "__iter:" in key:
            continue
        stage = key.split("__")[0]
        rank = order.index(stage) if stage in order else -1
        if best is None or rank > best[0]:
            best = (rank, key, value)
    return best


def main():
    work = Path(sys.argv[1] if len(sys.argv) > 1 else "build/pnr")
    logs = work / "logs"
    if not logs.exists():
        print(f"no flow logs under {work}")
        return 1
    print(f"layout summary for {work}")
    metrics = read_metrics(logs)
    clean = True
    for ending, label, rule in CHECKS:
        found = latest_value(metrics, ending)
        if not found:
            print(f"  {label:28s} not reported")
            if rule:
                clean = False
            continue
        _, key, value = found
        verdict = ""
        if rule:
            ok = rule(value)
            clean = clean and ok
            verdict = "ok" if ok else "FAIL"
        print(f"  {label:28s} {value:<14g} {verdict:4s} ({key})")

    # The router's own count, in case no metric file has it
    route_logs = sorted(logs.rglob("5_2_route.log"))
    if route_logs:
        counts = re.findall(r"Number of violations\s*=\s*(\d+)",
                            route_logs[-1].read_text(errors="replace"))
        if counts:
            print(f"  {'router log violations':28s} {counts[-1]}")
            clean = clean and int(counts[-1]) == 0
    print("layout is clean" if clean else "layout is NOT clean")
    return 0 if clean else 1


if __name__ == "__main__":
    sys.exit(main())
