#!/usr/bin/env python3
"""Top-level tests in Verilator and the reset check in Icarus on nh_top built
from the netlists of its modules and the RTL above them."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

import run

CELLS = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "verilog" / "stdcell"
COMBINATIONAL = ("AO", "OA", "INVBUF", "SIMPLE")
GL = run.DV / "gl"
RESET_TB = "nh_gl_reset_tb"
RESET_LIMIT = 3600
RESET_RESULT = re.compile(r"^reset check: (\d+) unknown control outputs .*, (pass|fail)$", re.M)
VERILATOR_QUIET = ["-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD", "-Wno-UNUSEDSIGNAL", "-Wno-PINCONNECTEMPTY",
                   "-Wno-DECLFILENAME", "-Wno-MULTITOP", "-Wno-UNDRIVEN"]


def cell_models(sequential):
    files = [next(CELLS.glob(f"asap7sc7p5t_{group}_RVT_TT_*.v")) for group in COMBINATIONAL]
    if sequential:
        files.append(next(CELLS.glob("asap7sc7p5t_SEQ_RVT_TT_*.v")))
    return files


def prepare(netlists, work, zmax):
    """Copies each netlist with its inner modules renamed after its top, so
    that two units' copies of one module cannot meet, and with the parameters
    taken off black-box instances, whose netlists have none. Returns the
    copies and the netlist tops."""
    tops = {path.parents[1].name.rsplit("_z", 1)[0]: path for path in netlists}
    copies = []
    for top, path in tops.items():
        text = path.read_text()
        text = re.sub(r"\n(\s+)(\S+) #\((\n\s+\.[^\n]*)+\n\s+\)", r"\n\1\2", text)
        # The RTL above sets ZMAX on the module, which Icarus refuses for a
        # module without the parameter
        text, count = re.subn(rf"^(module {top}\(.*?\);\n)", rf"\1  parameter ZMAX = {zmax};\n", text,
                              count=1, flags=re.M | re.S)
        if not count:
            raise SystemExit(f"error: no module {top} in {path}")
        # A black box is written as an empty module, which the other
        # netlist's copy replaces
        text = re.sub(r"\(\* blackbox \*\)\s*module (\S+)\(.*?endmodule\n", "", text, flags=re.S)
        inner = {name for name in re.findall(r"^module (\S+?)\s*\(", text, flags=re.M)} - {top}
        missing = [name for name in inner if name in tops]
        if missing:
            raise SystemExit(f"error: {path} defines {', '.join(missing)}, which has its own netlist")

        def rename(line):
            word = line.split(None, 2)
            if len(word) > 1 and word[0] == "module" and word[1].split("(")[0] in inner:
                name = word[1].split("(")[0]
                return line.replace(name, renamed(top, name), 1)
            if word and word[0] in inner:
                return line.replace(word[0], renamed(top, word[0]), 1)
            return line

        copy = work / "netlists" / f"{top}.v"
        copy.parent.mkdir(parents=True, exist_ok=True)
        copy.write_text("\n".join(rename(line) for line in text.split("\n")))
        copies.append(copy)
    return copies, set(tops)


def renamed(top, name):
    escaped = name.startswith("\\")
    return ("\\" if escaped else "") + f"{top}__{name.lstrip(chr(92))}"


def sources(copies, tops):
    """The RTL of nh_top without its checkers, with each netlist in place of
    its module's file."""
    rtl, incdirs = run.expand(run.RTL / "nh_top.f", [], [run.RTL / "include"])
    kept = [path for path in rtl if Path(path).stem not in tops]
    return kept + copies, incdirs


def verilator_tests(names, args, files, incdirs):
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{max(args.seed, 1)}"]
    ctx = run.Context(args.jobs)
    extra = [str(path) for path in cell_models(False)] + [str(GL / "nh_asap7_seq.v")] + VERILATOR_QUIET
    options = argparse.Namespace(zmax=args.zmax, seed=args.seed, onus=32, noisy=4, bursts=0)
    return run.run_top(names, options, plusargs, ctx, build_dir=args.work / "sim",
                       model=(files, incdirs, extra), memory=8.0)


def reset_check(args, files, incdirs):
    model = args.work / "reset" / RESET_TB
    model.parent.mkdir(parents=True, exist_ok=True)
    compile_cmd = ["iverilog", "-g2012", "-o", str(model), "-s", RESET_TB, f"-P{RESET_TB}.ZMAX={args.zmax}"]
    compile_cmd += [f"-I{folder}" for folder in incdirs]
    compile_cmd += [str(GL / f"{RESET_TB}.v")] + [str(path) for path in files + cell_models(True)]
    log = model.parent / "reset.log"
    start = time.time()
    with open(log, "w") as out:
        built = subprocess.run(compile_cmd, stdout=out, stderr=subprocess.STDOUT)
        took = time.time() - start
        if built.returncode:
            return False, f"Icarus build failed, see {log}", took
        try:
            subprocess.run(["vvp", "-n", str(model)], stdout=out, stderr=subprocess.STDOUT, timeout=RESET_LIMIT)
        except subprocess.TimeoutExpired:
            return False, f"past {RESET_LIMIT} s, see {log}", time.time() - start
    found = RESET_RESULT.search(log.read_text(errors="replace"))
    if not found:
        return False, f"no result line, see {log}", time.time() - start
    return found.group(2) == "pass", f"{found.group(1)} unknown control outputs, see {log}", time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlists", nargs="+", type=Path, help="1_2_yosys.v of each module, named DESIGN_zZMAX")
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--zmax", type=int, required=True)
    parser.add_argument("--tests", default="test_burst_mix")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--gates", default="", help="modules whose netlists the Verilator model takes, all if empty")
    parser.add_argument("--skip-reset", action="store_true", help="Verilator tests only")
    args = parser.parse_args()

    if not CELLS.is_dir():
        print(f"error: no ASAP7 cell models in {CELLS}; FLOW_HOME must point at the OpenROAD flow")
        return 1
    missing = [str(path) for path in args.netlists if not path.is_file()]
    if missing:
        print(f"error: netlists missing: {', '.join(missing)}")
        return 1
    copies, tops = prepare(args.netlists, args.work, args.zmax)
    gates = set(args.gates.split()) or tops
    unknown = gates - tops
    if unknown:
        print(f"error: no netlist given for {', '.join(sorted(unknown))}")
        return 1

    outcome = []
    names = [name for name in re.split(r"[,\s]+", args.tests) if name]
    if names:
        files, incdirs = sources([copy for copy in copies if copy.stem in gates], gates)
        print(f"Verilator at gate level: {', '.join(sorted(gates))}")
        outcome += verilator_tests(names, args, files, incdirs)
    if not args.skip_reset:
        files, incdirs = sources(copies, tops)
        print(f"Icarus at gate level: {', '.join(sorted(tops))}")
        ok, message, took = reset_check(args, files, incdirs)
        print(f"reset check in Icarus: {took:.0f} s")
        outcome.append(("reset_from_x", ok, message))

    for name, ok, message in outcome:
        print(f"{'PASS' if ok else 'FAIL'} {name}{'' if ok else ': ' + message}")
    return 0 if all(ok for _, ok, _ in outcome) else 1


if __name__ == "__main__":
    sys.exit(main())
