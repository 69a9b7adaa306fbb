"""MER of dumped output cells."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ool_model  # noqa: E402
import ool_tables as tb  # noqa: E402


def read_dump(path):
    """Read `sym carrier I Q csi flags` lines into arrays."""
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return {"sym": data[:, 0], "carrier": data[:, 1],
            "cell": (data[:, 2] + 1j * data[:, 3]) / 4096.0,
            "csi": data[:, 4], "flags": data[:, 5] if data.shape[1] > 5 else np.zeros(len(data), int)}


def dump_mer(dump, run, skip=0):
    """MER of the dumped cells against the transmitted cells at the best symbol alignment."""
    plans = {m: tb.CarrierPlan(m) for m in ("2k", "8k")}
    symbols = np.unique(dump["sym"])[skip:]
    tx_index = run["symbol_index"]
    best = None
    for shift in range(-(int(tx_index[-1]) + 4) // 4 * 4 - 4, 4 * 4096 + 4, 4):
        lookup = {int(s): i for i, s in enumerate(tx_index)}
        pairs = [(s, lookup.get(int(s) + shift)) for s in symbols]
        pairs = [(s, t) for s, t in pairs if t is not None]
        if len(pairs) < max(1, len(symbols) // 2):
            continue
        rx, ref = [], []
        for s, t in pairs:
            mode = "2k" if run["symbol_modes"][t] == 2048 else "8k"
            cells = ool_model.tx_cells(run, t)
            rows = dump["sym"] == s
            carriers = dump["carrier"][rows]
            if carriers.max() >= len(cells):
                continue
            rx.append(dump["cell"][rows])
            ref.append(cells[carriers])
        if not rx:
            continue
        mer = ool_model.mer_db(np.concatenate(rx), np.concatenate(ref))
        if best is None or mer > best["mer"]:
            best = {"mer": mer, "shift": shift, "symbols": len(rx)}
        if shift > 0 and best and best["shift"] < shift - 64:
            break
    return best


def main():
    parser = argparse.ArgumentParser(description="MER of dumped output cells")
    parser.add_argument("dump", help="text dump, one `sym carrier I Q csi flags` line per cell")
    parser.add_argument("directory", help="generator output folder")
    parser.add_argument("--min-mer", type=float, default=None, help="fail below this MER in dB")
    parser.add_argument("--max-delta", type=float, default=None,
                        help="fail if MER is more than this below the model's")
    parser.add_argument("--model-json", default=None, help="model result JSON with the reference MER")
    parser.add_argument("--fixed", action="store_true", help="run the fixed-point model for --max-delta")
    parser.add_argument("--skip", type=int, default=0, help="dumped symbols to skip")
    args = parser.parse_args()

    print(f"mer: reading {args.dump}")
    dump = read_dump(args.dump)
    run = ool_model.load_run(args.directory)
    best = dump_mer(dump, run, args.skip)
    if best is None:
        print("mer: FAIL no symbol matches the transmitted cells")
        return 1
    print(f"mer: {best['mer']:.2f} dB over {best['symbols']} symbols, symbol shift {best['shift']}")
    failed = False
    if args.min_mer is not None and best["mer"] < args.min_mer:
        print(f"mer: FAIL below {args.min_mer:.2f} dB")
        failed = True
    if args.max_delta is not None:
        if args.model_json:
            with open(args.model_json) as handle:
                reference = json.load(handle)["mer"]["combined"]
        else:
            result = ool_model.run_model(args.directory, fixed=args.fixed, genie=True, log=lambda *a: None)
            reference = result["mer"]["combined"]
        print(f"mer: model {reference:.2f} dB, difference {reference - best['mer']:.2f} dB")
        if reference - best["mer"] > args.max_delta:
            print(f"mer: FAIL more than {args.max_delta:.2f} dB below the model")
            failed = True
    print("mer: FAIL" if failed else "mer: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
