#!/usr/bin/env python3
"""Plant each fault of faults.py in its own copy of the RTL and check that a bound checker catches it."""

import argparse
import os
import re
import shutil
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(ROOT / "dv"), str(ROOT / "dv" / "units" / "dc"), str(ROOT / "dv" / "units" / "sc"),
                str(Path(__file__).resolve().parent)]

import run  # noqa: E402
import run_dc  # noqa: E402
import run_sc  # noqa: E402
from faults import FAULTS  # noqa: E402

SCRATCH = ROOT / "build" / "checker_faults"
DC_ZMAX = 16
SEED = 1
PLUSARGS = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]

# Verilator names the failing property by its label in the hierarchy, for
# example "Assertion failed in nh_sc.u_sc_sva.floor_continues".
FIRED = re.compile(r"%Error: .*Assertion failed in \S*?\.(u_(?:dc|sc)_sva)\.(\w+)")

# The unfaulted copy runs every test that a fault names, and must pass them,
# or a failure under a fault would mean nothing.
CONTROL = "control"


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", default="", help="fault names, space separated, empty for all")
    parser.add_argument("--jobs", type=int, default=3, help="simulator processes at a time and compile jobs")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per simulator process")
    return parser.parse_args()


def plant(fault, folder):
    """A copy of rtl/ under folder with the fault applied; False when its text is not found exactly once."""
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    if fault is None:
        return True
    target = folder / "rtl" / fault.file
    text = target.read_text()
    for old, new in [(fault.old, fault.new)] + ([fault.also] if fault.also else []):
        if text.count(old) != 1:
            return False
        text = text.replace(old, new)
    target.write_text(text)
    return True


def simulate(unit, folder, tests, ctx):
    """Build the unit from the copy and run the tests; returns {test: (passed, message, log)} or an error."""
    build_dir = folder / "sim"
    if unit == "dc":
        ok, message = run_dc.run(folder, SEED, tests=list(tests), plusargs=PLUSARGS, zmax=DC_ZMAX,
                                 build_dir=build_dir, ctx=ctx)
    else:
        ok, message = run_sc.run(folder, SEED, tests=list(tests), plusargs=PLUSARGS, ctx=ctx, build_dir=build_dir)
    if not ok and message.startswith(("build of", "no ")):
        return message
    # The model is removed once its tests have run, because every copy takes
    # about 160 MB at the decoder's size.
    for path in build_dir.iterdir():
        if path.is_file() and path.suffix != ".log":
            path.unlink()

    found = {}
    for test in tests:
        log = build_dir / f"run_seed{SEED}" / test / "sim.log"
        text = log.read_text(errors="replace") if log.exists() else ""
        failed = f"{test}:" in message
        found[test] = (not failed, message if failed else "", text)
    return found


def judge(found):
    """Outcome of one fault from its test logs: (outcome, assertion labels that fired, note)."""
    labels, notes = [], []
    for test, (passed, message, text) in found.items():
        if passed:
            continue
        fired = [match.group(2) for match in FIRED.finditer(text)]
        if fired:
            labels += [label for label in fired if label not in labels]
        elif "time-out" in message:
            notes.append(f"{test} stopped by the wall-clock limit")
        elif not text:
            notes.append(f"{test} left no log")
        elif "ended abnormally" in message or "no result" in message:
            notes.append(f"{test} ended without a result and without an assertion")
        else:
            notes.append(f"{test} failed on the scoreboard")
    if labels:
        return "assertion", labels, notes
    if any("scoreboard" in note for note in notes):
        return "scoreboard only", labels, notes
    if notes:
        return "not decided", labels, notes
    return "missed", labels, notes


def main():
    args = parse_args()
    names = args.only.split()
    faults = [fault for fault in FAULTS if not names or fault.name in names]
    if names and len(faults) != len(names):
        print(f"error: unknown fault in {args.only}", file=sys.stderr)
        return 1
    ctx = run.Context(args.jobs, build_jobs=args.jobs, timeout=args.timeout)
    start = time.time()

    # control runs, one per unit, on every test the chosen faults name
    controls_ok = True
    for unit in sorted({fault.unit for fault in faults}):
        tests = sorted({test for fault in faults if fault.unit == unit for test in fault.tests})
        folder = SCRATCH / f"{CONTROL}_{unit}"
        plant(None, folder)
        found = simulate(unit, folder, tests, ctx)
        if isinstance(found, str):
            print(f"CONTROL {unit}: {found}")
            controls_ok = False
            continue
        bad = [test for test, (passed, _, _) in found.items() if not passed]
        print(f"CONTROL {unit}: {'pass' if not bad else 'FAIL in ' + ', '.join(bad)} ({', '.join(tests)})",
              flush=True)
        controls_ok = controls_ok and not bad

    rows = []
    for fault in faults:
        began = time.time()
        folder = SCRATCH / fault.name
        if not plant(fault, folder):
            rows.append((fault, "no line", [], [f"old text not found once in {fault.file}"], 0.0))
            continue
        found = simulate(fault.unit, folder, fault.tests, ctx)
        if isinstance(found, str):
            rows.append((fault, "build failed", [], [found], time.time() - began))
            continue
        outcome, labels, notes = judge(found)
        rows.append((fault, outcome, labels, notes, time.time() - began))
        print(f"{fault.name}: {outcome} {' '.join(labels)} ({time.time() - began:.0f} s)", flush=True)

    print()
    print(f"{'fault':<30} {'target property':<32} {'outcome':<16} {'target fired':<12} assertions that fired")
    caught = 0
    unlisted = []
    for fault, outcome, labels, notes, seconds in rows:
        hit = "yes" if fault.target in labels else "no"
        caught += outcome == "assertion"
        print(f"{fault.name:<30} {fault.target:<32} {outcome:<16} {hit:<12} {' '.join(labels) or '-'}")
        for note in notes:
            print(f"    {note}")
        if fault.known and outcome == "missed":
            print(f"    known miss: {fault.known}")
        elif outcome != "assertion":
            unlisted.append(fault.name)
    gaps = sum(1 for row in rows if row[1] == "scoreboard only")
    missed = sum(1 for row in rows if row[1] == "missed")
    other = len(rows) - caught - gaps - missed
    print(f"{caught} of {len(rows)} caught by an assertion, {gaps} by the scoreboard only, {missed} missed, "
          f"{other} not decided or not built; controls {'pass' if controls_ok else 'FAIL'}; "
          f"{time.time() - start:.0f} s")
    if unlisted:
        print(f"not caught and not a listed miss: {' '.join(unlisted)}")
    return 0 if controls_ok and not unlisted else 1


if __name__ == "__main__":
    sys.exit(main())
