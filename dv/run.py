#!/usr/bin/env python3
"""Build the simulation models with Verilator and run the top-level, unit and model tests."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[1]
DV = ROOT / "dv"
RTL = ROOT / "rtl"
sys.path[:0] = [str(DV / "model"), str(DV), str(DV / "tests"), str(DV / "units" / "co"),
                str(DV / "units" / "dc"), str(DV / "units" / "sc")]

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
    "test_abort_causes",
    "test_window_expiry",
    "test_noisy_onu",
    "test_sched_pool_to_cap",
    "test_sched_no_pool",
    "test_sched_soft_mark",
    "test_sched_high_mark",
    "test_sched_fairness",
    "test_sched_fairness_quantum",
    "test_sched_fairness_three_onus",
    "test_code_reload_traffic",
    "test_high_water_no_overflow",
    "test_overflow_above_capacity",
    "test_shortening_sweep",
    "test_abort_in_payload",
    "test_abort_stages",
    "test_late_after_late",
    "test_reset_midtraffic",
    "test_miss_then_min_guard",
    "test_long_sink_stall",
    "test_slow_first_codeword",
    "test_high_water",
    "test_short_burst_stress",
    "test_code_reload_refused",
    "test_header_map",
    "test_interrupts",
    "test_pslverr",
    "test_onu_counters",
    "test_counter_meets_apb",
    "test_target1_line_rate",
    "test_target2_isolation",
    "co_unit",
    "dc_unit",
    "dc_turnaround",
    "dc_turnaround_decided",
    "sc_unit",
    "model_tests",
]

# top-level test modules, each in dv/tests; test names are unique across them
TOP_MODULES = [m for m in ("test_top", "test_sched", "test_review", "test_regs", "test_abort", "test_targets")
               if (DV / "tests" / f"{m}.py").exists()]

# Inter-unit nets of nh_top that tests watch, read only, to see in which stage
# an abort or a reset landed.
WATCHED = {"nh_top": [
    "gs_co_valid", "gs_co_open", "gs_co_tag", "co_gs_evt_valid", "co_gs_evt_kind", "co_gs_evt_tag",
    "gs_abort_valid", "gs_abort_tag", "gs_abort_cause", "gs_tag_aborted",
    "co_ig_valid", "co_ig_tag", "co_ig_first", "co_ig_last",
    "ig_sc_head_valid", "ig_sc_head_slot", "ig_sc_head_cwd", "ig_sc_level", "ig_slot_busy", "ig_slot_tags",
    "sc_ig_admit", "sc_dc_load_valid", "sc_dc_load_dslot", "sc_dc_load_islot", "sc_dc_load_cwd",
    "sc_dc_load_desc", "sc_dc_dec_valid", "sc_dc_dec_dslot", "sc_dc_dec_stop", "sc_ro_alloc_valid",
    "dc_sc_slot_free", "dc_sc_bnd_valid", "dc_sc_bnd_dslot", "dc_sc_bnd_iters", "dc_sc_bnd_clean",
    "dc_ig_rd_valid", "dc_ig_rd_slot", "dc_ig_release_valid", "dc_ig_release_slot",
    "dc_ro_wr_valid", "dc_ro_wr_desc", "dc_ro_wr_page", "dc_ro_done_valid", "dc_ro_done_desc",
    "dc_ro_done_iters", "dc_ro_done_aborted", "ro_gs_release_valid", "ro_gs_release_tag",
]}

# Peak memory of one Verilator build and compile, in GB, used to decide how
# many builds can overlap.
BUILD_MEMORY = {"nh_top": 3.0, "nh_dc": 3.0, "nh_co": 1.0}
SPARE_MEMORY = 2.0

# C++ optimisation of the models (OPT_FAST, OPT_SLOW, OPT_GLOBAL). The rarely
# run code goes at -O0, and -O1 compiles the decoder in a fraction of the
# time of Verilator's default -Os at about the same simulation speed.
OPT = ("-O1", "-O0", "-O1")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def parse_args():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--tests", default="", help="test names, empty for the CI list")
    ap.add_argument("--zmax", type=int, default=64)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--onus", type=int, default=32)
    ap.add_argument("--noisy", type=int, default=4)
    ap.add_argument("--bursts", type=int, default=0, help="bursts of the target runs, 0 for their CI length")
    ap.add_argument("--full", action="store_true", help="full-length delineation run of the correlator unit")
    ap.add_argument("--jobs", type=int, default=int(os.environ.get("NH_JOBS", len(os.sched_getaffinity(0)))),
                    help="simulator processes at a time and compile jobs per build")
    return ap.parse_args()


# file lists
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


def top_sources(root=ROOT):
    rtl = Path(root) / "rtl"
    sources, incdirs = expand(rtl / "nh_top.f", [], [rtl / "include"])
    if (rtl / "nh_sva.f").exists():
        expand(rtl / "nh_sva.f", sources, incdirs)
    return sources, incdirs


# builds
class MemoryGate:
    """Lets a build start while the memory it needs is free; one build may always run."""

    def __init__(self):
        self.cond = threading.Condition()
        self.budget = available_memory() - SPARE_MEMORY
        self.used = 0.0

    def take(self, need):
        with self.cond:
            while self.used > 0 and self.used + need > self.budget:
                self.cond.wait()
            self.used += need

    def give(self, need):
        with self.cond:
            self.used -= need
            self.cond.notify_all()


def available_memory():
    try:
        for line in Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
    except OSError:
        pass
    return 4.0


def port_config(top, sources, build_dir):
    """A Verilator configuration that makes the ports of the top module visible to cocotb.

    Only the ports are made public, because every public signal is kept
    through Verilator's optimisations and the decoder's internal buses would
    add half again to its C++. The names are taken from the input and output
    declarations of the top module's file, one per line in this project.
    """
    source = next(path for path in sources if Path(path).stem == top)
    declared = re.compile(r"\s*(?:input|output|inout)\b[^/]*?(\w+)\s*[,;]?\s*(?://.*)?$")
    names = [found.group(1) for found in map(declared.match, Path(source).read_text().splitlines()) if found]
    config = Path(build_dir) / "ports.vlt"
    config.parent.mkdir(parents=True, exist_ok=True)
    config.write_text("`verilator_config\n" +
                      "".join(f'public_flat_rw -module "{top}" -var "{name}"\n' for name in names) +
                      "".join(f'public_flat_rd -module "{top}" -var "{name}"\n' for name in WATCHED.get(top, ())))
    return config


def build(top, sources, incdirs, build_dir, params, jobs, extra=(), opt=OPT, log_name="build.log"):
    """Verilate and compile a model for cocotb; returns (error or None, text for the log).

    An unchanged build is reused: the stamp holds a digest of the commands,
    Verilator's version and every source and header.
    """
    import cocotb_tools.config as cocotb_config

    libs = cocotb_config.libs_dir
    build_dir = Path(build_dir)
    cmd = ["verilator", "-cc", "--exe", "-Mdir", str(build_dir), "--top-module", top, "--vpi",
           "--prefix", "Vtop", "-o", top,
           "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
           "--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "--timescale", "1ns/1ps"]
    cmd += [f"-G{name}={value}" for name, value in params.items()]
    waivers = RTL / "lint" / "nh_waivers.vlt"
    if waivers.exists():
        cmd.append(str(waivers))
    cmd += [f"+incdir+{folder}" for folder in incdirs] + [str(arg) for arg in extra]
    cmd.append(str(port_config(top, sources, build_dir)))
    cmd += [str(cocotb_config.share_dir / "lib" / "verilator" / "verilator.cpp")]
    cmd += [str(source) for source in sources]
    make = ["make", "-C", str(build_dir), "-f", "Vtop.mk", "VM_TRACE=0",
            f"OPT_FAST={opt[0]}", f"OPT_SLOW={opt[1]}", f"OPT_GLOBAL={opt[2]}"]

    # the job counts do not change the model, so they stay out of the digest
    digest = hashlib.sha256(subprocess.run(["verilator", "--version"], capture_output=True,
                                           text=True).stdout.encode())
    digest.update(repr((cmd, make)).encode())
    # One C++ file per class and function group, so that make -j spreads the
    # decoder over every core; Verilator would otherwise merge them into as
    # many files as it has threads.
    cmd[1:1] = ["-j", str(min(jobs, 4)), "--output-groups", "0"]
    make[1:1] = ["-j", str(jobs)]
    for source in sources + [Path(arg) for arg in extra if Path(str(arg)).is_file()]:
        digest.update(Path(source).read_bytes())
    for folder in incdirs:
        for header in sorted(Path(folder).glob("*.vh")):
            digest.update(header.read_bytes())
    stamp = build_dir / "build.stamp"
    model = build_dir / top
    if model.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest():
        return None, "reused"
    build_dir.mkdir(parents=True, exist_ok=True)
    stamp.unlink(missing_ok=True)
    times = []
    with open(build_dir / log_name, "w") as log:
        for step in (cmd, make):
            start = time.time()
            log.write("$ " + " ".join(step) + "\n")
            log.flush()
            if subprocess.run(step, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT).returncode:
                return f"{Path(step[0]).name} failed, see {build_dir / log_name}", ""
            times.append(time.time() - start)
    stamp.write_text(digest.hexdigest())
    return None, f"verilate {times[0]:.0f} s, C++ {times[1]:.0f} s"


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


def runner(timeout=None):
    """cocotb's Verilator runner, with a wall-clock limit on each simulator process."""
    from cocotb_tools.runner import Verilator

    class Limited(Verilator):
        def _execute_cmds(self, cmds, cwd, stdout=None):
            for cmd in cmds:
                try:
                    done = subprocess.run(cmd, cwd=cwd, env=self.env, stdout=stdout,
                                          stderr=None if stdout is None else subprocess.STDOUT, timeout=timeout)
                except subprocess.TimeoutExpired:
                    raise TimeoutError(f"stopped after {timeout} s of wall clock") from None
                if done.returncode:
                    raise RuntimeError(f"Command failed with return code: {done.returncode}")

    return Limited()


def simulate(top, build_dir, test_dir, module, name, seed, plusargs, env, slots, timeout=None):
    """Run one cocotb test in its own simulator process; returns (passed, message, seconds).

    A run stopped by the wall-clock limit gets the message "time-out".
    """
    test_dir = Path(test_dir)
    test_dir.mkdir(parents=True, exist_ok=True)
    xml = test_dir / "results.xml"
    xml.unlink(missing_ok=True)
    note = ""
    with slots:
        start = time.time()
        try:
            runner(timeout).test(test_module=module, hdl_toplevel=top, hdl_toplevel_lang="verilog",
                                 testcase=[name], seed=seed, plusargs=list(plusargs), extra_env=env,
                                 build_dir=build_dir, test_dir=test_dir, results_xml=str(xml),
                                 log_file=test_dir / "sim.log")
        except TimeoutError:
            return False, "time-out", time.time() - start
        except (RuntimeError, SystemExit) as exc:
            note = f" (simulation ended abnormally: {exc})"
        took = time.time() - start
    found = {case: (ok, msg) for case, ok, msg in results(xml)}
    ok, msg = found.get(name, (False, "no result (simulation crashed or test not found)"))
    if not ok:
        # A bound checker stops the simulator, which cocotb reports only as an early end.
        log = test_dir / "sim.log"
        fired = [line for line in log.read_text(errors="replace").splitlines()
                 if "%Error" in line and "Assertion failed" in line] if log.exists() else []
        if fired:
            msg = f"bound checker: {fired[0].strip()}"
    if note:
        ok, msg = False, (msg + note).strip()
    return ok, msg, took


class Context:
    """Shared limits of one run: memory for builds, simulator processes, compile jobs."""

    def __init__(self, jobs, build_jobs=None, timeout=None):
        self.jobs = max(1, jobs)
        self.build_jobs = build_jobs or self.jobs
        self.timeout = timeout
        self.gate = MemoryGate()
        self.slots = threading.BoundedSemaphore(self.jobs)

    def build(self, top, *args, memory=None, **kwargs):
        need = memory or BUILD_MEMORY.get(top, 3.0)
        self.gate.take(need)
        try:
            start = time.time()
            problem, note = build(top, *args, jobs=self.build_jobs, **kwargs)
            return problem, note, time.time() - start
        finally:
            self.gate.give(need)

    def run_tests(self, top, build_dir, run_dir, cases, seed, plusargs, env):
        """cases: (module, name) pairs, each in its own process; returns {name: (ok, msg, seconds)}."""
        def one(case):
            module, name = case
            return name, simulate(top, build_dir, Path(run_dir) / name, module, name, seed, plusargs, env,
                                  self.slots, self.timeout)

        with ThreadPoolExecutor(max_workers=max(1, len(cases))) as pool:
            return dict(pool.map(one, cases))


# test groups
def run_top(names, args, plusargs, ctx, build_dir=None, model=None, memory=None):
    """Build nh_top and run the named tests; model is (sources, include folders, extra arguments)."""
    build_dir = Path(build_dir or ROOT / "build" / f"sim_zmax{args.zmax}")
    try:
        sources, incdirs, extra = model or (*top_sources(), ())
    except (OSError, ValueError) as exc:
        return [(name, False, f"no sources: {exc}") for name in names]
    problem, note, took = ctx.build("nh_top", sources, incdirs, build_dir, {"ZMAX": args.zmax}, extra=extra,
                                    memory=memory)
    if problem:
        say(f"build of nh_top at ZMAX={args.zmax} failed: {problem}")
        return [(name, False, "build failed") for name in names]
    say(f"build of nh_top at ZMAX={args.zmax} in {build_dir.relative_to(ROOT)}: {took:.0f} s ({note})")

    env = {"NH_SEED": str(args.seed), "NH_ONUS": str(args.onus), "NH_NOISY": str(args.noisy),
           "NH_ZMAX": str(args.zmax), "COCOTB_LOG_LEVEL": os.environ.get("COCOTB_LOG_LEVEL", "INFO")}
    env["NH_BURSTS"] = str(getattr(args, "bursts", 0))
    start = time.time()
    done = ctx.run_tests("nh_top", build_dir, build_dir / f"run_seed{args.seed}",
                         [(",".join(TOP_MODULES), name) for name in names], args.seed, plusargs, env)
    for name in names:
        say(f"{name}: {done[name][2]:.0f} s, log {build_dir.relative_to(ROOT)}/run_seed{args.seed}/{name}/sim.log")
    say(f"simulation of {len(names)} top-level tests: {time.time() - start:.0f} s wall, "
        f"{sum(d[2] for d in done.values()):.0f} s summed")
    return [(name, done[name][0], done[name][1]) for name in names]


def run_selfcheck():
    path = os.pathsep.join(str(folder) for folder in (DV / "model", DV, DV / "tests"))
    done = subprocess.run([sys.executable, "-c", "import sys; from tb import selfcheck; sys.exit(selfcheck.main())"],
                          cwd=DV, env=dict(os.environ, PYTHONPATH=path))
    return [("tlm_selfcheck", done.returncode == 0, "" if done.returncode == 0 else "TLM self-check failed")]


def run_model_tests():
    done = subprocess.run([sys.executable, "-m", "pytest", "-q", str(DV / "model" / "tests")])
    return [("model_tests", done.returncode == 0, f"pytest exit {done.returncode}")]


def run_co(args, plusargs, ctx):
    import run_co

    name = "co_unit_full" if args.full else "co_unit"
    ok, msg = run_co.run(ROOT, args.seed, full=args.full, plusargs=plusargs, ctx=ctx)
    return [(name, ok, msg)]


def run_dc(names, args, plusargs, ctx):
    import run_dc

    # the turnaround measurement is its own entry, so that its known miss does
    # not hide the other decoder unit tests
    found = []
    if "dc_unit" in names:
        ok, msg = run_dc.run(ROOT, args.seed, plusargs=plusargs, ctx=ctx)
        found.append(("dc_unit", ok, msg))
    if "dc_turnaround" in names:
        ok, msg = run_dc.run(ROOT, args.seed, tests=["test_slot_turnaround"], plusargs=plusargs, ctx=ctx)
        found.append(("dc_turnaround", ok, msg))
    if "dc_turnaround_decided" in names:
        ok, msg = run_dc.run(ROOT, args.seed, tests=["test_slot_turnaround_decided"], plusargs=plusargs, ctx=ctx)
        found.append(("dc_turnaround_decided", ok, msg))
    return found


def run_sc(args, plusargs, ctx):
    import run_sc

    ok, msg = run_sc.run(ROOT, args.seed, plusargs=plusargs, ctx=ctx)
    return [("sc_unit", ok, msg)]


def main():
    args = parse_args()
    names = [n for n in re.split(r"[,\s]+", args.tests) if n] or list(CI_TESTS)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{max(args.seed, 1)}"]
    ctx = Context(args.jobs)
    args.full = args.full or "co_unit_full" in names

    groups = []
    if "tlm_selfcheck" in names:
        groups.append(run_selfcheck)
    top = [n for n in names if n.startswith("test_")]
    if top:
        groups.append(lambda: run_top(top, args, plusargs, ctx))
    if "co_unit" in names or "co_unit_full" in names:
        groups.append(lambda: run_co(args, plusargs, ctx))
    if {"dc_unit", "dc_turnaround", "dc_turnaround_decided"} & set(names):
        groups.append(lambda: run_dc(names, args, plusargs, ctx))
    if "sc_unit" in names:
        groups.append(lambda: run_sc(args, plusargs, ctx))
    if "model_tests" in names:
        groups.append(run_model_tests)

    start = time.time()
    outcome = []
    with ThreadPoolExecutor(max_workers=max(1, len(groups))) as pool:
        for found in pool.map(lambda group: group(), groups):
            outcome += found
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
    print(f"{passed} passed, {failed} failed, {time.time() - start:.0f} s with {ctx.jobs} jobs")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
