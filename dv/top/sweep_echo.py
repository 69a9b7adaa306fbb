#!/usr/bin/env python3
"""Strong-echo window sweep over the second path's phase, noise draws and branch counts."""

import argparse
import re
import sys
from pathlib import Path

from sweep_run import ROOT, parse_list, run_points

CASE = ("--mode 2k --guard 1/4 --branches {branches} --channel static-two-path --path-delay {delay:g} "
        "--path-gain {gain:g} --path-phase {phase} --branch-phases --snr {snr:g} --symbols 50 "
        "--seed {draw}")
LINE = re.compile(r"^echo_first_path: symbol sent (\d+) \(index \d+, tx (\d+)\): MER\s+(-?[\d.]+) dB, "
                  r"ideal MRC\s+(-?[\d.]+) dB")
SETTLED = re.compile(r"^echo_first_path: settled (-?[\d.]+) dB, ideal MRC (-?[\d.]+) dB")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--phases", default="0:360:30", help="START:STOP:STEP in degrees")
    parser.add_argument("--draws", type=int, default=3, help="noise and phase draws per point")
    parser.add_argument("--branches", default="1,4", help="branch counts, comma separated")
    parser.add_argument("--delay", type=float, default=256, help="second path delay in samples")
    parser.add_argument("--gain", type=float, default=6, help="second path power over the first, dB")
    parser.add_argument("--snr", type=float, default=22)
    parser.add_argument("--jobs", type=int, default=2, help="simulations at once")
    parser.add_argument("--build", default="build", help="build folder, relative to the root")
    parser.add_argument("--sim", default=None, help="simulator, as make test's SIM")
    args = parser.parse_args()

    start, stop, step = (int(v) for v in args.phases.split(":"))
    folder = Path(args.build) / "sweep_echo"

    # Run one case per point
    points = []
    cases = []
    for branches in parse_list(args.branches):
        for phase in range(start, stop, step):
            for draw in range(1, args.draws + 1):
                name = f"echo_first_path_sweep_b{branches}_p{phase:03d}_d{draw}"
                text = CASE.format(branches=branches, delay=args.delay, gain=args.gain, phase=phase,
                                   snr=args.snr, draw=draw)
                cases.append((name, branches, text, "+check_symbols=13 +watchdog=6500000 +timeout=1200"))
                points.append((name, branches, phase, draw))
    run_points(folder, cases, args.jobs, args.sim)

    # Read each run's worst MER from the settling point on and its settled MER
    rows = []
    missing = 0
    for name, branches, phase, draw in points:
        log = ROOT / folder / "test" / name / "sim.log"
        text = log.read_text(errors="replace") if log.exists() else ""
        lines = text.splitlines()
        checked = [float(m.group(3)) for m in map(LINE.match, lines) if m]
        settled = [(float(m.group(1)), float(m.group(2))) for m in map(SETTLED.match, lines) if m]
        passed = f"PASS {name}" in text
        if not checked or not settled:
            missing += 1
            rows.append((branches, phase, draw, None, None, None, "no result"))
            continue
        rows.append((branches, phase, draw, min(checked), settled[0][0], settled[0][1],
                     "pass" if passed else "fail"))

    # Report every point and a summary per branch count
    print("branches phase draw  worst MER  settled  ideal MRC  result")
    for branches, phase, draw, worst, settled, ideal, result in rows:
        if worst is None:
            figures = f"{'-':>9}  {'-':>7}  {'-':>9}"
        else:
            figures = f"{worst:9.2f}  {settled:7.2f}  {ideal:9.2f}"
        print(f"{branches:8d} {phase:5d} {draw:4d}  {figures}  {result}")
    for branches in parse_list(args.branches):
        mine = [row for row in rows if row[0] == branches]
        failed = [row for row in mine if row[6] != "pass"]
        print(f"sweep: {branches} branches: {len(mine) - len(failed)} of {len(mine)} pass")
    if missing:
        print(f"sweep: {missing} runs gave no result", file=sys.stderr)
    return 1 if missing or any(row[6] != "pass" for row in rows) else 0


if __name__ == "__main__":
    sys.exit(main())
