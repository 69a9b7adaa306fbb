"""Shared steps of the top-level sweeps"""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent

SYMBOL_LINE = re.compile(r"^(.*?): symbol sent (\d+) \(index \d+, tx (\d+)\): MER\s+(-?[\d.]+) dB, "
                         r"ideal MRC\s+(-?[\d.]+) dB, CSI\s+[\d.]+, true\s+[\d.]+ \((-?[\d.]+) dB\)(.*)$")
READING_LINE = re.compile(r"^(.*?): symbol sent (\d+) first cell at cycle \d+, BRANCHn_MER(.*)$")
READING = re.compile(r"(\d+) (-?[\d.]+) dB true (-?[\d.]+) dB")


def parse_list(text, kind=int):
    return [kind(v) for v in text.split(",") if v]


def add_clock_options(parser):
    parser.add_argument("--clk-ppm", default="0", help="clk offsets from 360 MHz in ppm, comma separated")
    parser.add_argument("--adc-ppm", default="0", help="adc_clk offsets from 20.3685 MHz in ppm, comma separated")


def clock_corners(args):
    """Every pair of clk and adc_clk offsets."""
    return [(clk, adc) for clk in parse_list(args.clk_ppm, float) for adc in parse_list(args.adc_ppm, float)]


def signed_tag(value):
    text = f"{abs(value):g}".replace(".", "p")
    return text if value == 0 else ("p" if value > 0 else "m") + text


def corner_tag(corner):
    return f"c{signed_tag(corner[0])}a{signed_tag(corner[1])}"


def clock_plusargs(corner):
    return f"+clk_ppm={corner[0]:g} +adc_ppm={corner[1]:g}"


class Symbol:
    """One symbol sent: its MER, CSI error and BRANCHn_MER readings against their truth."""

    def __init__(self, match):
        self.sent = int(match.group(2))
        self.tx = int(match.group(3))
        self.mer = float(match.group(4))
        self.ideal = float(match.group(5))
        self.csi = float(match.group(6))
        self.hit = sum(int(count) for count in re.findall(r"(\d+) (?:with IMPULSE|erased)", match.group(7)))
        self.readings = []

    def mer_errors(self):
        return [reading - truth for _, reading, truth in self.readings]


def read_symbols(log, name):
    """Every symbol sent in a run's log, in order, and whether the run passed."""
    text = log.read_text(errors="replace") if log.exists() else ""
    symbols = {}
    for line in text.splitlines():
        match = SYMBOL_LINE.match(line)
        if match:
            symbols[int(match.group(2))] = Symbol(match)
            continue
        match = READING_LINE.match(line)
        if match and int(match.group(2)) in symbols:
            symbols[int(match.group(2))].readings = [(int(b), float(value), float(truth))
                                                     for b, value, truth in READING.findall(match.group(3))]
    return [symbols[sent] for sent in sorted(symbols)], f"PASS {name}" in text


def first_within(pairs, bound):
    """Symbol sent from which every later error stays within bound, from (sent, errors) pairs, or None."""
    start = None
    for sent, errors in pairs:
        if any(abs(error) > bound for error in errors):
            start = None
        elif start is None:
            start = sent
    return start


def extremes(pairs, bound):
    """First error of largest size, lowest, highest and the symbol sent from which all stay within bound."""
    pairs = [(sent, errors) for sent, errors in pairs if errors]
    if not pairs:
        return None
    values = [error for _, errors in pairs for error in errors]
    return (max(pairs[0][1], key=abs), min(values), max(values), first_within(pairs, bound))


def format_extremes(figures):
    if figures is None:
        return f"{'-':>6} {'-':>6} {'-':>6} {'-':>5}"
    first, low, high, within = figures
    return f"{first:6.2f} {low:6.2f} {high:6.2f} {within if within else 'never':>5}"


def worst_extremes(runs):
    """Worst of several runs' extremes: the first error of largest size, the lowest, the highest, the latest."""
    runs = [figures for figures in runs if figures is not None]
    if not runs:
        return None
    within = [figures[3] for figures in runs]
    return (max((figures[0] for figures in runs), key=abs), min(figures[1] for figures in runs),
            max(figures[2] for figures in runs), None if None in within else max(within))


def run_points(folder, points, jobs, sim):
    """Write each point's case and test line under folder, then run them all.

    points holds (name, branches, case arguments, plusargs). Failures are the sweep's
    result, so the runner's exit status is not checked.
    """
    cases = ROOT / folder / "cases"
    cases.mkdir(parents=True, exist_ok=True)

    # Write one case and one test line per point
    lines = []
    for name, branches, text, plusargs in points:
        (cases / f"{name}.args").write_text(text + "\n")
        files = ROOT / "dv" / "top" / ("files_1b.f" if branches == 1 else "files.f")
        lines.append(f"{name} tb_top {files} +prepare=dv/top/case_truth.py,--args-dir,{folder}/cases,"
                     f"--figures,channel {plusargs}")
    (ROOT / folder / "tests.txt").write_text("\n".join(lines) + "\n")
    print(f"sweep: {len(points)} runs, {jobs} at a time", flush=True)

    # Run them
    subprocess.run([sys.executable, str(ROOT / "scripts" / "run_tests.py"), "--lists",
                    str(folder / "tests.txt"), "--jobs", str(jobs), "--work",
                    str(ROOT / folder / "test")] + (["--sim", sim] if sim else []), cwd=ROOT)
