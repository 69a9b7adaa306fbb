#!/usr/bin/env python3
"""Summary of a layout run: routed nets, router violations, slack per corner and clock, crossings."""

import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
CLOCKS = ["clk", "adc_clk", "casc_rx_clk"]
CHECKS = ["setup", "hold"]
SECTIONS = ["corners", "clocks", "crossings", "routed nets"]
# Directions in which the design crosses between clocks
CROSSINGS = [("adc_clk", "clk"), ("clk", "adc_clk"), ("casc_rx_clk", "clk"), ("clk", "casc_rx_clk")]
FIGURES = r"worst (\S+) failing (\d+) total (\S+)"
LINES = {
    "corners": re.compile(rf"corner (\S+) (setup|hold) {FIGURES}"),
    "clocks": re.compile(rf"clock (\S+) (\S+) (setup|hold) {FIGURES}"),
    "crossings": re.compile(r"crossing (\S+) (\S+) (\S+) (\S+) (\S+) endpoints (\d+) bounded (\d+) "
                           r"required (\S+) worst (\S+)"),
    "routed nets": re.compile(r"(signal) nets (\d+) unrouted (\d+)|(unrouted) (\S+)"),
}


class Summary:
    def __init__(self):
        self.clean = True

    def fail(self, text):
        print(f"  FAIL {text}")
        self.clean = False

    def slack(self, label, worst, count, total):
        """Print one slack line; a missing or negative slack fails."""
        if worst == "none":
            self.fail(f"{label}: no paths")
            return
        ok = float(worst) >= 0 and int(count) == 0
        print(f"  {label:28s} {float(worst):10.2f} ps  {int(count):6d} failing "
              f"{float(total):10.2f} ps  {'ok' if ok else 'FAIL'}")
        self.clean = self.clean and ok


def read_sections(path, summary):
    """Split the corner report into its sections and refuse any line none of them takes."""
    sections = {}
    current = None
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip():
            continue
        if line.startswith("== "):
            current = line[3:].strip()
            if current not in LINES:
                summary.fail(f"{path.name}:{number}: unknown section '{current}'")
                current = None
            sections.setdefault(current, [])
            continue
        match = LINES[current].fullmatch(line.strip()) if current else None
        if not match:
            summary.fail(f"{path.name}:{number}: unparsed line '{line.strip()}'")
            continue
        sections[current].append(match.groups())
    for name in SECTIONS:
        if name not in sections:
            summary.fail(f"{path.name}: no section '{name}'")
    return sections


def router_violations(work, summary):
    """The router's last violation count in its log, and the entries of its report."""
    logs = sorted(work.glob("logs/*/*/*/5_2_route.log"))
    reports = sorted(work.glob("reports/*/*/*/5_route_drc.rpt"))
    if not logs or not reports:
        summary.fail("router log 5_2_route.log or report 5_route_drc.rpt not found")
        return
    counts = re.findall(r"Number of violations\s*=\s*(\d+)", logs[-1].read_text(errors="replace"))
    entries = reports[-1].read_text(errors="replace").count("violation type")
    if not counts:
        summary.fail(f"no violation count in {logs[-1].name}")
        return
    ok = int(counts[-1]) == 0 and entries == 0
    print(f"  {'router violations':28s} {counts[-1]:>10s} in the log, {entries} in the report  "
          f"{'ok' if ok else 'FAIL'}")
    summary.clean = summary.clean and ok


def crossings(rows, summary):
    """Each crossing must be bounded on every endpoint and meet its bound at every corner."""
    seen = set()
    for corner, source, target, start, end, count, bounded, required, worst in rows:
        seen.add((corner, source, target))
        ok = int(bounded) == int(count) and float(worst) >= 0
        print(f"  crossing {corner} {source} -> {target} {start} -> {end}: {int(count)} endpoints, "
              f"{int(bounded)} bounded, required {float(required):.1f} ps, worst {float(worst):.2f} ps  "
              f"{'ok' if ok else 'FAIL'}")
        summary.clean = summary.clean and ok
    for corner in CORNERS:
        for source, target in CROSSINGS:
            if (corner, source, target) not in seen:
                summary.fail(f"crossing {corner} {source} -> {target}: no paths reported")


def main():
    work = Path(sys.argv[1] if len(sys.argv) > 1 else "build/pnr")
    summary = Summary()
    print(f"layout summary of {work}")
    found = sorted(work.glob("reports/*/*/*/6_corners.rpt"))
    if not found:
        summary.fail(f"no corner report 6_corners.rpt under {work}/reports")
        router_violations(work, summary)
        print("layout is NOT clean")
        return 1
    sections = read_sections(found[-1], summary)

    # Routed nets
    nets = [row for row in sections.get("routed nets", []) if row[0] == "signal"]
    if len(nets) != 1:
        summary.fail("routed nets: expected one 'signal nets' line")
    else:
        total, unrouted = int(nets[0][1]), int(nets[0][2])
        ok = total > 0 and unrouted == 0
        print(f"  {'signal nets routed':28s} {total - unrouted:10d} of {total}  {'ok' if ok else 'FAIL'}")
        summary.clean = summary.clean and ok
    for row in sections.get("routed nets", []):
        if row[3]:
            print(f"  unrouted {row[4]}")

    router_violations(work, summary)

    # Slack per corner, then per corner and clock
    corners = {(corner, check): rest for corner, check, *rest in sections.get("corners", [])}
    clocks = {(corner, clock, check): rest
              for corner, clock, check, *rest in sections.get("clocks", [])}
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in corners:
                summary.fail(f"{corner} {check}: not reported")
            else:
                summary.slack(f"{corner} {check}", *corners[(corner, check)])
            for clock in CLOCKS:
                if (corner, clock, check) not in clocks:
                    summary.fail(f"{corner} {check} {clock}: not reported")
                else:
                    summary.slack(f"{corner} {check} {clock}", *clocks[(corner, clock, check)])

    crossings(sections.get("crossings", []), summary)

    print("layout is clean" if summary.clean else "layout is NOT clean")
    return 0 if summary.clean else 1


if __name__ == "__main__":
    sys.exit(main())
