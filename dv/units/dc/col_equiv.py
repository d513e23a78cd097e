#!/usr/bin/env python3
"""Prove the column slice equivalent to its version at a git revision, from reset, on every output."""

import argparse
import importlib.util
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SCRATCH = ROOT / "build" / "col_equiv"
TOP = "nh_dc_col"

# The storage of the old slice is read at a variable slot and that of the new
# one at constant slots only, so Yosys would merge the new slice's four words
# into one wide word. Widening is turned off on both sides, which leaves the
# words under the same names and lets the miter pair them.
MEMORY = "memory -nomap"
MEMORY_NO_WIDEN = "memory -nomap -nowiden"

# A register output can also carry the name of a net inside the rotator, and
# the two rotators differ. Names from inside the instances are hidden before
# the registers are cut, so each cut takes the slice's own name.
CUT = "expose -evert-dff t:$dff"
HIDE_INNER = "rename -hide w:*.*"


def load_equiv():
    """The mutant equivalence script, for its netlist, wrapper and sby helpers."""
    spec = importlib.util.spec_from_file_location("mutant_equiv", ROOT / "dv" / "mutants" / "equiv" / "equiv.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def side(equiv, tree, zmax, name):
    lines = equiv.side_script(tree, TOP, zmax, name, True)
    for step in (MEMORY, CUT):
        if step not in lines:
            raise RuntimeError(f"the netlist script has no '{step}' step")
    lines = [MEMORY_NO_WIDEN if line == MEMORY else line for line in lines]
    at = lines.index(CUT)
    return lines[:at] + [HIDE_INNER] + lines[at:]


def export_revision(revision, folder):
    """The rtl folder of a revision, unpacked under folder; returns an error text or None."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", revision, "rtl"], capture_output=True)
    if archive.returncode:
        return archive.stderr.decode().strip() or f"git archive {revision} failed"
    unpack = subprocess.run(["tar", "-x", "-C", str(folder)], input=archive.stdout, capture_output=True)
    return unpack.stderr.decode().strip() if unpack.returncode else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rev", required=True, help="revision whose slice is the reference")
    parser.add_argument("--gate", type=Path, default=ROOT, help="tree whose rtl folder holds the slice to prove")
    parser.add_argument("--zmax", type=int, default=16)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per sby run")
    args = parser.parse_args()

    equiv = load_equiv()
    started = time.time()
    folder = SCRATCH / f"z{args.zmax}"
    problem = export_revision(args.rev, folder / "gold")
    if problem:
        print(f"error: {problem}")
        return 1

    proof = folder / "miter"
    if proof.exists():
        shutil.rmtree(proof)
    proof.mkdir(parents=True)
    try:
        lines = side(equiv, folder / "gold", args.zmax, "gold") + ["design -stash gold"]
        lines += side(equiv, args.gate.resolve(), args.zmax, "gate")
    except RuntimeError as exc:
        print(f"error: {exc}")
        return 1
    lines += ["design -copy-from gold -as gold gold",
              "miter -equiv -flatten -make_outputs -make_assert gold gate miter"]
    ports = equiv.run_yosys(lines, proof, "miter")
    setting = f"{TOP} at ZMAX={args.zmax} against {args.rev}, {equiv.ENGINE}"
    if ports is None:
        print(f"error: {setting}: the miter did not build, see {proof / 'yosys.log'}")
        return 1

    (proof / "top.v").write_text(equiv.wrapper("miter", ports, "in_", [], []))
    verdict = equiv.run_sby(proof, args.timeout)
    seconds = time.time() - started
    if verdict == "PASS":
        print(f"proved: {setting}, {seconds:.0f} s")
        return 0
    trace = proof / "proof" / "engine_0" / "trace.vcd"
    if verdict == "FAIL":
        found = equiv.first_difference(trace, ports) if trace.exists() else None
        if found:
            step, name, gold, gate, length = found
            print(f"not equivalent: {setting}: {name} differs in cycle {step} with reset in cycle 0 "
                  f"(reference {gold}, new {gate}), trace of {length} cycles in {trace}")
        else:
            print(f"not equivalent: {setting}: no differing output found in the trace {trace}")
        return 1
    print(f"undecided: {setting}: sby gave {verdict}, see {proof / 'proof.log'}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
