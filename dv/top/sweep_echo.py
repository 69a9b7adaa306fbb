#!/usr/bin/env python3
"""Strong-echo window sweep over the second path's phase, noise draws and branch counts."""

import argparse
import re
import sys
from pathlib import Path

from sweep_run import (ROOT, add_clock_options, clock_corners, clock_plusargs, corner_tag, first_within,
                       parse_list, read_symbols, run_points)

CASE = ("--mode 2k --guard 1/4 --branches {branches} --channel static-two-path --path-delay {delay:g} "
        "--path-gain {gain:g} --path-phase {phase} --branch-phases --snr {snr:g} --symbols {symbols} "
        "--seed {draw}")
LINE = re.compile(r"^echo_first_path: symbol sent (\d+) \(index \d+, tx (\d+)\): MER\s+(-?[\d.]+) dB, "
                  r"ideal MRC\s+(-?[\d.]+) dB")
SETTLED = re.compile(r"^echo_first_path: settled (-?[\d.]+) dB, ideal MRC (-?[\d.]+) dB")
SYMBOL_CYCLES = 2560 * 360e6 / (64e6 / 7)
MOVED_DB = 3.0


def report_csi(points, folder, bound, settled):
    """CSI and BRANCHn_MER against their truth while the window is on the echo and after it leaves."""
    width = max(len(point[0]) for point in points)
    print(f"{'run':{width}s}  moved at  CSI: on echo  from  BRANCHn_MER: on echo  from")
    after = {}
    for name, branches, _, _ in points:
        rows, _ = read_symbols(ROOT / folder / "test" / name / "sim.log", name)
        if not rows:
            print(f"{name:{width}s}  no result")
            continue

        # Take the window as moved from the first symbol sent within MOVED_DB of the settled MER
        level = settled.get(name)
        if level is None:
            level = sorted(row.mer for row in rows[-4:])[len(rows[-4:]) // 2]
        moved = next((row.sent for row in rows if row.mer >= level - MOVED_DB), rows[-1].sent + 1)
        on_echo = [row for row in rows if row.sent < moved]
        csi_echo = min((row.csi for row in on_echo), default=None)
        mer_echo = min((error for row in on_echo for error in row.mer_errors()), default=None)
        csi_from = first_within([(row.sent, [row.csi]) for row in rows], bound)
        mer_from = first_within([(row.sent, row.mer_errors()) for row in rows if row.readings], bound)
        print(f"{name:{width}s}  {moved:8d}  "
              f"{'-' if csi_echo is None else f'{csi_echo:.2f}':>12s}  {csi_from or 'never':>4}  "
              f"{'-' if mer_echo is None else f'{mer_echo:.2f}':>20s}  {mer_from or 'never':>4}", flush=True)
        tail = [row for row in rows if row.sent >= moved]
        print("  CSI from the move: " + " ".join(f"{row.sent}:{row.csi:.2f}" for row in tail))
        if any(row.readings for row in tail):
            print("  BRANCHn_MER from the move: " +
                  " ".join(f"{row.sent}:{min(row.mer_errors()):.2f}" for row in tail if row.readings))
        for count, row in enumerate(tail):
            after.setdefault((branches, count), []).append(row.csi)

    # Lowest CSI error at each symbol sent from the move
    for branches in sorted({key[0] for key in after}):
        counts = sorted(key[1] for key in after if key[0] == branches)
        print(f"sweep: {branches} branches, lowest CSI error at 0, 1, ... symbols sent after the move: " +
              " ".join(f"{min(after[(branches, count)]):.2f}" for count in counts))
    print(f"sweep: the window has moved from the first symbol sent within {MOVED_DB:g} dB of the settled MER, "
          "on echo is before it, from is the symbol sent from which every error stays within the bound, "
          "errors in dB")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--phases", default="0:360:30", help="START:STOP:STEP in degrees")
    parser.add_argument("--draws", type=int, default=3, help="noise and phase draws per point")
    parser.add_argument("--branches", default="1,4", help="branch counts, comma separated")
    parser.add_argument("--delay", type=float, default=256, help="second path delay in samples")
    parser.add_argument("--gain", type=float, default=6, help="second path power over the first, dB")
    parser.add_argument("--snr", type=float, default=22)
    parser.add_argument("--symbols", type=int, default=50, help="symbols per case")
    parser.add_argument("--check", type=int, default=13, help="symbols sent checked from the settling point")
    parser.add_argument("--bound", type=float, default=1.0, help="CSI and BRANCHn_MER bound in dB")
    add_clock_options(parser)
    parser.add_argument("--jobs", type=int, default=2, help="simulations at once")
    parser.add_argument("--build", default="build", help="build folder, relative to the root")
    parser.add_argument("--sim", default=None, help="simulator, as make test's SIM")
    args = parser.parse_args()

    start, stop, step = (int(v) for v in args.phases.split(":"))
    folder = Path(args.build) / "sweep_echo"

    # Run one case per point
    points = []
    cases = []
    watchdog = int(args.symbols * SYMBOL_CYCLES * 1.3)
    for branches in parse_list(args.branches):
        for corner in clock_corners(args):
            for phase in range(start, stop, step):
                for draw in range(1, args.draws + 1):
                    name = (f"echo_first_path_sweep_s{args.snr:g}_n{args.symbols}_b{branches}_"
                            f"{corner_tag(corner)}_p{phase:03d}_d{draw}")
                    text = CASE.format(branches=branches, delay=args.delay, gain=args.gain, phase=phase,
                                       snr=args.snr, symbols=args.symbols, draw=draw)
                    cases.append((name, branches, text, f"+check_symbols={args.check} +read_mer "
                                  f"{clock_plusargs(corner)} +watchdog={watchdog} +timeout=1200"))
                    points.append((name, branches, phase, draw))
    run_points(folder, cases, args.jobs, args.sim)

    # Read each run's worst MER from the settling point on and its settled MER
    rows = []
    settled_mer = {}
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
        settled_mer[name] = settled[0][0]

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
    report_csi(points, folder, args.bound, settled_mer)
    if missing:
        print(f"sweep: {missing} runs gave no result", file=sys.stderr)
    return 1 if missing or any(row[6] != "pass" for row in rows) else 0


if __name__ == "__main__":
    sys.exit(main())
