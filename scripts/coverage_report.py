#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from the tests' Verilator coverage files."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def read_exclusions(path):
    """Lines of the form: path glob | regular expression on the source line | reason."""
    rules = []
    if path.exists():
        for number, line in enumerate(path.read_text().splitlines(), 1):
            if not line.strip() or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 3 or not parts[2]:
                sys.exit(f"{path}:{number}: expected 'glob | regex | reason'")
            rules.append((parts[0], re.compile(parts[1])))
    return rules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", type=Path, default=ROOT / "build" / "test")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage_exclusions.txt")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--goal", type=float, default=90.0)
    args = parser.parse_args()

    data = sorted(args.tests.glob("*/coverage.dat"))
    if not data:
        print("no coverage data; run the tests with coverage first")
        return 1
    args.out.mkdir(parents=True, exist_ok=True)
    info = args.out / "coverage.info"

    # Merge the tests and write an annotated copy of the sources
    print(f"merging {len(data)} coverage files")
    subprocess.run(["verilator_coverage", "--write-info", str(info), *map(str, data)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                    *map(str, data)], check=True, capture_output=True)

    rules = read_exclusions(args.exclusions)
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for row in info.read_text().splitlines():
        if row.startswith("SF:"):
            path = Path(row[3:]).resolve()
            try:
                current = str(path.relative_to(ROOT))
            except ValueError:
                current = None
            if current and not current.startswith("rtl/"):
                current = None
        elif current and row.startswith("DA:"):
            number, count = row[3:].split(",")[:2]
            lines[current][int(number)] = max(lines[current].get(int(number), 0), int(count))
        elif current and row.startswith("BRDA:"):
            number, _, name, count = row[5:].split(",")
            key = (int(number), name)
            count = 0 if count == "-" else int(count)
            branches[current][key] = max(branches[current].get(key, 0), count)

    # Apply exclusions, then count per file
    report = []
    totals = [0, 0, 0, 0]
    excluded = 0
    for name in sorted(lines):
        source = (ROOT / name).read_text().splitlines()

        def kept(number):
            text = source[number - 1] if number <= len(source) else ""
            return not any(fnmatch.fnmatch(name, glob) and pattern.search(text)
                           for glob, pattern in rules)

        file_lines = {n: c for n, c in lines[name].items() if kept(n)}
        file_branches = {k: c for k, c in branches[name].items() if kept(k[0])}
        excluded += len(lines[name]) - len(file_lines)
        hit_lines = sum(1 for count in file_lines.values() if count)
        hit_branches = sum(1 for count in file_branches.values() if count)
        totals = [totals[0] + hit_lines, totals[1] + len(file_lines),
                  totals[2] + hit_branches, totals[3] + len(file_branches)]
        missed = sorted(n for n, c in file_lines.items() if not c)
        report.append(f"{name:45s} lines {hit_lines:5d}/{len(file_lines):<5d} "
                      f"branches {hit_branches:5d}/{len(file_branches):<5d}"
                      + (f"  missed lines {missed[:12]}" if missed else ""))

    line_percent = 100.0 * totals[0] / max(totals[1], 1)
    branch_percent = 100.0 * totals[2] / max(totals[3], 1)
    report.append(f"total: lines {line_percent:.1f}% ({totals[0]}/{totals[1]}), "
                  f"branches {branch_percent:.1f}% ({totals[2]}/{totals[3]}), "
                  f"{excluded} lines excluded")
    (args.out / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"annotated sources in {args.out / 'annotated'}")
    return 0 if min(line_percent, branch_percent) >= args.goal else 1


if __name__ == "__main__":
    sys.exit(main())
