#!/usr/bin/env python3
"""Mean CSI against its truth after a lock or after a blanked impulse, over many cases."""

import argparse
import re
import sys
from pathlib import Path

from sweep_run import ROOT, parse_list, run_points

sys.path.insert(0, str(ROOT / "model"))
import ool_tables as tb  # noqa: E402

LOCK_CASE = ("--mode {mode} --guard 1/{guard} --branches {branches} --channel awgn --snr {snr:g} "
             "--cfo={cfo:g} --sfo={sfo:g} --symbols {symbols} --seed {draw}")
IMPULSE_CASE = ("--mode 2k --guard 1/{guard} --branches {branches} --channel awgn --snr {snr:g} "
                "--impulse {period:.3f}:{width:g}:30 --symbols {symbols} --seed {draw}")
LINE = re.compile(r"^csi_sweep\S*: symbol sent (\d+) \(index \d+, tx (\d+)\): MER\s+(-?[\d.]+) dB, "
                  r"ideal MRC\s+(-?[\d.]+) dB, CSI\s+[\d.]+, true\s+[\d.]+ \((-?[\d.]+) dB\)(.*)$")
LEAD_IN = 512
CLK_HZ = 360e6


def symbol_samples(mode, guard):
    size = tb.MODES[mode][0]
    return size + size // guard


def lock_points(args):
    """Every mode, guard, offset sign pair, branch count and draw."""
    points = []
    for mode in parse_list(args.modes, str):
        symbols = args.symbols or (72 if mode == "2k" else 56)
        check = symbols - (30 if mode == "2k" else 26)
        for guard in parse_list(args.guards):
            signs = ((1, 1), (-1, -1), (1, -1), (-1, 1)) if args.cfo or args.sfo else ((1, 1),)
            for cfo_sign, sfo_sign in signs:
                for branches in parse_list(args.branches):
                    for draw in range(args.first_draw, args.first_draw + args.draws):
                        name = (f"csi_sweep_lock_{mode}_g{guard}_b{branches}_"
                                f"{'p' if cfo_sign > 0 else 'm'}{'p' if sfo_sign > 0 else 'm'}_d{draw}")
                        text = LOCK_CASE.format(mode=mode, guard=guard, branches=branches, snr=args.snr,
                                                cfo=cfo_sign * args.cfo, sfo=sfo_sign * args.sfo,
                                                symbols=symbols, draw=draw)
                        points.append((name, branches, mode, guard, symbols, check, text))
    return points


def impulse_points(args):
    """A burst of each width centred at each position from the start of symbol 30, on every branch."""
    points = []
    symbols = args.symbols or 72
    check = symbols - 28
    guard = parse_list(args.guards)[0]
    per_symbol = symbol_samples("2k", guard) * tb.FS_ADC / tb.FS_EL
    for width in parse_list(args.widths, float):
        for position in parse_list(args.positions, float):
            start = LEAD_IN + (30 + position) * per_symbol - width * 1e-6 * tb.FS_ADC / 2
            period = 3 * (start - LEAD_IN) / tb.FS_ADC * 1e6
            for branches in parse_list(args.branches):
                for draw in range(args.first_draw, args.first_draw + args.draws):
                    name = f"csi_sweep_impulse_w{width:g}_at{round(position * 1000):04d}_b{branches}_d{draw}"
                    text = IMPULSE_CASE.format(guard=guard, branches=branches, snr=args.snr, period=period,
                                               width=width, symbols=symbols, draw=draw)
                    points.append((name, branches, "2k", guard, symbols, check, text))
    return points


def read_run(log, name):
    """Symbols sent as (sent, tx, MER, ideal MRC, CSI error in dB, cells with IMPULSE or erased)."""
    rows = []
    text = log.read_text(errors="replace") if log.exists() else ""
    for match in map(LINE.match, text.splitlines()):
        if match:
            hit = sum(int(count) for count in re.findall(r"(\d+) (?:with IMPULSE|erased)", match.group(6)))
            rows.append((int(match.group(1)), int(match.group(2)), float(match.group(3)),
                         float(match.group(4)), float(match.group(5)), hit))
    return rows, f"PASS {name}" in text


def first_within(rows, bound):
    """Symbol sent from which every later one has its CSI within bound, or None."""
    start = None
    for row in rows:
        if abs(row[4]) > bound:
            start = None
        elif start is None:
            start = row[0]
    return start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--set", choices=("lock", "impulse"), default="lock")
    parser.add_argument("--modes", default="2k,8k")
    parser.add_argument("--guards", default=None, help="guard denominators (lock: 4,8,16,32, impulse: 32)")
    parser.add_argument("--branches", default="1,4")
    parser.add_argument("--draws", type=int, default=1, help="noise draws per point")
    parser.add_argument("--first-draw", type=int, default=1, help="generator seed of the first draw")
    parser.add_argument("--snr", type=float, default=20)
    parser.add_argument("--cfo", type=float, default=280e3, help="carrier offset magnitude in Hz")
    parser.add_argument("--sfo", type=float, default=200, help="clock offset magnitude in ppm")
    parser.add_argument("--widths", default="49.5", help="impulse widths in us")
    parser.add_argument("--positions", default="0.4,1.0",
                        help="burst centres in symbols past the start of symbol 30's guard")
    parser.add_argument("--symbols", type=int, default=0, help="symbols per case (0: by mode)")
    parser.add_argument("--bound", type=float, default=1.0, help="CSI bound in dB")
    parser.add_argument("--jobs", type=int, default=2, help="simulations at once")
    parser.add_argument("--build", default="build", help="build folder, relative to the root")
    parser.add_argument("--sim", default=None, help="simulator, as make test's SIM")
    args = parser.parse_args()
    if args.guards is None:
        args.guards = "4,8,16,32" if args.set == "lock" else "32"

    # Run one case per point
    points = lock_points(args) if args.set == "lock" else impulse_points(args)
    folder = Path(args.build) / f"sweep_csi_{args.set}"
    cases = []
    for name, branches, mode, guard, symbols, check, text in points:
        watchdog = int(symbols * symbol_samples(mode, guard) / tb.FS_EL * CLK_HZ * 1.3) + 1000000
        cases.append((name, branches, text,
                      f"+check_symbols={check} +csi_bound=-1 +watchdog={watchdog} +timeout=3000"))
    run_points(folder, cases, args.jobs, args.sim)

    # Report each run's CSI error and where it comes within the bound
    missing = 0
    print("run                                   first   low    high  1 dB from  worst MER gap  result")
    for name, branches, mode, guard, symbols, check, text in points:
        rows, passed = read_run(ROOT / folder / "test" / name / "sim.log", name)
        if not rows:
            missing += 1
            print(f"{name:36s}  no result")
            continue
        if args.set == "lock":
            errors = [row[4] for row in rows]
            gap = max(row[3] - row[2] for row in rows)
            within = first_within(rows, args.bound)
            print(f"{name:36s} {errors[0]:6.2f} {min(errors):6.2f} {max(errors):6.2f}  "
                  f"{within if within else 'never':>9}  {gap:13.2f}  {'pass' if passed else 'fail'}")
            continue

        # After the last symbol with IMPULSE or erased cells, count the symbols until the CSI stays within the bound
        hit = [row[0] for row in rows if row[5]]
        if not hit:
            missing += 1
            print(f"{name:36s}  no symbol with IMPULSE or erased cells")
            continue
        before = [row[4] for row in rows if row[0] < hit[0]]
        after = [row for row in rows if row[0] > hit[-1]]
        within = first_within(after, args.bound)
        tail = [row[4] for row in after]
        gap = max(row[3] - row[2] for row in rows if not row[5])
        hits = " ".join(f"{row[4]:.2f}" for row in rows if row[5])
        print(f"{name:36s} {max(map(abs, before)) if before else 0:6.2f} {min(tail):6.2f} {max(tail):6.2f}  "
              f"{(str(within - hit[-1]) + ' after') if within else 'never':>9}  {gap:13.2f}  "
              f"{'pass' if passed else 'fail'} (hit {hits} dB, {len(after)} after)")
    if args.set == "impulse":
        print("sweep: first is the worst |CSI error| before the burst, 1 dB from counts symbols after "
              "the last one with IMPULSE or erased cells")
    print(f"sweep: {len(points) - missing} of {len(points)} runs gave figures")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
