#!/usr/bin/env python3
"""Build nh_dc alone with Verilator (ZMAX=64 unless told otherwise) and run its unit tests."""

import argparse
import os
import subprocess
import sys
import time
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
TESTS = ["test_codes_and_sizes", "test_slot_reuse", "test_mixed_lifting_sizes", "test_abort",
         "test_reset_mid_traffic"]
BUILD_JOBS = 2
REPLICATED = ("nh_dc_col", "nh_dc_cnode", "nh_dc_cng")
UNIT_LISTS = ("nh_dc.f", "nh_ct.f")


def file_list(root):
    """Sources and include folders for nh_dc alone, taken from rtl/nh_top.f.

    We keep the shared files that nh_top.f names directly and follow only the
    unit lists of the decoder and of the code table, whose rotator the
    decoder instantiates. A relative entry is resolved against its list's
    folder, as Verilator's -F does.
    """
    sources, includes = [], []

    def read(listed):
        for line in listed.read_text().splitlines():
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("+incdir+"):
                folder = (listed.parent / line[len("+incdir+"):]).resolve()
                if folder not in includes:
                    includes.append(folder)
            elif line.startswith(("-F ", "-f ")):
                sub = (listed.parent / line[3:].strip()).resolve()
                if sub.name in UNIT_LISTS:
                    read(sub)
            elif not line.endswith("nh_top.v"):
                path = (listed.parent / line).resolve()
                if not path.exists():
                    raise FileNotFoundError(f"{line} named in {listed.name} does not exist")
                sources.append(path)

    read(root / "rtl" / "nh_top.f")
    if not any(src.name == "nh_dc.v" for src in sources):
        raise FileNotFoundError("rtl/nh_top.f does not lead to nh_dc.v")
    checker = root / "rtl" / "sva" / "nh_dc_sva.sv"
    if checker.exists():
        sources.append(checker)
    return sources, includes


def results(xml_path):
    out = []
    if not Path(xml_path).is_file():
        return out
    for case in ElementTree.parse(xml_path).getroot().iter("testcase"):
        bad = case.find("failure")
        if bad is None:
            bad = case.find("error")
        out.append((case.get("name"), bad is None, "" if bad is None else (bad.get("message") or "failed")))
    return out


def build(root, build_dir, zmax):
    """Verilate and compile nh_dc; returns an error text or None.

    We call Verilator ourselves rather than through the cocotb runner, because
    the runner marks every signal of the design public, which makes the model
    of the decoder array too large to compile in reasonable time. Only the
    ports of nh_dc are made visible here, and the replicated column slices and
    check-node groups stay separate classes so that each is compiled once.
    """
    import cocotb_tools.config as cocotb_config

    sources, includes = file_list(root)
    build_dir.mkdir(parents=True, exist_ok=True)
    visible = build_dir / "ports.vlt"
    config = ['`verilator_config', 'public_flat_rw -module "nh_dc" -var "*"']
    config += [f'no_inline -module "{src.stem}"' for src in sources if src.stem in REPLICATED]
    visible.write_text("\n".join(config) + "\n")
    libs = cocotb_config.libs_dir
    cmd = ["verilator", "-cc", "--exe", "-Mdir", str(build_dir), "--top-module", "nh_dc", "--vpi",
           "--prefix", "Vtop", "-o", "nh_dc",
           "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
           "-j", str(BUILD_JOBS), "--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal",
           "--timescale", "1ns/1ps", f"-GZMAX={zmax}"]
    waivers = root / "rtl" / "lint" / "nh_waivers.vlt"
    if waivers.exists():
        cmd.append(str(waivers))
    cmd += [f"+incdir+{inc}" for inc in includes]
    cmd += [str(visible), str(cocotb_config.share_dir / "lib" / "verilator" / "verilator.cpp")]
    cmd += [str(src) for src in sources]
    make = ["make", "-j", str(BUILD_JOBS), "-C", str(build_dir), "-f", "Vtop.mk", "VM_TRACE=0"]

    # up to date when the model is newer than every source and was built by this command
    model = build_dir / "nh_dc"
    stamp = build_dir / "command.txt"
    if model.exists() and stamp.exists() and stamp.read_text() == " ".join(cmd):
        inputs = sources + [f for folder in includes for f in folder.iterdir() if f.is_file()]
        if all(src.stat().st_mtime < model.stat().st_mtime for src in inputs):
            return None
    stamp.unlink(missing_ok=True)
    with open(build_dir / "build.log", "w") as log:
        for step in (cmd, make):
            if subprocess.run(step, stdout=log, stderr=subprocess.STDOUT, cwd=root).returncode:
                return f"{step[0]} failed, see {build_dir / 'build.log'}"
    stamp.write_text(" ".join(cmd))
    return None


def run(root, seed, tests=None, plusargs=(), zmax=64, build_dir=None):
    """Build and run; returns (passed, message) with one message per failing test."""
    from cocotb_tools.runner import get_runner

    root = Path(root)
    tests = list(tests or TESTS)
    build_dir = Path(build_dir or root / "build" / "model" / f"sim_dc_zmax{zmax}")
    start = time.time()
    try:
        problem = build(root, build_dir, zmax)
    except (OSError, FileNotFoundError) as exc:
        problem = f"no decoder sources: {exc}"
    if problem:
        return False, f"build of nh_dc failed: {problem}"
    built = time.time() - start
    runner = get_runner("verilator")

    test_dir = build_dir / f"run_seed{seed}"
    xml = test_dir / "results.xml"
    env = {"NH_SEED": str(seed), "NH_ZMAX": str(zmax),
           "PYTHONPATH": os.pathsep.join([str(HERE), str(root / "dv" / "model")] +
                                         os.environ.get("PYTHONPATH", "").split(os.pathsep))}
    start = time.time()
    try:
        runner.test(test_module="test_dc", hdl_toplevel="nh_dc", hdl_toplevel_lang="verilog", testcase=tests,
                    seed=seed,
                    plusargs=list(plusargs), extra_env=env, build_dir=build_dir, test_dir=test_dir,
                    results_xml=str(xml), log_file=test_dir / "sim.log")
    except (RuntimeError, SystemExit) as exc:
        return False, f"simulation ended abnormally: {exc}"
    cases = {name: (ok, msg) for name, ok, msg in results(xml)}
    print(f"nh_dc: build {built:.0f} s, run {time.time() - start:.0f} s, log {test_dir / 'sim.log'}")
    bad = []
    for name in tests:
        ok, msg = cases.get(name, (False, "no result (simulation crashed or test not found)"))
        print(f"{'PASS' if ok else 'FAIL'} dc_unit.{name}{'' if ok else ': ' + msg}")
        if not ok:
            bad.append(f"{name}: {msg}")
    return not bad, "; ".join(bad)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tests", nargs="*", default=None)
    parser.add_argument("--zmax", type=int, default=64)
    parser.add_argument("--build-dir", type=Path, help="build folder, build/model/sim_dc_zmax<ZMAX> by default")
    args = parser.parse_args()
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{max(args.seed, 1)}"]
    ok, message = run(ROOT, args.seed, args.tests, plusargs, args.zmax, args.build_dir)
    if not ok:
        print(f"FAIL dc_unit: {message}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
