#!/usr/bin/env python3
"""Generator case of a top-level test."""

import argparse
import json
import os
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "model"))
import ool_tables  # noqa: E402


def write_data_carriers(folder, mode):
    plan = ool_tables.CarrierPlan(mode)
    with open(folder / "data_carriers.txt", "w") as handle:
        for phase in range(4):
            for carrier in plan.carriers[plan.data_mask(phase)]:
                handle.write(f"{phase} {carrier}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", help="test name, reads dv/tests/cases/<test>.args")
    parser.add_argument("--seed", type=int, default=1, help="generator seed")
    parser.add_argument("--model", action="store_true", help="also run the floating-point model")
    parser.add_argument("--force", action="store_true", help="regenerate even if present")
    args = parser.parse_args()

    args_file = ROOT / "dv" / "tests" / "cases" / f"{args.test}.args"
    options = shlex.split(args_file.read_text().strip())
    folder = ROOT / "build" / "cases" / args.test
    generate = [sys.executable, str(ROOT / "model" / "ool_gen.py"), *options,
                "--seed", str(args.seed), "-o", str(folder)]
    command = shlex.join(generate[1:]) + (" --model" if args.model else "")

    # Reuse a case made by the same command
    stamp = folder / "command.txt"
    if not args.force and stamp.exists() and stamp.read_text().strip() == command:
        print(f"case: {folder} is up to date")
        return 0
    if stamp.exists():
        stamp.unlink()

    print(f"case: generating {folder}", flush=True)
    subprocess.run(generate, check=True)
    mode = "8k" if "8k" in options else "2k"
    write_data_carriers(folder, mode)

    if args.model:
        print("case: running the floating-point model", flush=True)
        result = folder / "model.json"
        subprocess.run([sys.executable, str(ROOT / "model" / "ool_model.py"), str(folder),
                        "--json", str(result)], check=True)
        mer = json.loads(result.read_text())["mer"]
        if mer is None:
            print("case: the model did not lock", file=sys.stderr)
            return 1
        (folder / "model_mer.txt").write_text(f"{mer['combined']:.4f}\n")
        print(f"case: model MER {mer['combined']:.2f} dB")
    stamp.write_text(command + "\n")
    print("case: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
