#!/usr/bin/env python3
"""Generator case of a two-chip test."""

import argparse
import filecmp
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent.parent
TESTS = Path(__file__).resolve().parent / "tests.txt"


def test_plusargs(test):
    """The +name=value words of the test's line in tests.txt."""
    values = {}
    for line in TESTS.read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if not fields or fields[0] != test:
            continue
        for field in fields[3:]:
            if field.startswith("+") and "=" in field:
                name, value = field[1:].split("=", 1)
                values[name] = value
        return values
    sys.exit(f"cascade case: {test} is not listed in {TESTS.name}")


def read_meta(folder):
    meta = {}
    for line in (folder / "meta.txt").read_text().splitlines():
        key, _, value = line.partition(" ")
        meta.setdefault(key, value)
    return meta


def make_slave_antennas(test, folder, seed, ppm):
    """Sample the slave's branches again on an ADC clock ppm off the master's."""
    target = folder / f"adc_slave_{ppm}ppm.hex"
    stamp = folder / f"adc_slave_{ppm}ppm.txt"
    options = shlex.split((ROOT / "dv" / "tests" / "cases" / f"{test}.args").read_text().strip())

    # Count the seed on from one in the args file, as the case itself does
    if "--seed" in options:
        at = options.index("--seed")
        seed = int(options[at + 1]) + seed - 1
        del options[at:at + 2]
    fs_adc = float(read_meta(folder)["fs_adc"]) * (1.0 + ppm * 1.0e-6)
    work = folder / "slave_clock"
    generate = [sys.executable, str(ROOT / "model" / "ool_gen.py"), *options,
                "--seed", str(seed), "--fs-adc", repr(fs_adc), "-o", str(work)]
    command = shlex.join(generate[1:]) + " case " + (folder / "command.txt").read_text().strip()

    # Reuse the file while neither the case nor this command changed
    if target.exists() and stamp.exists() and stamp.read_text().strip() == command:
        print(f"cascade case: {target.name} is up to date")
        return
    if stamp.exists():
        stamp.unlink()

    print(f"cascade case: sampling the slave's branches at {fs_adc:.3f} Hz ({ppm:+d} ppm)",
          flush=True)
    if work.exists():
        shutil.rmtree(work)
    subprocess.run(generate, check=True)

    # Both samplings must carry the same transmitted cells
    if not filecmp.cmp(work / "cells.hex", folder / "cells.hex", shallow=False):
        sys.exit("cascade case: the resampled case carries other cells than the case")
    shutil.move(str(work / "adc_slave.hex"), str(target))
    shutil.rmtree(work)
    stamp.write_text(command + "\n")
    print(f"cascade case: wrote {target.name}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=1, help="the suite's seed")
    parser.add_argument("--model", action="store_true", help="also run the floating-point model")
    args = parser.parse_args()

    # Take the seed and the slave's ADC offset from the test's line
    plusargs = test_plusargs(args.test)
    seed = int(plusargs.get("test_seed", args.seed))
    ppm = int(plusargs.get("slave_adc_ppm", "0"))
    print(f"cascade case: {args.test}, seed {seed}, slave ADC clock {ppm:+d} ppm", flush=True)

    make_case = [sys.executable, str(ROOT / "dv" / "top" / "make_case.py"), args.test,
                 "--seed", str(seed)] + (["--model"] if args.model else [])
    subprocess.run(make_case, check=True)
    folder = ROOT / "build" / "cases" / (args.test if seed == 1 else f"{args.test}_s{seed}")
    if ppm != 0:
        make_slave_antennas(args.test, folder, seed, ppm)
    return 0


if __name__ == "__main__":
    sys.exit(main())
