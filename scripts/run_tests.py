#!/usr/bin/env python3
"""Test runner: finds tests.txt files, runs each test in build/test/<name>/."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TEST_LISTS = ["dv/unit/*/tests.txt", "dv/top/tests.txt", "dv/top/*/tests.txt"]
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
DEFAULT_TIMEOUT = 600

FAIL_PATTERNS = [
    re.compile(r"\bFAIL\b"),
    re.compile(r"^\s*ERROR\b", re.M),
    re.compile(r"%Error"),
    re.compile(r"\$error"),
    re.compile(r"assertion failed", re.I),
    re.compile(r"^\s*%?Fatal", re.M | re.I),
]
PATH_OPTIONS = ("-v", "-y")


class Test:
    def __init__(self, name, top, file_list, plusargs, folder):
        self.name = name
        self.top = top
        self.file_list = file_list
        self.plusargs = []
        self.timeout = DEFAULT_TIMEOUT
        self.timed = False
        self.random_init = []
        self.prepare = []
        self.folder = folder
        for word in plusargs:
            if word.startswith("+prepare="):
                self.prepare = word.split("=", 1)[1].split(",")
            elif word.startswith("+timeout="):
                self.timeout = float(word.split("=", 1)[1])
                self.timed = True
            elif word.startswith("+random_init="):
                self.random_init += word.split("=", 1)[1].split(",")
            else:
                self.plusargs.append(word)


def read_tests(patterns):
    tests = []
    for pattern in patterns:
        for list_file in sorted(ROOT.glob(pattern)):
            folder = list_file.parent
            for line_number, line in enumerate(list_file.read_text().splitlines(), 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                words = line.split()
                if len(words) < 3:
                    sys.exit(f"{list_file}:{line_number}: expected <name> <top> <files.f>")
                tests.append(Test(words[0], words[1], folder / words[2], words[3:], folder))
    names = [test.name for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit("duplicate test names: " + " ".join(duplicates))
    return tests


def read_known_failures():
    known = {}
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


RTL_OVERRIDE = None


def resolve(path, root):
    """Resolve a path from the repo root; --rtl swaps the rtl/ folder for a copy."""
    path = Path(os.path.expandvars(path))
    if not path.is_absolute():
        if RTL_OVERRIDE and path.parts[:1] == ("rtl",):
            return (RTL_OVERRIDE / Path(*path.parts[1:])).resolve()
        path = root / path
    return path.resolve()


def flatten_file_list(list_path, root, out, seen):
    """Expand a file list into absolute paths; paths count from the repo root."""
    if list_path in seen:
        raise ValueError(f"file list included twice: {list_path}")
    seen.add(list_path)
    if not list_path.exists():
        raise FileNotFoundError(f"missing file list {list_path}")
    words = []
    for line in list_path.read_text().splitlines():
        line = re.split(r"//|#", line, maxsplit=1)[0]
        words += shlex.split(line)
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            flatten_file_list(resolve(words[index + 1], root), root, out, seen)
            index += 2
            continue
        if word in ("-I", "-incdir"):
            out.append(f"+incdir+{resolve(words[index + 1], root)}")
            index += 2
            continue
        if word in PATH_OPTIONS:
            out.append(f"{word} {resolve(words[index + 1], root)}")
            index += 2
            continue
        if word.startswith("+incdir+"):
            for folder in word[len("+incdir+"):].split("+"):
                if folder:
                    out.append(f"+incdir+{resolve(folder, root)}")
        elif word.startswith("-I") and len(word) > 2:
            out.append(f"+incdir+{resolve(word[2:], root)}")
        elif word.startswith(("+", "-")):
            out.append(word)
        else:
            source = resolve(word, root)
            if not source.exists():
                raise FileNotFoundError(f"missing source {word} (from {list_path})")
            out.append(str(source))
        index += 1
    return out


def fill(template, **values):
    text = template
    for key, value in values.items():
        text = text.replace("{" + key + "}", str(value))
    return text


BUILD_LOCKS = {}
BUILD_LOCKS_GUARD = threading.Lock()


def build_key(command, flat):
    """Hash of a build command and of every source and include file it reads."""
    digest = hashlib.sha256(shlex.join(command).encode())
    for word in flat:
        if word.startswith("+incdir+"):
            paths = sorted(Path(word[len("+incdir+"):]).glob("*.*h"))
        elif word.startswith(("+", "-")):
            digest.update(word.encode())
            continue
        else:
            paths = [Path(word)]
        for path in paths:
            digest.update(str(path).encode())
            digest.update(path.read_bytes())
    return digest.hexdigest()[:16]


def verilator_commands(test, args, flat_list, work, flat=None):
    flags = shlex.split(os.environ.get("VERILATOR_SIM_FLAGS", ""))
    build = [os.environ.get("VERILATOR", "verilator"), "--binary", "--timing", "--assert",
             "-Mdir", "obj_dir", "--top-module", test.top, "-f", str(flat_list), *flags]
    run_args = [f"+verilator+seed+{args.seed}"]
    if test.random_init:
        build += ["--x-initial", "unique", "--x-assign", "unique"]
        run_args.append("+verilator+rand+reset+2")
    if args.coverage:
        build += shlex.split(os.environ.get("VERILATOR_COVERAGE_FLAGS", "--coverage-line"))
        run_args.append("+verilator+coverage+file+coverage.dat")
    if args.build_cache and flat is not None:
        # Tests with the same sources and options share one build
        key = build_key([word if word != str(flat_list) else "files.f" for word in build], flat)
        folder = args.work / "_builds" / key
        build[build.index("-Mdir") + 1] = str(folder / "obj_dir")
        return [build, [str(folder / "obj_dir" / f"V{test.top}"), *run_args]], folder
    run = [str(work / "obj_dir" / f"V{test.top}"), *run_args]
    return [build, run], None


def command_commands(test, args, flat_list):
    template = os.environ.get("SIM_CMD")
    if not template:
        raise RuntimeError("SIM_CMD is not set (the Makefile takes it from tools/tools.mk)")
    extra = ""
    for module in test.random_init:
        extra += " " + fill(os.environ.get("SIM_RANDOM_INIT", ""), seed=args.seed, module=module)
    text = fill(template, files=flat_list, top=test.top, seed=args.seed)
    return [shlex.split(text) + shlex.split(extra)]


def run_test(test, args):
    work = args.work / test.name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    log_path = work / "sim.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            flat = flatten_file_list(test.file_list.resolve(), ROOT, [], set())
        except (OSError, ValueError) as error:
            log.write(f"ERROR {error}\n")
            return "missing file", 0.0
        # The shared definitions are included from rtl/
        flat.insert(0, f"+incdir+{resolve('rtl', ROOT)}")
        flat_list = work / "files.f"
        flat_list.write_text("\n".join(flat) + "\n")
        plusargs = [f"+seed={args.seed}", f"+test={test.name}", f"+root={ROOT}", *test.plusargs]
        shared_build = None
        if args.sim == "verilator":
            steps, shared_build = verilator_commands(test, args, flat_list, work, flat)
        else:
            steps = command_commands(test, args, flat_list)
        steps[-1] += plusargs
        if args.build_check:
            steps.insert(0, shlex.split(fill(os.environ["SIM_BUILD_CHECK"], files=flat_list,
                                             top=test.top)))
        # Run the test's own preparation, such as its generator case, before the build
        if test.prepare:
            steps.insert(0, [sys.executable, str(resolve(test.prepare[0], ROOT)), test.name,
                             "--seed", str(args.seed), *test.prepare[1:]])
        for step in steps:
            if shared_build is not None and step is steps[-2]:
                reason = shared_build_step(step, shared_build, work, log, args)
                if reason:
                    return reason, time.monotonic() - start
                # The test's own time limit starts after a shared build
                start = time.monotonic()
                continue
            log.write("# " + shlex.join(step) + "\n")
            log.flush()
            remaining = test.timeout - (time.monotonic() - start)
            if remaining <= 0:
                return "timeout", time.monotonic() - start
            try:
                process = subprocess.Popen(step, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                           start_new_session=True)
            except OSError as error:
                log.write(f"ERROR {error}\n")
                return "could not start", time.monotonic() - start
            try:
                returncode = process.wait(timeout=remaining)
            except subprocess.TimeoutExpired:
                # Kill the whole group, because a build forks compilers
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return f"timeout after {test.timeout:.0f} s", time.monotonic() - start
            if returncode != 0:
                what = "simulator" if step is steps[-1] else "build"
                reason = f"{what} exit {returncode}"
                if returncode < 0:
                    reason = f"{what} killed by signal {-returncode}"
                return reason, time.monotonic() - start
    elapsed = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    for pattern in FAIL_PATTERNS:
        match = pattern.search(text)
        if match:
            line = text[text.rfind("\n", 0, match.start()) + 1:].split("\n", 1)[0].strip()
            return f"log: {line[:100]}", elapsed
    if not re.search(rf"^\s*(\[\d+\]\s*)?PASS {re.escape(test.name)}\b", text, re.M):
        return f"no 'PASS {test.name}' in log", elapsed
    return None, elapsed


def shared_build_step(step, folder, work, log, args):
    """Build once per key; later tests with the same key wait and reuse it."""
    with BUILD_LOCKS_GUARD:
        lock = BUILD_LOCKS.setdefault(str(folder), threading.Lock())
    with lock:
        done = folder / "built"
        if done.exists():
            log.write(f"# reusing the build in {folder}\n")
            log.flush()
            return None
        folder.mkdir(parents=True, exist_ok=True)
        log.write("# " + shlex.join(step) + "\n")
        log.flush()
        process = subprocess.Popen(step, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            returncode = process.wait(timeout=args.build_timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return f"build timeout after {args.build_timeout:.0f} s"
        if returncode != 0:
            return f"build exit {returncode}"
        done.write_text(shlex.join(step) + "\n")
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", default="", help="run only these tests (comma separated)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim", default=os.environ.get("SIM", "default"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--list", action="store_true", help="print the tests and stop")
    parser.add_argument("--rtl", type=Path, help="use this copy of the rtl/ folder")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "test",
                        help="folder for the tests' own folders")
    parser.add_argument("--lists", default="",
                        help="read tests from these tests.txt patterns instead (comma separated)")
    parser.add_argument("--build-check", action="store_true",
                        help="compile alone first, so that a build error is told apart")
    parser.add_argument("--build-cache", action="store_true",
                        help="Verilator: share one build among tests with the same sources")
    parser.add_argument("--build-timeout", type=float, default=3600,
                        help="time limit of a shared build, apart from each test's own")
    args = parser.parse_args()
    global RTL_OVERRIDE
    RTL_OVERRIDE = args.rtl.resolve() if args.rtl else None
    args.work = args.work.resolve()

    tests = read_tests(args.lists.split(",") if args.lists else TEST_LISTS)
    if args.test:
        wanted = args.test.split(",")
        missing = [name for name in wanted if name not in {test.name for test in tests}]
        if missing:
            print("FAIL " + " ".join(missing) + " (no such test)")
            print(f"0 passed, {len(missing)} failed")
            return 1
        tests = [test for test in tests if test.name in wanted]
    if args.list:
        for test in tests:
            print(test.name, test.top, test.file_list.relative_to(ROOT))
        return 0
    known = read_known_failures()
    if args.build_cache:
        # Start the top-level tests first, because their build of the whole design is the longest
        tests.sort(key=lambda test: not test.folder.is_relative_to(ROOT / "dv" / "top"))
    else:
        # Start the longest tests first, by their own time limits, so none starts last
        tests.sort(key=lambda test: -test.timeout if test.timed else 0)

    # Results of this run, one line a test; coverage reads the top-level tests' results
    # from here, so a run that stops early leaves no file
    args.work.mkdir(parents=True, exist_ok=True)
    results_path = args.work / "results.txt"
    results_path.unlink(missing_ok=True)
    results = []

    # Run tests in parallel and report each as it ends
    print(f"running {len(tests)} tests with {args.sim}, seed {args.seed}, {args.jobs} at a time",
          flush=True)
    passed = failed = expected = unexpected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_test, test, args): test for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            try:
                reason, elapsed = future.result()
            except Exception as error:  # a runner fault counts against the test
                reason, elapsed = f"runner error: {error}", 0.0
            if test.name in known:
                if reason:
                    expected += 1
                    line = f"XFAIL {test.name} ({known[test.name]})"
                else:
                    unexpected += 1
                    line = f"XPASS {test.name} ({elapsed:.1f} s)"
            elif reason:
                failed += 1
                line = f"FAIL {test.name} ({reason})"
            else:
                passed += 1
                line = f"PASS {test.name} ({elapsed:.1f} s)"
            print(line, flush=True)
            results.append(line)
    if expected or unexpected:
        print(f"{expected + unexpected} known failures ({expected} XFAIL, {unexpected} XPASS)")
    print(f"{passed} passed, {failed} failed")
    results_path.write_text("\n".join(results) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
