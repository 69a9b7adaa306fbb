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


STAGES = ["floorplan", "globalplace", "detailedplace", "cts", "globalroute",
          "detailedroute", "finish"]
FINAL_RANK = STAGES.index("detailedroute")


def latest_value(metrics, ending):
    """The value of the last flow stage that reports this metric."""
    order = STAGES
    best = None
    for key, value in metrics.items():
        if not key.endswith(ending) or "__iter:" in key:
            continue
        stage = key.split("__")[0]
        rank = order.index(stage) if stage in order else -1
        if best is None or rank > best[0]:
            best = (rank, key, value)
    return best


CORNERS = ["WC", "BC"]
CORNER_LINE = re.compile(
    r"^corner (\S+) (setup|hold) worst (\S+) failing (\d+) total (\S+)$", re.M)
NETS_LINE = re.compile(r"^signal nets (\d+) unrouted (\d+)$", re.M)


def corner_summary(reports):
    """Print slack per corner and routed nets from the final corner report."""
    found = sorted(reports.rglob("6_corners.rpt"))
    if not found:
        print(f"  corner report (6_corners.rpt)  not found under {reports}")
        return False
    text = found[-1].read_text(errors="replace")
    clean = True
    figures = {(corner, check): (worst, int(count), float(total))
               for corner, check, worst, count, total in CORNER_LINE.findall(text)}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            label = f"{corner} {check} worst slack"
            if (corner, check) not in figures:
                print(f"  {label:28s} not reported")
                clean = False
                continue
            worst, count, total = figures[(corner, check)]
            if worst == "none":
                print(f"  {label:28s} {'no paths':14s} FAIL")
                clean = False
                continue
            ok = float(worst) >= 0 and count == 0
            clean = clean and ok
            print(f"  {label:28s} {float(worst):<14g} {'ok' if ok else 'FAIL':4s} "
                  f"({count} failing endpoints, total {total:g} ps)")
    nets = NETS_LINE.search(text)
    if not nets:
        print(f"  {'routed nets':28s} not reported")
        return False
    total, unrouted = int(nets.group(1)), int(nets.group(2))
    ok = total > 0 and unrouted == 0
    print(f"  {'signal nets routed':28s} {total - unrouted} of {total:<9d} {'ok' if ok else 'FAIL'}")
    return clean and ok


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
        rank, key, value = found
        verdict = ""
        # A verdict needs the figure of the finished layout
        if rule and rank < FINAL_RANK:
            print(f"  {label:28s} {value:<14g} FAIL (only {key}, the layout is not finished)")
            clean = False
            continue
        if rule:
            ok = rule(value)
            clean = clean and ok
            verdict = "ok" if ok else "FAIL"
        print(f"  {label:28s} {value:<14g} {verdict:4s} ({key})")

    # The router's own count, in case no metric file has it
    route_logs = sorted(logs.rglob("5_2_route.log"))
    counts = []
    if route_logs:
        counts = re.findall(r"Number of violations\s*=\s*(\d+)",
                            route_logs[-1].read_text(errors="replace"))
    if counts:
        print(f"  {'router log violations':28s} {counts[-1]}")
        clean = clean and int(counts[-1]) == 0
    else:
        print(f"  {'router log violations':28s} not found")
        clean = False

    # Slack at each corner and nets left without wires
    clean = corner_summary(work / "reports") and clean
    print("layout is clean" if clean else "layout is NOT clean")
    return 0 if clean else 1


if __name__ == "__main__":
    sys.exit(main())
