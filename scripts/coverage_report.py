#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover points.

Only tests that passed are merged. A line counts as covered when a block or
branch point that holds it was reached, as in Verilator's own line figures. A
branch point is one arm of an if, else if, case or conditional operator, counted
once per source position over all instances.

Cover properties are counted per checker module and label, summed over
instances and over two sources: the Verilator coverage files of this run, and
the COVER lines that the top-level checkers print at the end of each passing
top-level test of the last make test. Every cover property must be reached or
be listed as a known miss, and every point of the test plan's table must exist.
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
    modules = {}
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
        page, _, module = fields.get("page", "").partition("/")
        key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""), page,
               fields.get("o", ""))
        if page == "v_user":
            # Verilator names a parameterized module's copy <module>__<suffix>
            modules[key] = module.split("__")[0]
        points[key] += int(match.group(2))
        # An arm without statements holds its own line
        spans.setdefault(key, parse_span(fields.get("S"), key[1]))
    return points, spans, modules


def rst_table(path, heading):
    """Rows of the first simple table under a heading, as lists of cell texts.

    A row whose first cell is empty continues the row above it.
    """
    if not path.exists():
        sys.exit(f"missing document {path}")
    lines = path.read_text().splitlines()
    for number in range(len(lines) - 1):
        if lines[number].strip() == heading and re.fullmatch(r"[-=~^]{3,}", lines[number + 1].strip()):
            break
    else:
        sys.exit(f"{path}: no section '{heading}'")
    borders = []
    for index in range(number + 2, len(lines)):
        if re.fullmatch(r"=+( +=+)+", lines[index].strip()):
            borders.append(index)
            if len(borders) == 3:
                break
        elif not borders and re.fullmatch(r"[-=~^]{3,}", lines[index].strip()):
            break
    if len(borders) != 3:
        sys.exit(f"{path}: no table under '{heading}'")
    spans = [match.span() for match in re.finditer(r"=+", lines[borders[0]])]
    rows = []
    for text in lines[borders[1] + 1:borders[2]]:
        if not text.strip():
            continue
        cells = [text[start:(spans[column + 1][0] if column + 1 < len(spans) else len(text))].strip()
                 for column, (start, _) in enumerate(spans)]
        if cells[0] or not rows:
            rows.append(cells)
        else:
            rows[-1] = [" ".join(filter(None, pair)) for pair in zip(rows[-1], cells)]
    return rows


def named_points(rows, path, what):
    """(checker, label) pairs of a table whose first columns are label and checker."""
    points = {}
    for row in rows:
        label, checker = row[0], row[1] if len(row) > 1 else ""
        if not re.fullmatch(r"c_\w+", label) or not re.fullmatch(r"ool_\w+", checker):
            sys.exit(f"{path}: {what} row '{label}' needs a cover label and a checker module")
        if (checker, label) in points:
            sys.exit(f"{path}: {what} lists {checker} {label} twice")
        points[(checker, label)] = row[-1]
    return points


def top_level_covers(results_path, work):
    """Cover counts from the COVER lines of the passing top-level tests of make test."""
    sys.path.insert(0, str(ROOT / "scripts"))
    import run_tests
    names = [test.name for test in run_tests.read_tests(["dv/top/tests.txt", "dv/top/*/tests.txt"])]
    counts = defaultdict(int)
    problems = []
    if not results_path.exists():
        return counts, [f"no results of make test in {results_path}: run make test first"], []
    results = {match.group(2): match.group(1)
               for match in map(RESULT.match, results_path.read_text().splitlines()) if match}
    counted = []
    for name in names:
        if name not in results:
            problems.append(f"no result of top-level test {name} in {results_path}")
            continue
        if results[name] != "PASS":
            continue
        log = work / name / "sim.log"
        if not log.exists():
            problems.append(f"no log of top-level test {name} ({log})")
            continue
        lines = [line for line in log.read_text(errors="replace").splitlines()
                 if line.startswith("COVER ")]
        if not lines:
            problems.append(f"no COVER lines in the log of top-level test {name}")
            continue
        for line in lines:
            match = re.fullmatch(r"COVER (\w+) (c_\w+) (\d+)", line.strip())
            if not match:
                problems.append(f"{log}: unparsed line '{line}'")
                continue
            counts[(match.group(1), match.group(2))] += int(match.group(3))
        counted.append(name)
    return counts, problems, counted


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", type=Path, default=ROOT / "build" / "coverage" / "test")
    parser.add_argument("--results", type=Path, help="test runner log; only PASS tests count")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage_exclusions.txt")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--regions", type=int, default=25, help="uncovered regions to list")
    parser.add_argument("--plan", type=Path, default=ROOT / "doc" / "verification.rst",
                        help="test plan with the cover point table")
    parser.add_argument("--known-issues", type=Path, default=ROOT / "doc" / "known_issues.rst")
    parser.add_argument("--top-results", type=Path, default=ROOT / "build" / "test" / "results.txt",
                        help="results.txt of the last make test; its folder holds the test logs")
    args = parser.parse_args()

    plan_points = named_points(rst_table(args.plan, "Cover points"), args.plan, "cover point")
    known_misses = named_points(rst_table(args.known_issues, "Cover points not reached"),
                                args.known_issues, "known miss")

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
    points, spans, modules = read_points(merged)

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
    cover_counts = defaultdict(int)
    for key, count in points.items():
        path = Path(key[0]).resolve()
        try:
            name = str(path.relative_to(ROOT))
        except ValueError:
            continue
        page = key[3]
        if page == "v_user":
            cover_counts[(modules[key], key[4] or f"{Path(name).name}:{key[1]}")] += count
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

    # Cover properties of both sources against the plan and the known misses
    top_counts, top_problems, top_tests = top_level_covers(args.top_results, args.top_results.parent)
    for point, count in top_counts.items():
        cover_counts[point] += count
    cover_failures = list(top_problems)
    summary.append(f"Cover properties: {sum(1 for c in cover_counts.values() if c)} of "
                   f"{len(cover_counts)} reached, over this run and {len(top_tests)} passing "
                   f"top-level tests of {args.top_results}")
    for (checker, label), count in sorted(cover_counts.items()):
        note = ""
        if (checker, label) in plan_points:
            note = " (test plan)"
        if not count and (checker, label) in known_misses:
            note += " known miss"
        elif not count:
            cover_failures.append(f"{checker} {label} not reached and not a known miss")
        elif (checker, label) in known_misses:
            note += " reached, though listed as a known miss"
        summary.append(f"  {checker} {label}: {count}{note}")
    for checker, label in sorted(plan_points):
        if (checker, label) not in cover_counts:
            cover_failures.append(f"{checker} {label} of the test plan is in no checker that ran")
    for checker, label in sorted(known_misses):
        if (checker, label) not in cover_counts:
            cover_failures.append(f"{checker} {label}, a known miss, is in no checker that ran")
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
    for problem in cover_failures:
        failed = True
        summary.append(f"FAIL coverage: {problem}")
    if not failed:
        plan_hit = sum(1 for point in plan_points if cover_counts.get(point))
        summary.append(f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
                       f"{plan_hit} of {len(plan_points)} test plan cover points reached")

    (args.out / "summary.txt").write_text("\n".join(summary) + "\n")
    print("\n".join(summary))
    print(f"annotated sources in {args.out / 'annotated'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
