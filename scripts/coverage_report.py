#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from the tests' Verilator coverage files.

Only tests that passed are merged. A line counts as covered when a block or
branch point that holds it was reached, as in Verilator's own line figures. A
branch point is one arm of an if, else if, case or conditional operator, counted
once per source position over all instances. Cover properties of the checkers are
listed with their counts.
"""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
# Verilator files case items and else-if arms as line points; they are branches too
ARMS = ("case", "elsif", "if", "else")
RESULT = re.compile(r"^(PASS|FAIL|XFAIL|XPASS) (\S+)")


def read_exclusions(path):
    """Lines of the form: path glob | regular expression on the source line | reason."""
    rules = []
    if not path.exists():
        sys.exit(f"missing exclusion file {path}")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not parts[0] or not parts[1] or not parts[2]:
            sys.exit(f"{path}:{number}: expected 'glob | regex | reason'")
        rules.append({"glob": parts[0], "pattern": re.compile(parts[1]), "reason": parts[2],
                      "where": f"{path.name}:{number}", "lines": 0, "branches": 0})
    return rules


def read_file_list(path, seen=None):
    """Source files of a .f list, paths from the repository root."""
    seen = seen if seen is not None else set()
    files = []
    words = re.sub(r"//[^\n]*", "", path.read_text()).split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            nested = ROOT / words[index + 1]
            if nested not in seen:
                seen.add(nested)
                files += read_file_list(nested, seen)
            index += 2
            continue
        if not word.startswith(("-", "+")):
            files.append(word)
        index += 1
    return files


def unit_of_files():
    """Unit name of every shipped RTL file, from the per-unit file lists."""
    units = {}
    for file_list in sorted((ROOT / "rtl").glob("*.f")):
        if file_list.name == "ool_top.f":
            continue
        for name in read_file_list(file_list, set()):
            units.setdefault(name, file_list.stem)
    for name in read_file_list(ROOT / "rtl" / "ool_top.f", set()):
        units.setdefault(name, "top")
    return units


def parse_span(text, line):
    lines = set()
    for part in (text or "").split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines or {line}

def read_points(path):
    """Coverage points of a merged Verilator file, summed over instances."""
    points = defaultdict(int)
    spans = {}
    for number, row in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not row.startswith("C '"):
            if row.startswith("#") or not row.strip():
                continue
            sys.exit(f"{path}:{number}: unparsed line")
        match = re.match(r"^C '(.*)' (\d+)$", row)
        if not match:
            sys.exit(f"{path}:{number}: unparsed point")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        page = fields.get("page", "").split("/")[0]
        key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""), page,
               fields.get("o", ""))
        points[key] += int(match.group(2))
        # An arm without statements holds its own line
        spans.setdefault(key, parse_span(fields.get("S"), key[1]))
    return points, spans


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", type=Path, default=ROOT / "build" / "coverage" / "test")
    parser.add_argument("--results", type=Path, help="test runner log; only PASS tests count")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage_exclusions.txt")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--regions", type=int, default=25, help="uncovered regions to list")
    args = parser.parse_args()

    data = sorted(args.tests.glob("*/coverage.dat"))
    if args.results:
        if not args.results.exists():
            print(f"FAIL coverage: no test results in {args.results}")
            return 1
        passed = {match.group(2) for match in map(RESULT.match, args.results.read_text().splitlines())
                  if match and match.group(1) == "PASS"}
        left_out = sorted(path.parent.name for path in data if path.parent.name not in passed)
        data = [path for path in data if path.parent.name in passed]
        if left_out:
            print(f"left out {len(left_out)} tests that did not pass: {' '.join(left_out)}")
    if not data:
        print("FAIL coverage: no coverage data from a passing test")
        return 1
    args.out.mkdir(parents=True, exist_ok=True)

    # Merge the tests and write an annotated copy of the sources
    print(f"merging {len(data)} coverage files", flush=True)
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"), str(merged)],
                   check=True, capture_output=True)
    points, spans = read_points(merged)

    units = unit_of_files()
    rules = read_exclusions(args.exclusions)
    sources = {}

    def source_line(name, number):
        if name not in sources:
            sources[name] = (ROOT / name).read_text().splitlines()
        text = sources[name]
        return text[number - 1] if 0 < number <= len(text) else ""

    # A rule sees the point's line and the line after it, so that an arm such as
    # a case default can be told apart by its first statement
    def excluded_by(name, number):
        text = source_line(name, number) + "\n" + source_line(name, number + 1)
        for rule in rules:
            if fnmatch.fnmatch(name, rule["glob"]) and rule["pattern"].search(text):
                return rule
        return None

    # Lines and branches of rtl/, cover properties of the checkers
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(dict)
    covers = {}
    for key, count in points.items():
        path = Path(key[0]).resolve()
        try:
            name = str(path.relative_to(ROOT))
        except ValueError:
            continue
        page = key[3]
        if page == "v_user":
            covers[(name, key[1], key[2], key[4])] = count
            continue
        if not name.startswith("rtl/") or page not in ("v_line", "v_branch"):
            continue
        rule = excluded_by(name, key[1])
        arm = page == "v_branch" or key[4] in ARMS
        if rule:
            rule["branches" if arm else "lines"] += 1
            continue
        if arm:
            branch_hits[name][key[1:3] + (key[4],)] = count
        for number in spans[key]:
            if excluded_by(name, number):
                continue
            line_hits[name][number] = max(line_hits[name].get(number, 0), count)

    # Per file, per unit and in total
    report = []
    unit_totals = defaultdict(lambda: [0, 0, 0, 0])
    regions = []
    for name in sorted(set(line_hits) | set(branch_hits)):
        file_lines = line_hits[name]
        file_branches = branch_hits[name]
        counts = [sum(1 for c in file_lines.values() if c), len(file_lines),
                  sum(1 for c in file_branches.values() if c), len(file_branches)]
        unit = units.get(name, "other")
        unit_totals[unit] = [a + b for a, b in zip(unit_totals[unit], counts)]
        report.append(f"{name:40s} lines {counts[0]:5d}/{counts[1]:<5d} "
                      f"branches {counts[2]:5d}/{counts[3]:<5d}")
        # Runs of missed lines, allowing gaps of lines without points
        missed = sorted(n for n, c in file_lines.items() if not c)
        run = []
        for number in missed:
            if run and any(n in file_lines and file_lines[n] for n in range(run[-1] + 1, number)):
                regions.append((name, run))
                run = []
            run.append(number)
        if run:
            regions.append((name, run))

    # Verilator places no point in a file of continuous assignments and instances
    # alone; any other shipped file without points was not measured
    shipped = [name for name in units if name.endswith(".v")]
    pointless = [name for name in shipped if name not in line_hits and name not in branch_hits]
    procedural = re.compile(r"\balways\b|\binitial\b|\?")
    unmeasured = sorted(name for name in pointless
                        if procedural.search((ROOT / name).read_text()))
    structural = sorted(set(pointless) - set(unmeasured))

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    summary = ["Coverage of rtl/ over the passing tests", ""]
    summary.append(f"{'unit':12s} {'lines':>16s} {'branches':>16s}")
    totals = [0, 0, 0, 0]
    for unit in sorted(unit_totals):
        hit_lines, lines, hit_branches, branches = unit_totals[unit]
        totals = [a + b for a, b in zip(totals, unit_totals[unit])]
        summary.append(f"{unit:12s} {percent(hit_lines, lines):5.1f}% {hit_lines:4d}/{lines:<5d} "
                       f"{percent(hit_branches, branches):5.1f}% {hit_branches:4d}/{branches:<5d}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    summary.append(f"{'total':12s} {line_percent:5.1f}% {totals[0]:4d}/{totals[1]:<5d} "
                   f"{branch_percent:5.1f}% {totals[2]:4d}/{totals[3]:<5d}")
    summary += ["", "Files", *report, ""]

    summary.append("Exclusions")
    for rule in rules:
        summary.append(f"  {rule['where']}: {rule['glob']} | {rule['pattern'].pattern}: "
                       f"{rule['lines']} block and {rule['branches']} branch points. {rule['reason']}")
        if not rule["lines"] and not rule["branches"]:
            summary.append("    (matches no point)")
    if not rules:
        summary.append("  none")
    summary.append("")

    regions.sort(key=lambda item: -len(item[1]))
    summary.append(f"Largest uncovered regions (of {len(regions)})")
    for name, run in regions[:args.regions]:
        text = source_line(name, run[0]).strip()
        summary.append(f"  {name}:{run[0]}-{run[-1]} ({len(run)} lines) {text[:60]}")
    summary.append("")

    summary.append(f"Cover properties: {sum(1 for c in covers.values() if c)} of {len(covers)} reached")
    for (name, line, column, comment), count in sorted(covers.items()):
        summary.append(f"  {name}:{line} {comment or 'cover'}: {count}")
    summary.append("")

    if structural:
        summary.append("Files without points (assignments and instances only): "
                       + " ".join(structural))
        summary.append("")

    failed = False
    if unmeasured:
        failed = True
        summary.append(f"FAIL {len(unmeasured)} shipped files have no coverage points: "
                       + " ".join(unmeasured))
    for what, value in (("lines", line_percent), ("branches", branch_percent)):
        if value < args.goal:
            failed = True
            summary.append(f"FAIL {what} {value:.1f}% below the goal of {args.goal:.0f}%")
    if not failed:
        summary.append(f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")

    (args.out / "summary.txt").write_text("\n".join(summary) + "\n")
    print("\n".join(summary))
    print(f"annotated sources in {args.out / 'annotated'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
