#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.csv to its own copy of the tree and run its test there."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
SCRATCH = ROOT / "build" / "mutants"
VENV = ROOT / "build" / "venv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
UNIT_TARGETS = {"co_unit": "test-co", "dc_unit": "test-dc"}
FLAG_VARIABLES = ("CFLAGS", "CXXFLAGS", "OPT", "OPT_FAST", "OPT_SLOW", "OPT_GLOBAL", "VERILATOR_CFLAGS")

BUILD_FAILED = re.compile(r"build of nh_\w+.*failed|: build failed")
BUILD_LOG_ERROR = re.compile(r"^%Error|: error:|^make(\[\d+\])?: \*\*\* ")

active = set()
active_lock = threading.Lock()
stopping = threading.Event()


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="comma-separated units, empty for all")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids, empty for all")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per test run")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the run of each test on the unmutated tree")
    return parser.parse_args()


def words(text):
    return [word for word in re.split(r"[,\s]+", text) if word]


def read_table(path):
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    if rows and list(rows[0].keys()) != COLUMNS:
        raise ValueError(f"columns of {path.name} are {list(rows[0].keys())}, expected {COLUMNS}")
    ids = [row["id"] for row in rows]
    repeated = sorted({name for name in ids if ids.count(name) > 1})
    if repeated:
        raise ValueError(f"ids appear more than once: {', '.join(repeated)}")
    return rows


def select(rows, units, ids):
    problems = []
    for unit in units:
        if not any(row["unit"] == unit for row in rows):
            problems.append(f"no rows for unit {unit}")
    for name in ids:
        if not any(row["id"] == name for row in rows):
            problems.append(f"no row {name}")
    chosen = [row for row in rows
              if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not chosen and not problems:
        problems.append("no rows selected")
    return chosen, problems


# copies
def tree_files():
    listing = subprocess.run(["git", "-C", str(ROOT), "ls-files", "-co", "--exclude-standard", "-z"],
                             capture_output=True, check=True).stdout.decode()
    scratch = SCRATCH.relative_to(ROOT).as_posix() + "/"
    return [name for name in listing.split("\0") if name and not name.startswith(scratch)]


def make_copy(files, folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in files:
        source = ROOT / name
        target = folder / name
        if not source.exists() and not source.is_symlink():
            continue
        target.parent.mkdir(parents=True, exist_ok=True)
        if source.is_symlink():
            os.symlink(os.readlink(source), target)
        else:
            shutil.copy2(source, target)


def apply_mutant(folder, row):
    """Plant the row's fault in the copy; returns why it could not be planted, or None."""
    path = (folder / row["file"]).resolve()
    if folder.resolve() not in path.parents or not path.is_file():
        return f"{row['file']} is not in the tree"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not 1 <= number <= len(lines):
        return f"{row['file']} has {len(lines)} lines"
    line = lines[number - 1]
    if line.strip() != row["old"]:
        return f"line {number} reads {line.strip()!r}"
    indent = line[:len(line) - len(line.lstrip())]
    ending = line[len(line.rstrip("\r\n")):]
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return None


# test commands
def environment():
    # Drop -march=native from any inherited flags, because the models must run on every CI host.
    env = dict(os.environ)
    for name in FLAG_VARIABLES:
        if name in env:
            env[name] = " ".join(flag for flag in env[name].split() if flag != "-march=native")
    return env


def test_command(folder, test):
    """The command that runs a test in the copy, or (None, reason)."""
    if test.startswith("test_"):
        return ["make", "test", f"TESTS={test}", f"VENV={VENV}"], ""
    if test not in UNIT_TARGETS:
        return None, f"unknown test {test}"
    target = UNIT_TARGETS[test]
    probe = subprocess.run(["make", "-n", target, f"VENV={VENV}"], cwd=folder, capture_output=True,
                           text=True, env=environment())
    if probe.returncode == 0:
        return ["make", target, f"VENV={VENV}"], ""
    if "No rule to make target" in probe.stderr:
        return None, f"the Makefile has no target {target}"
    return None, f"make -n {target} failed: {probe.stderr.strip().splitlines()[-1:]}"


def stop(process):
    for sig in (signal.SIGTERM, signal.SIGKILL):
        try:
            os.killpg(process.pid, sig)
        except ProcessLookupError:
            return
        try:
            process.wait(timeout=10)
            return
        except subprocess.TimeoutExpired:
            pass


def run_logged(command, folder, log, timeout):
    """Run a command in its own process group; returns its exit code, or None on time-out."""
    log.write(f"$ {' '.join(command)}\n")
    log.flush()
    with active_lock:
        if stopping.is_set():
            return None
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=environment(), start_new_session=True)
        active.add(process)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        stop(process)
        return None
    finally:
        with active_lock:
            active.discard(process)


# results
def test_cases(folder):
    """(name, passed, message) of every cocotb test case that ran in the copy."""
    cases = []
    for xml in sorted((folder / "build").rglob("*.xml")):
        try:
            root = ElementTree.parse(xml).getroot()
        except ElementTree.ParseError:
            continue
        for case in root.iter("testcase"):
            bad = case.find("failure")
            if bad is None:
                bad = case.find("error")
            message = "" if bad is None else (bad.get("message") or bad.text or "failed")
            cases.append((case.get("name"), bad is None, " ".join(message.split())))
    return cases


def build_errors(folder, output):
    """Compiler errors in the copy's build logs, then the test runner's own build failures."""
    errors = []
    for log in sorted((folder / "build").rglob("build.log")):
        errors += [line for line in log.read_text(errors="replace").splitlines() if BUILD_LOG_ERROR.search(line)]
    return errors + [line for line in output.splitlines() if BUILD_FAILED.search(line)]


def compiled(folder, path):
    """Whether a Verilator build in the copy read the given source file."""
    wanted = os.path.realpath(path)
    for depend in (folder / "build").rglob("*__ver.d"):
        if wanted in (os.path.realpath(word) for word in depend.read_text().split()):
            return True
    return False


def judge(folder, row, code, output):
    """Outcome and detail of one finished test run."""
    if code is None:
        return "time-out", ""
    errors = build_errors(folder, output)
    if errors:
        return "build error", errors[0]
    cases = test_cases(folder)
    if not cases:
        return "no result", f"exit {code} without a test result"
    if row is not None and not compiled(folder, folder / row["file"]):
        return "not compiled", f"no build read {row['file']}"
    failing = [f"{name}: {message}" for name, passed, message in cases if not passed]
    if failing and code:
        return "killed", failing[0]
    if failing:
        return "known issue", f"exit 0 although {failing[0]}"
    if code:
        return "error", f"exit {code} with every test case passing"
    return "survived", ""


def run_one(files, name, row, test, timeout):
    """Copy the tree, plant the row's fault (no row for a baseline) and run the test."""
    start = time.time()
    folder = SCRATCH / name
    make_copy(files, folder)
    with open(folder / "mutant.log", "w") as log:
        if row is not None:
            log.write(f"mutant {row['id']} ({row['unit']}, {row['kind']}): {row['file']}:{row['line']}\n"
                      f"  old: {row['old']}\n  new: {row['new']}\n")
            problem = apply_mutant(folder, row)
            if problem:
                log.write(f"line gone: {problem}\n")
                return "line gone", problem, time.time() - start
        else:
            log.write(f"baseline of {test} on the unmutated tree\n")
        command, reason = test_command(folder, test)
        if command is None:
            log.write(f"not run: {reason}\n")
            return "not run: no test", reason, time.time() - start
        code = run_logged(command, folder, log, timeout)
        if stopping.is_set():
            log.write("\noutcome: interrupted\n")
            return "interrupted", "", time.time() - start
    output = (folder / "mutant.log").read_text(errors="replace")
    outcome, detail = judge(folder, row, code, output)
    seconds = time.time() - start
    with open(folder / "mutant.log", "a") as log:
        if outcome == "build error":
            log.write("\nbuild errors:\n" + "\n".join(build_errors(folder, output)[:20]) + "\n")
        log.write(f"\noutcome: {outcome}{': ' + detail if detail else ''} ({seconds:.0f} s)\n")
    return outcome, detail, seconds


# report
def shorten(text, width=70):
    return text if len(text) <= width else text[:width - 3] + "..."


def print_table(header, lines):
    widths = [max(len(str(line[column])) for line in [header] + lines) for column in range(len(header) - 1)]
    for line in [header] + lines:
        cells = [str(cell).ljust(width) for cell, width in zip(line, widths)]
        print("  ".join(cells + [str(line[-1])]).rstrip())


def interrupt(number, frame):
    raise KeyboardInterrupt


def main():
    args = parse_args()
    signal.signal(signal.SIGINT, interrupt)
    signal.signal(signal.SIGTERM, interrupt)
    if not args.table.is_file():
        print(f"error: {args.table} does not exist")
        return 1
    try:
        rows, problems = select(read_table(args.table), words(args.units), words(args.ids))
    except (ValueError, KeyError) as exc:
        print(f"error: {exc}")
        return 1
    for problem in problems:
        print(f"error: {problem}")
    if problems:
        return 1
    if not (VENV / ".installed").exists():
        print("error: build/venv is not installed, run make venv first")
        return 1

    try:
        files = tree_files()
    except (OSError, subprocess.CalledProcessError) as exc:
        print(f"error: cannot list the tree's files: {exc}")
        return 1
    SCRATCH.mkdir(parents=True, exist_ok=True)
    tests = [] if args.no_baseline else sorted({row["test"] for row in rows})
    results = {}
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        pending = {}
        for test in tests:
            pending[pool.submit(run_one, files, f"baseline-{test}", None, test, args.timeout)] = ("baseline", test)
        for row in rows:
            pending[pool.submit(run_one, files, row["id"], row, row["test"], args.timeout)] = ("mutant", row["id"])
        try:
            for future in as_completed(pending):
                try:
                    results[pending[future]] = future.result()
                except (OSError, ValueError, subprocess.SubprocessError) as exc:
                    results[pending[future]] = ("error", f"runner failed: {exc}", 0.0)
                kind, name = pending[future]
                outcome, _, seconds = results[pending[future]]
                if kind == "baseline":
                    name, outcome = f"{name} unmutated", "passed" if outcome == "survived" else outcome
                print(f"{name}: {outcome} ({seconds:.0f} s)", flush=True)
        except KeyboardInterrupt:
            for future in pending:
                future.cancel()
            with active_lock:
                stopping.set()
                for process in list(active):
                    stop(process)
            raise

    # baselines
    baseline = {}
    if tests:
        print()
        lines = []
        for test in tests:
            outcome, detail, seconds = results[("baseline", test)]
            passed = outcome == "survived"
            baseline[test] = (passed, outcome, detail)
            lines.append((test, "passed" if passed else outcome, f"{seconds:.0f}", shorten(detail)))
        print("Unmutated tree")
        print_table(("test", "outcome", "seconds", "detail"), lines)

    # mutants
    print()
    print("Mutants (deliberate test bugs, each planted in its own copy under build/mutants)")
    lines = []
    killed = 0
    for row in rows:
        outcome, detail, seconds = results[("mutant", row["id"])]
        passed, base_outcome, _ = baseline.get(row["test"], (True, "", ""))
        if not passed and outcome not in ("line gone", "not run: no test"):
            outcome, detail = "not counted", f"{row['test']} gives {base_outcome} unmutated"
        killed += outcome == "killed"
        lines.append((row["id"], row["unit"], row["test"], outcome, f"{seconds:.0f}", shorten(detail)))
    print_table(("id", "unit", "test", "outcome", "seconds", "detail"), lines)
    if args.no_baseline:
        print("The tests were not run on the unmutated tree (--no-baseline).")
    print(f"{killed} passed, {len(rows) - killed} failed")
    return 0 if killed == len(rows) else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except KeyboardInterrupt:
        print("interrupted, the running tests were stopped")
        sys.exit(130)
