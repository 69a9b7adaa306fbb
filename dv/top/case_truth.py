#!/usr/bin/env python3
"""Generator case of a top-level test with the truth figures its checks need."""

import argparse
import json
import subprocess
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "model"))
import ool_model  # noqa: E402
import ool_tables as tb  # noqa: E402

FIGURE_SETS = ("snr", "doppler", "interp", "fixed", "mrc", "symbols", "channel")


def load(folder):
    data = np.load(folder / "gen.npz")
    meta = json.loads(str(data["meta"]))
    return data, meta


def mean_cell_power(data):
    """Mean transmitted power per active carrier, data cells having unit power."""
    return float(np.mean(np.abs(data["cells"]) ** 2))


def branch_snrs(meta):
    """SNR in dB of every branch, from one value or one per branch."""
    branches = int(meta["branches"])
    snr = meta["snr_db"]
    if isinstance(snr, (int, float)):
        snr = [snr]
    elif isinstance(snr, str):
        snr = snr.replace(",", " ").split()
    snr = [float(v) for v in snr]
    return snr * branches if len(snr) == 1 else snr


def branch_snr(data, meta, figures):
    """Per-branch SNR of a data cell, mean |H|^2 / sigma^2, and the ideal MRC sum."""
    power = mean_cell_power(data)
    branches = int(meta["branches"])
    snr = branch_snrs(meta)
    channel = data["channel"]
    figures["mean_cell_power"] = power
    total = 0.0
    for b in range(branches):
        gain = float(np.mean(np.abs(channel[b]) ** 2))
        linear = 10 ** (snr[b] / 10) * gain / power
        total += linear
        figures[f"branch_snr_db_{b}"] = 10 * np.log10(linear)
    figures["ideal_mrc_db"] = 10 * np.log10(total)


def doppler(data, meta, figures):
    """Doppler metric D = 256 (1 - |rho|^2 / E^2) per symbol from the true channel and noise."""
    mode = meta["mode"]
    plan = tb.CarrierPlan(mode)
    k_active = plan.k_active
    branches = int(meta["branches"])
    channel = data["channel"].reshape(branches, -1, k_active)
    snr = branch_snrs(meta)
    noise = np.array([mean_cell_power(data) / 10 ** (s / 10) * 9 / 16 for s in snr])
    columns = np.arange(0, k_active, 3)
    count = np.ones(len(columns))
    count[0] = count[-1] = 9
    values = []
    for m in range(4, channel.shape[1]):
        pilots = columns[columns % 12 == 3 * (m % 4)]
        weight = count[pilots // 3]
        now = channel[:, m, pilots]
        old = channel[:, m - 4, pilots]
        rho = np.sum(weight * now * np.conj(old))
        energy = np.sum(weight * (np.abs(now) ** 2 + np.abs(old) ** 2) / 2)
        energy += np.sum(noise) * np.sum(weight)
        values.append(256 * (1 - abs(rho) ** 2 / energy ** 2))
        figures[f"doppler_{m}"] = values[-1]
    late = values[len(values) // 3:]
    figures["doppler_median"] = float(np.median(late))
    figures["doppler_min"] = float(np.min(late))
    figures["doppler_max"] = float(np.max(late))


def channel_figures(data, meta, figures):
    """Per transmitted symbol: 16 times the mean data-cell sum of |H|^2 / sigma^2 over the
    branches (the CSI an exact receiver reports), the MER of an ideal MRC receiver, and each
    branch's channel power and mean |H|^2 / sigma^2 in dB."""
    plan = tb.CarrierPlan(meta["mode"])
    branches = int(meta["branches"])
    symbols = int(meta["n_symbols"])
    first = int(meta["first_symbol"])
    channel = data["channel"].reshape(branches, symbols, plan.k_active)
    power = mean_cell_power(data)
    snr = np.array([10 ** (s / 10) for s in branch_snrs(meta)]) / power
    for t in range(symbols):
        data_cells = plan.data_mask((first + t) % 4)
        gain = np.abs(channel[:, t, :][:, data_cells]) ** 2
        cell_snr = np.sum(gain * snr[:, None], axis=0)
        figures[f"csi_true_{t}"] = 16 * float(np.mean(cell_snr))
        figures[f"mrc_ideal_db_{t}"] = -10 * np.log10(np.mean(1 / np.maximum(cell_snr, 1e-12)))
        for b in range(branches):
            figures[f"channel_db_{b}_{t}"] = 10 * np.log10(np.mean(gain[b]))
            figures[f"branch_true_db_{b}_{t}"] = 10 * np.log10(np.mean(gain[b]) * snr[b])


def model_figures(folder, figures, fixed, genie, interp, key):
    result = ool_model.run_model(str(folder), fixed=fixed, genie=genie, interp=interp,
                                 log=lambda *a: None)
    mer = result["mer"]
    if mer is None:
        print(f"truth: the model ({key}) did not lock")
        return
    figures[key] = mer["combined"]
    for b, value in enumerate(mer["branch"]):
        if value is not None:
            figures[f"{key}_branch_{b}"] = value
    print(f"truth: model {key} {mer['combined']:.2f} dB over {mer['symbols']} symbols", flush=True)


def symbol_figures(folder, figures):
    """Combined MER of every symbol that the fixed-point model sends, by transmitted symbol."""
    result = ool_model.run_model(str(folder), fixed=True, log=lambda *a: None)
    run = ool_model.load_run(str(folder))
    tables = tb.load_tables()
    plans = {mode: tb.CarrierPlan(mode, tables) for mode in ("2k", "8k")}
    sent = 0
    for output in result["outputs"]:
        if output["tx"] < 0:
            continue
        figures[f"model_symbol_{output['tx']}"] = ool_model.symbol_mer(run, output, plans)
        sent += 1
    print(f"truth: fixed-point model MER of {sent} symbols", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--model", action="store_true", help="also run the floating-point model")
    parser.add_argument("--args-dir", default=None, help="passed on to make_case.py")
    parser.add_argument("--figures", default="", help="sets separated by colons: " + ", ".join(FIGURE_SETS))
    args = parser.parse_args()

    # Generate the case itself
    command = [sys.executable, str(ROOT / "dv" / "top" / "make_case.py"), args.test,
               "--seed", str(args.seed)] + (["--model"] if args.model else [])
    if args.args_dir:
        command += ["--args-dir", args.args_dir]
    subprocess.run(command, check=True)
    folder = ROOT / "build" / "cases" / (args.test if args.seed == 1 else f"{args.test}_s{args.seed}")
    stamp = folder / "figures_command.txt"
    key = (folder / "command.txt").read_text().strip() + " | " + args.figures
    if stamp.exists() and stamp.read_text().strip() == key and (folder / "figures.txt").exists():
        print("truth: figures are up to date")
        return 0

    # Work out the figures
    data, meta = load(folder)
    figures = {}
    for name in [n for n in args.figures.replace(":", ",").split(",") if n]:
        print(f"truth: {name}", flush=True)
        if name == "snr":
            branch_snr(data, meta, figures)
        elif name == "doppler":
            doppler(data, meta, figures)
        elif name == "interp":
            model_figures(folder, figures, False, True, "linear", "model_linear")
            model_figures(folder, figures, False, True, "cubic", "model_cubic")
        elif name == "mrc":
            for line in (folder / "model_branch_mer.txt").read_text().splitlines():
                key, value = line.split()
                figures[{"ideal": "model_ideal_mrc", "combined": "model_combined"}.get(key, f"model_{key}")] = float(value)
        elif name == "channel":
            channel_figures(data, meta, figures)
        elif name == "symbols":
            symbol_figures(folder, figures)
        elif name == "fixed":
            model_figures(folder, figures, True, True, "linear", "model_fixed_genie")
            model_figures(folder, figures, True, False, "linear", "model_fixed")
        else:
            sys.exit(f"truth: unknown figure set {name}")
    with open(folder / "figures.txt", "w") as handle:
        for name, value in figures.items():
            handle.write(f"{name} {value:.6f}\n")
    stamp.write_text(key + "\n")
    print(f"truth: {len(figures)} figures written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
