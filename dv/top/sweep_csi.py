#!/usr/bin/env python3
"""Mean CSI against its truth after a lock or after a blanked impulse, over many cases."""

import argparse
import sys
from pathlib import Path

from sweep_run import (ROOT, add_clock_options, clock_corners, clock_plusargs, corner_tag, extremes,
                       format_extremes, parse_list, read_symbols, run_points, worst_extremes)

sys.path.insert(0, str(ROOT / "model"))
import ool_tables as tb  # noqa: E402

LOCK_CASE = ("--mode {mode} --guard 1/{guard} --branches {branches} --channel awgn --snr {snr:g} "
             "--cfo={cfo:g} --sfo={sfo:g} --symbols {symbols} --seed {draw}")
IMPULSE_CASE = ("--mode 2k --guard 1/{guard} --branches {branches} --channel awgn --snr {snr:g} "
                "--impulse {period:.3f}:{width:g}:30 --symbols {symbols} --seed {draw}")
LEAD_IN = 512
CLK_HZ = 360e6


def symbol_samples(mode, guard):
    size = tb.MODES[mode][0]
    return size + size // guard


def lock_points(args):
    """Every mode, guard, SNR, offset sign pair, branch count, clock corner and draw."""
    points = []
    for mode in parse_list(args.modes, str):
        symbols = args.symbols or (72 if mode == "2k" else 56)
        check = symbols - (30 if mode == "2k" else 26)
        for guard in parse_list(args.guards):
            signs = [(1 if pair[0] == "p" else -1, 1 if pair[1] == "p" else -1) for pair in parse_list(args.signs, str)]
            if not args.cfo and not args.sfo:
                signs = [(1, 1)]
            for snr in parse_list(args.snr, float):
                for cfo_sign, sfo_sign in signs:
                    for branches in parse_list(args.branches):
                        for corner in clock_corners(args):
                            for draw in range(args.first_draw, args.first_draw + args.draws):
                                name = (f"csi_sweep_lock_{mode}_g{guard}_s{snr:g}_n{symbols}_b{branches}_"
                                        f"{'p' if cfo_sign > 0 else 'm'}{'p' if sfo_sign > 0 else 'm'}_"
                                        f"{corner_tag(corner)}_d{draw}")
                                text = LOCK_CASE.format(mode=mode, guard=guard, branches=branches, snr=snr,
                                                        cfo=cfo_sign * args.cfo, sfo=sfo_sign * args.sfo,
                                                        symbols=symbols, draw=draw)
                                group = (mode, guard, snr, branches, corner)
                                points.append((name, branches, mode, guard, symbols, check, text, corner, group))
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
            for snr in parse_list(args.snr, float):
                for branches in parse_list(args.branches):
                    for corner in clock_corners(args):
                        for draw in range(args.first_draw, args.first_draw + args.draws):
                            name = (f"csi_sweep_impulse_w{width:g}_at{round(position * 1000):04d}_s{snr:g}_"
                                    f"n{symbols}_b{branches}_{corner_tag(corner)}_d{draw}")
                            text = IMPULSE_CASE.format(guard=guard, branches=branches, snr=snr, period=period,
                                                       width=width, symbols=symbols, draw=draw)
                            group = ("2k", guard, snr, branches, corner)
                            points.append((name, branches, "2k", guard, symbols, check, text, corner, group))
    return points


def report_lock(points, folder, bound):
    """Each run's CSI and BRANCHn_MER errors, then the worst of each group."""
    missing = 0
    groups = {}
    width = max(len(point[0]) for point in points)
    print(f"{'run':{width}s}  CSI: first    low   high  from  BRANCHn_MER: first    low   high  from"
          f"  worst MER gap  result")
    for name, _, _, _, _, _, _, _, group in points:
        rows, passed = read_symbols(ROOT / folder / "test" / name / "sim.log", name)
        if not rows:
            missing += 1
            print(f"{name:{width}s}  no result", flush=True)
            continue
        csi = extremes([(row.sent, [row.csi]) for row in rows], bound)
        mer = extremes([(row.sent, row.mer_errors()) for row in rows], bound)
        gap = max(row.ideal - row.mer for row in rows)
        print(f"{name:{width}s}  {format_extremes(csi)}  {format_extremes(mer):>34s}  {gap:13.2f}  "
              f"{'pass' if passed else 'fail'}", flush=True)
        groups.setdefault(group, []).append((csi, mer))

    # Worst of each group over offset signs and draws
    print("group (mode guard SNR branches clk adc_clk)   runs  CSI: first    low   high  from"
          "  BRANCHn_MER: first    low   high  from")
    for group, runs in groups.items():
        mode, guard, snr, branches, corner = group
        label = f"{mode} 1/{guard} {snr:g} dB {branches}b {corner[0]:+g} {corner[1]:+g} ppm"
        csi = worst_extremes([run[0] for run in runs])
        mer = worst_extremes([run[1] for run in runs])
        print(f"group {label:38s} {len(runs):4d}  {format_extremes(csi)}  {format_extremes(mer):>34s}")
    print("sweep: first is the error of the first symbol sent with a figure (largest over branches), "
          "from is the symbol sent from which every error stays within the bound, errors in dB")
    return missing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--set", choices=("lock", "impulse"), default="lock")
    parser.add_argument("--modes", default="2k,8k")
    parser.add_argument("--guards", default=None, help="guard denominators (lock: 4,8,16,32, impulse: 32)")
    parser.add_argument("--branches", default="1,4")
    parser.add_argument("--draws", type=int, default=1, help="noise draws per point")
    parser.add_argument("--first-draw", type=int, default=1, help="generator seed of the first draw")
    parser.add_argument("--snr", default="20", help="SNRs in dB, comma separated")
    parser.add_argument("--cfo", type=float, default=280e3, help="carrier offset magnitude in Hz")
    parser.add_argument("--sfo", type=float, default=200, help="clock offset magnitude in ppm")
    parser.add_argument("--signs", default="pp,mm,pm,mp", help="carrier and clock offset signs, p or m each")
    parser.add_argument("--widths", default="49.5", help="impulse widths in us")
    parser.add_argument("--positions", default="0.4,1.0",
                        help="burst centres in symbols past the start of symbol 30's guard")
    parser.add_argument("--symbols", type=int, default=0, help="symbols per case (0: by mode)")
    parser.add_argument("--bound", type=float, default=1.0, help="CSI and BRANCHn_MER bound in dB")
    add_clock_options(parser)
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
    for name, branches, mode, guard, symbols, check, text, corner, _ in points:
        watchdog = int(symbols * symbol_samples(mode, guard) / tb.FS_EL * CLK_HZ * 1.3) + 1000000
        cases.append((name, branches, text, f"+check_symbols={check} +csi_bound=-1 +read_mer "
                      f"{clock_plusargs(corner)} +watchdog={watchdog} +timeout=3000"))
    run_points(folder, cases, args.jobs, args.sim)
    if args.set == "lock":
        missing = report_lock(points, folder, args.bound)
        print(f"sweep: {len(points) - missing} of {len(points)} runs gave figures")
        return 1 if missing else 0

    # After the last symbol with IMPULSE or erased cells, count the symbols until the CSI stays within the bound
    missing = 0
    print("run                                   first   low    high  1 dB from  worst MER gap  result")
    for name, *_ in points:
        rows, passed = read_symbols(ROOT / folder / "test" / name / "sim.log", name)
        hit = [row.sent for row in rows if row.hit]
        if not hit:
            missing += 1
            print(f"{name:36s}  {'no symbol with IMPULSE or erased cells' if rows else 'no result'}")
            continue
        before = [row.csi for row in rows if row.sent < hit[0]]
        after = [row for row in rows if row.sent > hit[-1]]
        _, low, high, within = extremes([(row.sent, [row.csi]) for row in after], args.bound) or (0, 0, 0, None)
        gap = max(row.ideal - row.mer for row in rows if not row.hit)
        hits = " ".join(f"{row.csi:.2f}" for row in rows if row.hit)
        print(f"{name:36s} {max(map(abs, before)) if before else 0:6.2f} {low:6.2f} {high:6.2f}  "
              f"{(str(within - hit[-1]) + ' after') if within else 'never':>9}  {gap:13.2f}  "
              f"{'pass' if passed else 'fail'} (hit {hits} dB, {len(after)} after)", flush=True)
    print("sweep: first is the worst |CSI error| before the burst, 1 dB from counts symbols after "
          "the last one with IMPULSE or erased cells")
    print(f"sweep: {len(points) - missing} of {len(points)} runs gave figures")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
