#!/usr/bin/env python3
"""One-line RTL mutants: draw rows into the table, or run the enabled ones."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WAIVED = ROOT / "dv" / "mutants" / "waived.txt"
PROOFS = ROOT / "formal" / "mutants"
KNOWN = ROOT / "dv" / "mutants" / "known_survivors.txt"
MAX_WAIVED = 2
COLUMNS = ["id", "unit", "file", "line", "kind", "test", "old", "new"]
HEADER = [
    "# Deliberate test bugs: each row is applied to a copy of the RTL, never to the tree.",
    "# Rows are only appended. A row leaves only if it does not build or its line is gone.",
]

SKIP = re.compile(
    r"^\s*($|//|/\*|\*|`|module\b|endmodule\b|input\b|output\b|inout\b|wire\b|reg\b|"
    r"localparam\b|parameter\b|genvar\b|integer\b|generate\b|endgenerate\b|begin\b|end\b|"
    r"else\s*(begin)?\s*$|\)|\.\w+\s*\(|#\(|always\b|initial\b|task\b|function\b|case\b|"
    r"endcase\b|default:\s*$)")
CONTROL = re.compile(
    r"\bif\s*\(|valid|ready|rst|count|state|_ptr|pointer|bin_|gray|level|full|empty|"
    r"enable|issue|select|_en\b|\bwe\b|\ben\b|in_flight|head|phase")

# Operators in a fixed order: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne_to_eq", re.compile(r"!=(?!=)"), "=="),
    ("plus_to_minus", re.compile(r"(?<=\s)\+(?=\s)"), "-"),
    ("minus_to_plus", re.compile(r"(?<=\s)-(?=\s)"), "+"),
    ("and_to_or", re.compile(r"&&"), "||"),
    ("or_to_and", re.compile(r"\|\|"), "&&"),
    ("bitand_to_bitor", re.compile(r"(?<=\s)&(?=\s)"), "|"),
    ("bitxor_to_bitor", re.compile(r"(?<=\s)\^(?=\s)"), "|"),
    ("lt_to_le", re.compile(r"(?<=\s)<(?=\s)"), "<="),
    ("drop_reset", re.compile(r"if \((\w*rst\w*)\)"), "if (1'b0)"),
    ("invert_condition", re.compile(r"if \((.*)\) begin"), r"if (!(\1)) begin"),
    ("swap_ternary", re.compile(r"\?\s*([^:?;]+?)\s*:\s*([^;]+?)\s*;"), r"? \2 : \1;"),
    ("constant_plus_one", re.compile(r"(?<![\w'])(\d+)'([bdh])([0-9a-fA-F]+)\b"), None),
    ("stuck_bit", re.compile(r"\b(\w+)\[(\d+)\]"), r"1'b0"),
    ("drop_not", re.compile(r"!(?=[\w(])"), ""),
]


def constant_plus_one(match):
    width, base, digits = match.group(1), match.group(2), match.group(3)
    radix = {"b": 2, "d": 10, "h": 16}[base]
    value = (int(digits, radix) + 1) % (1 << int(width))
    text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
    return f"{width}'{base}{text}"


def mutations(text):
    """Every operator that changes this line, as (name, new text)."""
    found = []
    for name, pattern, replacement in OPERATORS:
        match = pattern.search(text)
        if not match:
            continue
        if name == "constant_plus_one":
            new = text[:match.start()] + constant_plus_one(match) + text[match.end():]
        else:
            new = text[:match.start()] + match.expand(replacement) + text[match.end():]
        if new != text:
            found.append((name, new))
    return found


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def unit_files(unit):
    file_list = ROOT / "rtl" / f"{unit}.f"
    if file_list.exists():
        names = [line.split("//")[0].strip() for line in file_list.read_text().splitlines()]
        return [name for name in names if name.endswith(".v")]
    return sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl" / unit).glob("*.v"))


def random_source(seed):
    """A fixed byte stream for shuf, made from the seed."""
    path = ROOT / "build" / "mutants" / f"random_source_{seed}"
    path.parent.mkdir(parents=True, exist_ok=True)
    block = hashlib.sha256(str(seed).encode()).digest()
    data = bytearray()
    while len(data) < 1 << 16:
        block = hashlib.sha256(block).digest()
        data += block
    path.write_bytes(bytes(data))
    return path


def shuffled(lines, seed):
    result = subprocess.run(["shuf", f"--random-source={random_source(seed)}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def default_test(unit, file):
    module = Path(file).stem.removeprefix("ool_")
    tests_file = ROOT / "dv" / "unit" / unit / "tests.txt"
    names = []
    if tests_file.exists():
        names = [line.split()[0] for line in tests_file.read_text().splitlines()
                 if line.strip() and not line.startswith("#")]
    for name in names:
        if name == f"{unit}_{module}":
            return name
    for name in names:
        if module.startswith(name.removeprefix(f"{unit}_")):
            return name
    return None


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = [name for name in unit_files(args.unit)
             if not args.files or any(part in name for part in args.files.split(","))]
    if not args.test:
        files = [name for name in files if default_test(args.unit, name)]
    candidates = {"control": [], "data": []}
    for name in files:
        for number, text in enumerate((ROOT / name).read_text().splitlines(), 1):
            if SKIP.match(text) or (name, str(number)) in taken or not mutations(text):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            candidates[kind].append(f"{name}:{number}")

    # Half control, half data, drawn with shuf from a fixed source
    want_control = (args.count + 1) // 2 if args.kind == "both" else (
        args.count if args.kind == "control" else 0)
    want = {"control": want_control, "data": args.count - want_control}
    next_id = max([int(row["id"].lstrip("M")) for row in rows] + [0]) + 1
    new_rows = []
    for kind in ("control", "data"):
        for entry in shuffled(candidates[kind], args.seed)[:want[kind]]:
            name, number = entry.rsplit(":", 1)
            text = (ROOT / name).read_text().splitlines()[int(number) - 1]
            options = mutations(text)
            pick = int(hashlib.sha256(f"{args.seed}:{entry}".encode()).hexdigest(), 16)
            operator, new = options[pick % len(options)]
            test = args.test or default_test(args.unit, name)
            new_rows.append({"id": f"M{next_id:03d}", "unit": args.unit, "file": name,
                             "line": number, "kind": kind, "test": test,
                             "old": text.strip(), "new": new.strip()})
            print(f"drew M{next_id:03d} {kind} {name}:{number} {operator}: {text.strip()}")
            next_id += 1

    # Append only
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "a") as table:
        if not rows and TABLE.stat().st_size == 0:
            table.write("\n".join(HEADER) + "\n" + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    return 0


def run_one(row, args):
    copy = ROOT / "build" / "mutants" / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Follow the line when edits above it moved it, to the nearest copy
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return "ERROR", "line gone"
        number = min(matches, key=lambda match: abs(match - number))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    # A mutant with an equivalence job is proved, not tested
    job = PROOFS / f"{row['id']}.eqy"
    if job.exists():
        return prove_equivalent(row, job, copy)

    command = [sys.executable, str(ROOT / "scripts" / "run_tests.py"), "--test", row["test"],
               "--seed", str(args.seed), "--jobs", "1", "--rtl", str(copy / "rtl"),
               "--work", str(copy / "test"), "--build-check"]
    result = subprocess.run(command, capture_output=True, text=True)
    report = [line for line in result.stdout.splitlines()
              if line.startswith(("PASS ", "FAIL "))]
    if not report:
        return "ERROR", "no result from the test runner"
    line = report[0]
    if line.startswith("PASS "):
        return "SURVIVED", ""
    reason = line[line.find("(") + 1:line.rfind(")")]
    if reason.startswith(("build", "timeout", "missing file", "could not start", "runner")):
        return "ERROR", reason
    return "KILLED", reason


def prove_equivalent(row, job, copy):
    work = copy / "proof"
    work.mkdir(parents=True, exist_ok=True)
    text = job.read_text().replace("@ROOT@", str(ROOT)).replace("@COPY@", str(copy))
    (work / "job.eqy").write_text(text)
    try:
        result = subprocess.run(["eqy", "-f", "job.eqy"], cwd=work, capture_output=True,
                                text=True, timeout=900)
    except FileNotFoundError:
        return "ERROR", "equivalence checker not found"
    except subprocess.TimeoutExpired:
        return "ERROR", "timeout in the equivalence proof"
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return "EQUIVALENT", "proved equal to the original"
    return "ERROR", f"equivalence not proved (exit {result.returncode})"


def run(args):
    rows = read_table()
    enabled = set()
    if ENABLED.exists():
        enabled = {line.split("#")[0].strip() for line in ENABLED.read_text().splitlines()}
        enabled.discard("")
    units = set(args.units.split(",")) if args.units else enabled
    rows = [row for row in rows if row["unit"] in units]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id.split(",")]
    print(f"running {len(rows)} mutants of {', '.join(sorted(units)) or 'no unit'}", flush=True)
    waived = {}
    if WAIVED.exists():
        for line in WAIVED.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                mutant, _, reason = line.partition(" ")
                waived[mutant] = reason.strip()
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                mutant, _, reason = line.partition(" ")
                known[mutant] = reason.strip()
    if len(waived) > MAX_WAIVED:
        print(f"ERROR {len(waived)} waivers, at most {MAX_WAIVED} are allowed", flush=True)
        return 1
    counts = {"KILLED": 0, "EQUIVALENT": 0, "SURVIVED": 0, "WAIVED": 0, "KNOWN-SURVIVOR": 0,
              "ERROR": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, args): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, reason = future.result()
            if verdict == "SURVIVED" and row["id"] in waived:
                verdict, reason = "WAIVED", waived[row["id"]]
            elif verdict == "SURVIVED" and row["id"] in known:
                verdict, reason = "KNOWN-SURVIVOR", known[row["id"]]
            counts[verdict] += 1
            where = f"{row['file']}:{row['line']}"
            detail = f" ({reason})" if reason else ""
            print(f"{verdict} {row['id']} {row['test']} {where}{detail}", flush=True)
    print(f"{counts['KILLED']} killed, {counts['EQUIVALENT']} equivalent, "
          f"{counts['SURVIVED']} survived, {counts['WAIVED']} waived, "
          f"{counts['KNOWN-SURVIVOR']} known survivors, {counts['ERROR']} errors")
    return 0 if counts["SURVIVED"] == 0 and counts["ERROR"] == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    modes = parser.add_subparsers(dest="mode", required=True)
    draw_mode = modes.add_parser("draw", help="append new rows to the table")
    draw_mode.add_argument("--unit", required=True)
    draw_mode.add_argument("--count", type=int, required=True)
    draw_mode.add_argument("--kind", choices=["both", "control", "data"], default="both")
    draw_mode.add_argument("--files", help="only files whose path holds one of these words")
    draw_mode.add_argument("--test", help="the test that should kill them")
    draw_mode.add_argument("--seed", type=int, default=1)
    run_mode = modes.add_parser("run", help="run the rows of the enabled units")
    run_mode.add_argument("--units", help="comma-separated units instead of enabled.txt")
    run_mode.add_argument("--id", help="comma-separated mutant ids")
    run_mode.add_argument("--seed", type=int, default=1)
    run_mode.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    return draw(args) if args.mode == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
