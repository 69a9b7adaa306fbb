#!/usr/bin/env python3
"""Generator case of a top-level test."""

import argparse
import hashlib
import json
import math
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


def source_digest():
    """Digest of the generator and model sources, so a changed model remakes the case."""
    digest = hashlib.sha1()
    for path in sorted((ROOT / "model").glob("ool_*.py")):
        digest.update(path.read_bytes())
    return digest.hexdigest()[:12]


def measure_options(test):
    """The model's --skip and --count from the test's +mer_skip and +mer_symbols, if listed."""
    options = []
    for listing in sorted((ROOT / "dv" / "top").rglob("tests.txt")):
        for line in listing.read_text().splitlines():
            fields = line.split()
            if not fields or fields[0] != test:
                continue
            for field in fields[1:]:
                for plus, option in (("+mer_skip=", "--skip"), ("+mer_symbols=", "--count")):
                    if field.startswith(plus):
                        options += [option, field[len(plus):]]
    return options


def run_model(folder, name, options):
    """Run the reference model on the case and return its MER figures."""
    print(f"case: running the {name} model", flush=True)
    suffix = "_fixed" if "--fixed" in options else ""
    result = folder / f"model{suffix}.json"
    subprocess.run([sys.executable, str(ROOT / "model" / "ool_model.py"), str(folder), *options,
                    "--json", str(result)], check=True)
    mer = json.loads(result.read_text())["mer"]
    if mer is None:
        print(f"case: the {name} model did not lock", file=sys.stderr)
        return None
    print(f"case: {name} model MER {mer['combined']:.2f} dB")
    return mer


def write_branch_mer(path, mer):
    """Per-branch MER, their ideal MRC sum and the model's combined MER, one `name dB` line each."""
    lines = []
    total = 0.0
    for branch, value in enumerate(mer["branch"]):
        if value is None:
            continue
        lines.append(f"b{branch} {value:.4f}")
        total += 10 ** (value / 10)
    if total > 0:
        lines.append(f"ideal {10 * math.log10(total):.4f}")
    lines.append(f"combined {mer['combined']:.4f}")
    path.write_text("\n".join(lines) + "\n")
    print(f"case: {path.name}: " + ", ".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", help="test name, reads dv/tests/cases/<test>.args")
    parser.add_argument("--seed", type=int, default=1, help="generator seed")
    parser.add_argument("--model", action="store_true", help="also run the floating-point model")
    parser.add_argument("--fixed", action="store_true",
                        help="also run the fixed-point model (implies --model)")
    parser.add_argument("--force", action="store_true", help="regenerate even if present")
    parser.add_argument("--args-dir", type=Path, default=ROOT / "dv" / "tests" / "cases",
                        help="folder of the <test>.args files, for cases made outside the test lists")
    args = parser.parse_args()
    args.model = args.model or args.fixed

    args_file = (ROOT / args.args_dir) / f"{args.test}.args"
    options = shlex.split(args_file.read_text().strip())

    # A seed in the args file is the case's own base, so that a test can run a second seed
    # of another test's case; the run's seed counts on from it
    generator_seed = args.seed
    if "--seed" in options:
        at = options.index("--seed")
        generator_seed = int(options[at + 1]) + args.seed - 1
        del options[at:at + 2]
    # Seeds other than 1 get their own folder, so that seeds of one test can run at once
    folder = ROOT / "build" / "cases" / (args.test if args.seed == 1 else f"{args.test}_s{args.seed}")
    generate = [sys.executable, str(ROOT / "model" / "ool_gen.py"), *options,
                "--seed", str(generator_seed), "-o", str(folder)]
    command = shlex.join(generate[1:]) + (" --model" if args.model else "") + (" --fixed" if args.fixed else "")
    command += f" sources {source_digest()}"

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

    measure = measure_options(args.test)
    if measure:
        print(f"case: the model measures as the test does ({' '.join(measure)})")
    if args.model:
        mer = run_model(folder, "floating-point", measure)
        if mer is None:
            return 1
        (folder / "model_mer.txt").write_text(f"{mer['combined']:.4f}\n")
        if len(mer["branch"]) > 1:
            write_branch_mer(folder / "model_branch_mer.txt", mer)
    if args.fixed:
        mer = run_model(folder, "fixed-point", ["--fixed", *measure])
        if mer is None:
            return 1
        (folder / "model_fixed_mer.txt").write_text(f"{mer['combined']:.4f}\n")
    stamp.write_text(command + "\n")
    print("case: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
