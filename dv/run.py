#!/usr/bin/env python3
"""Build nh_top with Verilator and run the top-level and unit tests."""

import argparse
import copy
import hashlib
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[1]
DV = ROOT / "dv"
RTL = ROOT / "rtl"
sys.path[:0] = [str(DV / "model"), str(DV), str(DV / "tests"), str(DV / "units" / "co"),
                str(DV / "units" / "dc")]

from known_issues import KNOWN_ISSUES  # noqa: E402

CI_TESTS = [
    "tlm_selfcheck",
    "test_registers",
    "test_burst_mix",
    "test_delimiter_lanes",
    "test_short_and_remainder",
    "test_long_burst",
    "test_profile_snapshot",
    "test_lane_offsets_full_rate",
    "test_reset_mid_traffic",
    "test_idle_frames",
    "co_unit",
    "dc_unit",
    "model_tests",
]

# The decoder testbench runs at ZMAX=16 in CI because nh_dc takes about 25
# minutes to verilate at ZMAX=64; dc_unit_z64 runs the full size.
DC_UNIT_ZMAX = {"dc_unit": 16, "dc_unit_z64": 64}

# top-level test modules, each in dv/tests; test names are unique across them
TOP_MODULES = [m for m in ("test_top", "test_sched", "test_review", "test_regs")
               if (DV / "tests" / f"{m}.py").exists()]
BUILD_JOBS = 4


def parse_args():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--tests", default="", help="test names, empty for the CI list")
    ap.add_argument("--zmax", type=int, default=64)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--onus", type=int, default=32)
    ap.add_argument("--noisy", type=int, default=4)
    ap.add_argument("--full", action="store_true", help="full-length delineation run of the correlator unit")
    ap.add_argument("--jobs", type=int, default=int(os.environ.get("NH_JOBS", "1")),
                    help="top-level simulator processes at a time")
    return ap.parse_args()


def resolve(entry, here):
    """A file-list entry, relative to the list's own folder or else to the repository root."""
    for base in (here, ROOT):
        path = (base / entry).resolve()
        if path.exists():
            return path
    raise FileNotFoundError(f"{entry} (listed in {here.relative_to(ROOT)})")


def expand(file_list, sources=None, incdirs=None):
    """Sources and include folders of a .f list and the lists it names, each once, in order."""
    sources = [] if sources is None else sources
    incdirs = [] if incdirs is None else incdirs
    here = file_list.parent
    words = []
    for line in file_list.read_text().splitlines():
        words += line.split("//")[0].split()
    it = iter(words)
    for word in it:
        if word in ("-F", "-f"):
            expand(resolve(next(it), here), sources, incdirs)
        elif word.startswith("+incdir+"):
            for entry in word[len("+incdir+"):].split("+"):
                if entry:
                    path = resolve(entry, here)
                    if path not in incdirs:
                        incdirs.append(path)
        elif word.startswith(("-", "+")):
            raise ValueError(f"unsupported option {word} in {file_list.relative_to(ROOT)}")
        else:
            path = resolve(word, here)
            if path not in sources:
                sources.append(path)
    return sources, incdirs


def verilator_args(incdirs=()):
    args = ["-j", str(BUILD_JOBS), "--output-groups", "0", "--assert", "--x-initial", "unique",
            "--x-assign", "unique", "-Wno-fatal"]
    args += [f"+incdir+{d}" for d in incdirs]
    waivers = RTL / "lint" / "nh_waivers.vlt"
    if waivers.exists():
        args.append(str(waivers))
    return args


def make_runner():
    """Verilator runner that makes only the top level public.

    The stock runner marks every signal public, which stops Verilator from
    optimizing the decoder and multiplies its C++ several times over. The
    tests only touch top-level ports.
    """
    from cocotb_tools.runner import Verilator

    class TopOnly(Verilator):
        def _build_command(self):
            cmds = super()._build_command()
            verilate = cmds[0]
            at = verilate.index("--public-flat-rw")
            verilate[at:at + 1] = ["--public-depth", "1"]

            # The decoder's C++ takes over an hour at the default -Os, so the
            # model is compiled file by file at -O1.
            cmds[1] += ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

            # Verilating the decoder takes many minutes, so an unchanged build is reused.
            stamp = self.build_dir / "build.stamp"
            digest = hashlib.sha256(subprocess.run(["verilator", "--version"], capture_output=True,
                                                   text=True).stdout.encode())
            digest.update(repr(verilate).encode())
            for source in self._sources:
                digest.update(Path(source.value).read_bytes())
            for folder in self.includes + [Path(a[len("+incdir+"):]) for a in verilate
                                           if a.startswith("+incdir+")]:
                for header in sorted(Path(folder).glob("*.vh")):
                    digest.update(header.read_bytes())
            binary = self.build_dir / self.hdl_toplevel
            if binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest():
                return []
            stamp.unlink(missing_ok=True)
            self.stamp = (stamp, digest.hexdigest())
            return cmds

        def _execute(self, cmds, cwd):
            super()._execute(cmds, cwd)
            if cmds and getattr(self, "stamp", None) is not None and "-cc" in cmds[0]:
                self.stamp[0].write_text(self.stamp[1])
                self.stamp = None

    return TopOnly()


def results(xml_path):
    """(name, passed, message) per test case of a cocotb results file."""
    out = []
    if not Path(xml_path).is_file():
        return out
    for case in ElementTree.parse(xml_path).getroot().iter("testcase"):
        failure = case.find("failure")
        error = case.find("error")
        bad = failure if failure is not None else error
        message = "" if bad is None else (bad.get("message") or "failed")
        out.append((case.get("name"), bad is None, message))
    return out


def run_top(names, args, seed_plusargs, outcome):
    build_dir = ROOT / "build" / f"sim_zmax{args.zmax}"
    top_f = RTL / "nh_top.f"
    if not top_f.exists():
        for name in names:
            outcome.append((name, False, "rtl/nh_top.f is missing"))
        return
    lists = [top_f] + ([RTL / "nh_sva.f"] if (RTL / "nh_sva.f").exists() else [])
    runner = make_runner()
    start = time.time()
    try:
        sources, incdirs = [], [RTL / "include"]
        for f in lists:
            expand(f, sources, incdirs)
        build_dir.mkdir(parents=True, exist_ok=True)
        runner.build(hdl_toplevel="nh_top", build_dir=build_dir, parameters={"ZMAX": args.zmax},
                     sources=sources, build_args=verilator_args(incdirs), timescale=("1ns", "1ps"),
                     log_file=build_dir / "build.log")
    except (RuntimeError, SystemExit, OSError, ValueError) as exc:
        print(f"build of nh_top at ZMAX={args.zmax} failed: {exc} (see {build_dir.relative_to(ROOT)}/build.log)")
        for name in names:
            outcome.append((name, False, "build failed"))
        return
    print(f"build of nh_top at ZMAX={args.zmax}: {time.time() - start:.0f} s")

    env = {"NH_SEED": str(args.seed), "NH_ONUS": str(args.onus), "NH_NOISY": str(args.noisy),
           "NH_ZMAX": str(args.zmax), "COCOTB_LOG_LEVEL": os.environ.get("COCOTB_LOG_LEVEL", "INFO")}

    # one simulator process and folder per test, so that tests can run side by side
    def simulate(name):
        test_dir = build_dir / f"run_seed{args.seed}" / name
        test_dir.mkdir(parents=True, exist_ok=True)
        xml = test_dir / "results.xml"
        xml.unlink(missing_ok=True)
        start = time.time()
        note = ""
        try:
            copy.copy(runner).test(test_module=TOP_MODULES, hdl_toplevel="nh_top", testcase=[name],
                                   seed=args.seed, plusargs=seed_plusargs, extra_env=env,
                                   build_dir=build_dir, test_dir=test_dir, results_xml=str(xml),
                                   log_file=test_dir / "sim.log")
        except (RuntimeError, SystemExit) as exc:
            note = f" (simulation ended abnormally: {exc})"
        took = time.time() - start
        print(f"{name}: {took:.0f} s{note}, log {test_dir.relative_to(ROOT)}/sim.log", flush=True)
        found = {case: (ok, msg) for case, ok, msg in results(xml)}
        ok, msg = found.get(name, (False, "no result (simulation crashed or test not found)"))
        if note:
            ok, msg = False, (msg + note).strip()
        return name, ok, msg, took

    start = time.time()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        done = list(pool.map(simulate, names))
    total = sum(took for *_, took in done)
    print(f"simulation of {len(names)} tests: {time.time() - start:.0f} s wall, {total:.0f} s summed "
          f"over {max(1, args.jobs)} processes")
    for name, ok, msg, _ in done:
        outcome.append((name, ok, msg))


def run_selfcheck(outcome):
    from tb import selfcheck

    try:
        ok = selfcheck.main() == 0
        outcome.append(("tlm_selfcheck", ok, "" if ok else "TLM self-check failed"))
    except Exception as exc:  # a crash of the model is a failure, never a skip
        outcome.append(("tlm_selfcheck", False, f"crashed: {exc!r}"))


def run_co(args, seed_plusargs, outcome):
    import run_co

    ok, msg = run_co.run(ROOT, args.seed, full=args.full, plusargs=seed_plusargs)
    outcome.append(("co_unit" if not args.full else "co_unit_full", ok, msg))


def run_dc(name, args, seed_plusargs, outcome):
    import run_dc

    zmax = DC_UNIT_ZMAX[name]
    ok, msg = run_dc.run(ROOT, args.seed, plusargs=seed_plusargs, zmax=zmax,
                         build_dir=ROOT / "build" / f"sim_dc_zmax{zmax}")
    outcome.append((name, ok, msg))


def run_model_tests(outcome):
    done = subprocess.run([sys.executable, "-m", "pytest", "-q", str(DV / "model" / "tests")])
    outcome.append(("model_tests", done.returncode == 0, f"pytest exit {done.returncode}"))


def main():
    args = parse_args()
    names = [n for n in re.split(r"[,\s]+", args.tests) if n] or list(CI_TESTS)
    seed_plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{max(args.seed, 1)}"]
    outcome = []
    if "tlm_selfcheck" in names:
        run_selfcheck(outcome)
    top = [n for n in names if n.startswith("test_")]
    if top:
        run_top(top, args, seed_plusargs, outcome)
    if "co_unit" in names or "co_unit_full" in names:
        args.full = args.full or "co_unit_full" in names
        run_co(args, seed_plusargs, outcome)
    for name in DC_UNIT_ZMAX:
        if name in names:
            run_dc(name, args, seed_plusargs, outcome)
    if "model_tests" in names:
        run_model_tests(outcome)
    unknown = [n for n in names if n not in {o[0] for o in outcome}]
    for name in unknown:
        outcome.append((name, False, "unknown test name"))

    passed = failed = known = 0
    for name, ok, msg in outcome:
        if ok:
            passed += 1
            print(f"PASS {name}")
        elif name in KNOWN_ISSUES:
            known += 1
            print(f"KNOWN {name}: {msg} [{KNOWN_ISSUES[name]}]")
        else:
            failed += 1
            print(f"FAIL {name}: {msg}")
    if known:
        print(f"{known} failing tests are listed known issues and do not fail the run")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
