"""Shared steps of the top-level sweeps"""

import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent


def parse_list(text, kind=int):
    return [kind(v) for v in text.split(",") if v]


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
