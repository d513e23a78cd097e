#!/usr/bin/env python3
"""Run the tasks of nh_proofs.sby, or the deliberate faults that each must catch."""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
FORMAL = ROOT / "formal"
BUILD = ROOT / "build" / "formal"
SBY = "nh_proofs.sby"

# Sizes are cut through the shared constants, so every module of a proof sees
# the same small table, pool or slot count.
SMALL_REORDER = {
    "BT_DEPTH": 4, "TAG_W": 2, "RO_DESC": 4, "DESC_W": 2, "RO_PAGES": 4, "PAGE_W": 2, "PCNT_W": 3,
    "CWPAGE_W": 1, "IDX_W": 3, "ONU_W": 1, "BURST_W": 2, "ING_SLOTS": 2, "ISLOT_W": 1,
}
SIZES = {
    "small_bursts": {"BT_DEPTH": 16, "TAG_W": 4},
    "small_reorder": SMALL_REORDER,
    # two descriptors, so the progress bound is short enough for the depth
    "small_progress": {**SMALL_REORDER, "BT_DEPTH": 2, "TAG_W": 1, "RO_DESC": 2, "DESC_W": 1, "RO_PAGES": 2,
                       "PAGE_W": 1, "IDX_W": 2, "BURST_W": 1},
    # eight block columns, so the column masks stay small
    "small_decoder": {"BT_DEPTH": 4, "TAG_W": 2, "NB_MAX": 8, "COL_W": 3},
    # four tags and four ONUs, so that every decoder slot can hold its own
    "small_scheduler": {"BT_DEPTH": 4, "TAG_W": 2, "ONU_W": 2},
    # four ONUs, two to a counter row
    "small_onus": {"ONU_W": 2},
}


def prepare(tree, fault=None):
    """Copies of rtl/ and formal/ under tree, the sized constants beside them, and the fault planted."""
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    shutil.copytree(FORMAL, tree / "formal", ignore=shutil.ignore_patterns("*.py", "*.csv", "__pycache__"))
    (tree / "defs").mkdir()
    for name, values in SIZES.items():
        text = (ROOT / "rtl" / "include" / "nh_defs.vh").read_text()
        for constant, value in values.items():
            text, count = re.subn(rf"^localparam {constant} = [^;]+;", f"localparam {constant} = {value};", text,
                                  flags=re.M)
            if count != 1:
                raise SystemExit(f"error: {constant} is not a constant of nh_defs.vh")
        (tree / "defs" / f"{name}.vh").write_text(text)
    if fault:
        target = tree / "rtl" / fault["file"]
        text = target.read_text()
        if text.count(fault["old"]) != 1:
            return False
        target.write_text(text.replace(fault["old"], fault["new"]))
    return True


def sby(tree, task):
    """Run one task; returns sby's status word and its summary lines."""
    # Each task gets its own folder and with it its own status database. The
    # default shares one database between the tasks of a file, and a task
    # started with -f deletes it under a task that runs beside it.
    work = tree / "formal" / f"{Path(SBY).stem}_{task}"
    with open(tree / "formal" / f"{task}.log", "w") as log:
        subprocess.run(["sby", "-f", "-d", work.name, SBY, task], cwd=tree / "formal", stdout=log,
                       stderr=subprocess.STDOUT)
    status = (work / "status").read_text().split() if (work / "status").exists() else []
    lines = (work / "logfile.txt").read_text().splitlines() if (work / "logfile.txt").exists() else []
    summary = [line.split("summary: ", 1)[1] for line in lines if "summary: " in line]
    return (status[0] if status else "ERROR"), summary


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="", help="names of the tasks to run, space separated")
    parser.add_argument("--faults", action="store_true", help="run the deliberate faults instead")
    args = parser.parse_args()
    if shutil.which("sby") is None:
        print("error: sby is not on PATH", file=sys.stderr)
        return 1
    tasks = subprocess.run(["sby", "--dumptasks", SBY], cwd=FORMAL, capture_output=True, text=True).stdout.split()
    names = args.only.split() or tasks
    if not tasks or set(names) - set(tasks):
        print(f"error: tasks of {SBY} are {' '.join(tasks)}", file=sys.stderr)
        return 1

    if args.faults:
        with open(FORMAL / "faults.csv", newline="") as handle:
            faults = list(csv.DictReader(handle))
        if {row["proof"] for row in faults} - set(tasks):
            print(f"error: a fault names a proof that is not a task of {SBY}", file=sys.stderr)
            return 1
        faults = [row for row in faults if row["proof"] in names]
        runs = [(BUILD / "faults" / f"{row['proof']}_{number}", row["proof"], row) for number, row in
                enumerate(faults)]
    else:
        runs = [(BUILD, task, None) for task in names]
        prepare(BUILD)

    def one(run):
        tree, task, fault = run
        if fault and not prepare(tree, fault):
            return "NOLINE", []
        return sby(tree, task)

    ok = True
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for (tree, task, fault), (status, summary) in zip(runs, pool.map(one, runs)):
            elapsed = next((line.split()[-1].strip("()") for line in summary if "Elapsed clock" in line), "-")
            if fault:
                good = status == "FAIL"
                print(f"{task:<12} {fault['file']:<24} {'caught' if good else 'MISSED ' + status:<16} {elapsed:>5} s  "
                      f"{fault['new'].strip()}", flush=True)
            else:
                good = status == "PASS"
                print(f"{task:<12} {status:<8} {elapsed:>5} s", flush=True)
            for line in summary:
                if not good or "failed" in line or "returned" in line:
                    print(f"    {line}")
            ok = ok and good
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
