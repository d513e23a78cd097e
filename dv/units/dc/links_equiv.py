#!/usr/bin/env python3
"""Prove the wiring of nh_dc in the working tree equal to that of an earlier revision."""

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SCRATCH = ROOT / "build" / "links_equiv"

# The decoder's sub-units are black boxes, so only nh_dc's own nets and the
# check-node group's node wiring are compared. The check node itself stands
# in for the group because the group's port order may differ between the
# revisions.
NB_MAX = 64
SLICES = ["nh_dc_col", "nh_dc_cnode"]
UNITS = ["nh_dc_ctl", "nh_dc_msg", "nh_dc_load", "nh_dc_unload"]


def side(tree, zmax, name):
    """Yosys commands that leave nh_dc of one tree as a combinational module of the given name.

    expose -evert turns every black box into ports named after its instance
    and port, its inputs to outputs and its outputs to inputs, so both sides
    get the same ports wherever their instance names agree.
    """
    boxes = " ".join(f"--blackboxed-module {module}" for module in SLICES + UNITS)
    return [
        f"read_slang -G ZMAX={zmax} --top nh_dc {boxes} -F {tree / 'rtl' / 'nh_top.f'}",
        "hierarchy -top nh_dc",
        "proc",
        "opt_clean",
        # 64 column slices, ZMAX check nodes and one of each control unit
        f"select -assert-count {NB_MAX + zmax + len(UNITS)} t:nh_dc_*",
        "expose -evert t:nh_dc_*",
        "select -assert-none t:nh_dc_*",
        "select -assert-none t:$dff t:$adff t:$*latch* t:$mem*",
        "opt_clean",
        f"rename nh_dc {name}",
        f"write_rtlil {name}.il",
        "design -reset",
    ]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--gold", required=True, help="git revision whose nh_dc is the reference")
    parser.add_argument("--gate", type=Path, default=ROOT, help="tree whose nh_dc is compared, the working tree by default")
    parser.add_argument("--zmax", type=int, default=16)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds for the proof")
    args = parser.parse_args()

    folder = SCRATCH / f"z{args.zmax}"
    shutil.rmtree(folder, ignore_errors=True)
    gold = folder / "gold_tree"
    gold.mkdir(parents=True)
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", args.gold, "rtl"], capture_output=True)
    if archive.returncode:
        print(f"FAIL: no revision {args.gold}: {archive.stderr.decode().strip()}")
        return 1
    subprocess.run(["tar", "-x", "-C", str(gold)], input=archive.stdout, check=True)

    lines = side(gold, args.zmax, "gold") + side(args.gate.resolve(), args.zmax, "gate")
    lines += [
        "read_rtlil gold.il",
        "read_rtlil gate.il",
        "miter -equiv -flatten -make_assert gold gate miter",
        "hierarchy -top miter",
        "write_rtlil miter.il",
    ]
    (folder / "miter.ys").write_text("\n".join(lines) + "\n")
    env = dict(os.environ, TMPDIR="/tmp")
    with open(folder / "miter.log", "w") as log:
        built = subprocess.run(["yosys", "-q", "-s", "miter.ys"], stdout=log, stderr=subprocess.STDOUT, cwd=folder,
                               env=env)
    if built.returncode:
        print(f"FAIL: the miter did not build, see {folder / 'miter.log'}")
        return 1

    # Both sides are combinational, so one step of induction decides it.
    (folder / "links.sby").write_text(f"""[options]
mode prove
depth 1
timeout {args.timeout}

[engines]
smtbmc yices

[script]
read_rtlil miter.il
prep -top miter

[files]
miter.il
""")
    with open(folder / "sby.log", "w") as log:
        subprocess.run(["sby", "-f", "links.sby"], stdout=log, stderr=subprocess.STDOUT, cwd=folder, env=env)
    status = folder / "links" / "status"
    verdict = status.read_text().split()[0] if status.exists() and status.read_text().split() else "no status"
    if verdict != "PASS":
        print(f"FAIL: nh_dc wiring at ZMAX={args.zmax} against {args.gold}: {verdict}, see {folder / 'sby.log'}")
        return 1
    print(f"PASS: nh_dc wiring at ZMAX={args.zmax} equals {args.gold}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
