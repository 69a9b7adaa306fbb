#!/usr/bin/env python3
"""Generator cases of a random soak test, each run's settings drawn from the seed."""

import argparse
import hashlib
import json
import random
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv" / "top"))
import case_truth  # noqa: E402
import make_case  # noqa: E402


def read_ranges(test):
    """The ranges that the test's args file allows for each setting."""
    parser = argparse.ArgumentParser(prog=f"{test}.args")
    parser.add_argument("--runs", type=int, default=4)
    parser.add_argument("--symbols", type=int, default=40)
    parser.add_argument("--guard", default="1/4,1/8,1/16,1/32")
    parser.add_argument("--channel", default="awgn")
    parser.add_argument("--snr", default="10:24", help="lowest and highest SNR in dB per branch")
    parser.add_argument("--cfo", type=float, default=250e3, help="largest carrier offset in Hz")
    parser.add_argument("--sfo", type=float, default=150.0, help="largest clock offset in ppm")
    parser.add_argument("--ready", default="1000", help="sink ready fractions in per mille")
    parser.add_argument("--branches", type=int, default=4)
    parser.add_argument("--dropout", default="28:3",
                        help="first symbol and length of the dropout of one enabled branch")
    parser.add_argument("--fixed-run", action="append", default=[],
                        help="a run given in full, 'mask=M ready=R :: generator options', "
                             "before the drawn ones")
    text = (ROOT / "dv" / "tests" / "cases" / f"{test}.args").read_text()
    return parser.parse_args(shlex.split(text))


def draw(ranges, rng):
    """One run's generator options and testbench settings."""
    low, high = (float(v) for v in ranges.snr.split(":"))
    snr = [round(rng.uniform(low, high), 1) for _ in range(ranges.branches)]
    mask = rng.randrange(1, 1 << ranges.branches)
    options = ["--mode", "2k", "--guard", rng.choice(ranges.guard.split(",")),
               "--branches", str(ranges.branches), "--channel", rng.choice(ranges.channel.split(",")),
               "--snr", ",".join(f"{v}" for v in snr),
               "--cfo", f"{rng.uniform(-ranges.cfo, ranges.cfo):.0f}",
               "--sfo", f"{rng.uniform(-ranges.sfo, ranges.sfo):.1f}",
               "--symbols", str(ranges.symbols), "--seed", str(rng.randrange(1, 1 << 20))]
    settings = {"soak_mask": mask, "soak_ready_permille": int(rng.choice(ranges.ready.split(",")))}

    # With two branches or more enabled, one of them drops out for a few symbols
    enabled = [b for b in range(ranges.branches) if mask >> b & 1]
    first, count = (int(v) for v in ranges.dropout.split(":"))
    settings["soak_dead"] = -1
    if len(enabled) >= 2:
        settings["soak_dead"] = rng.choice(enabled)
        options += ["--dropout", f"{settings['soak_dead']}:{first}:{count}"]
    settings["soak_dead_first"] = first
    settings["soak_dead_count"] = count
    return options, settings


def fixed_run(text):
    """Generator options and testbench settings of a run given in full."""
    head, _, tail = text.partition("::")
    fields = dict(word.split("=", 1) for word in head.split())
    settings = {"soak_mask": int(fields["mask"]), "soak_ready_permille": int(fields["ready"]),
                "soak_dead": -1, "soak_dead_first": 0, "soak_dead_count": 0}
    return shlex.split(tail), settings


def make_run(folder, options, settings):
    """Generate one run's case with its truth figures, unless the same one is there."""
    stamp = folder / "command.txt"
    command = shlex.join(options) + f" {json.dumps(settings, sort_keys=True)}"
    command += f" sources {make_case.source_digest()} {hashlib.sha1(Path(__file__).read_bytes()).hexdigest()[:12]}"
    if stamp.exists() and stamp.read_text().strip() == command:
        print(f"soak: {folder.name} is up to date")
        return
    if stamp.exists():
        stamp.unlink()
    print(f"soak: generating {folder.name}: {shlex.join(options)}", flush=True)
    subprocess.run([sys.executable, str(ROOT / "model" / "ool_gen.py"), *options, "-o", str(folder)],
                   check=True)
    make_case.write_data_carriers(folder, "2k")

    # Truth SNR of every branch, and the settings the testbench takes from the case
    data, meta = case_truth.load(folder)
    figures = dict(settings)
    case_truth.branch_snr(data, meta, figures)

    # Floating-point model MER of every branch, from which the test forms the ideal MRC of
    # the branches it enables
    mer = make_case.run_model(folder, "floating-point", [])
    if mer is None:
        sys.exit(f"soak: the model did not lock on {folder.name}")
    for branch, value in enumerate(mer["branch"]):
        if value is not None:
            figures[f"model_branch_{branch}"] = value
    with open(folder / "figures.txt", "w") as handle:
        for name, value in figures.items():
            handle.write(f"{name} {value:.6f}\n")
    stamp.write_text(command + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", help="test name, reads dv/tests/cases/<test>.args")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    ranges = read_ranges(args.test)
    rng = random.Random(f"{args.test}:{args.seed}")
    top = ROOT / "build" / "cases" / (args.test if args.seed == 1 else f"{args.test}_s{args.seed}")
    top.mkdir(parents=True, exist_ok=True)
    runs = [fixed_run(text) for text in ranges.fixed_run]
    runs += [draw(ranges, rng) for _ in range(ranges.runs)]
    for run, (options, settings) in enumerate(runs):
        make_run(top / f"run{run}", options, settings)
    (top / "runs.txt").write_text(f"{len(runs)}\n")
    print(f"soak: {len(runs)} runs ready in {top}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
