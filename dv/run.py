#!/usr/bin/env python3
"""Build the simulation models with Verilator and run the top-level, unit and model tests."""

import argparse
import fcntl
import filecmp
import functools
import hashlib
import os
import re
import shutil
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
                str(DV / "units" / "dc"), str(DV / "units" / "sc"), str(DV / "units" / "rg")]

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
    "test_sched_cap_below_floor",
    "test_sched_soft_above_high",
    "test_sched_stop_per_lift",
    "test_sched_refund",
    "test_sched_late_floor_one",
    "test_code_reload_traffic",
    "test_high_water_no_overflow",
    "test_overflow_above_capacity",
    "test_line_rate_delivery",
    "test_shortening_sweep",
    "test_abort_in_payload",
    "test_abort_stages",
    "test_late_after_late",
    "test_reset_midtraffic",
    "test_reset_held_access",
    "test_miss_then_min_guard",
    "test_long_sink_stall",
    "test_slow_first_codeword",
    "test_high_water",
    "test_short_burst_stress",
    "test_code_reload_refused",
    "test_open_at_acceptance",
    "test_header_map",
    "test_interrupts",
    "test_pslverr",
    "test_onu_counters",
    "test_counter_meets_apb",
    "test_target1_line_rate",
    "test_target2_isolation",
    "test_miss_run_counters",
    "test_miss_storm_counters",
    "test_abort_after_delivery",
    "test_abort_at_record_beat",
    "test_tag_reuse_after_delivery",
    "test_short_iteration_code",
    "test_reject_short_codeword",
    "test_stats_random_mix",
    "co_unit",
    "dc_unit",
    "dc_turnaround",
    "dc_turnaround_decided",
    "sc_unit",
    "rg_unit",
    "model_tests",
]

# The longest top-level tests start first, so that no core idles at the end
# of a run.
SLOW_FIRST = ("test_abort_at_record_beat", "test_abort_after_delivery", "test_shortening_sweep",
              "test_counter_meets_apb", "test_tag_reuse_after_delivery", "test_target1_line_rate",
              "test_target2_isolation", "test_stats_random_mix", "test_pslverr", "test_abort_stages",
              "test_interrupts")

# top-level test modules, each in dv/tests; test names are unique across them
TOP_MODULES = [m for m in ("test_top", "test_sched", "test_review", "test_regs", "test_abort", "test_targets",
                           "test_corners", "test_stats")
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

# Decoder sub-units built once per ZMAX as Verilator libraries (--lib-create)
# and linked into every model that instantiates them, each with the files that
# make it up. Verilator 5.052 compiles the 64 column slices and the eight
# check-node groups as separate code per instance, even under no_inline, and
# it does not use its own hierarchical blocks when the instance parameters
# equal the module defaults, as they do at ZMAX=64.
# A library's wrapper updates every output from every input in one DPI call,
# so a model sees a loop from the column slices through the groups and back
# and warns UNOPTFLAT. The loop is false, because every path from a column
# slice to a group starts at a flop of the slice, and Verilator settles it by
# evaluating it again. We keep the warning visible rather than waive it.
BLOCKS = {
    "nh_dc_col": ("nh_dc_col.v", "nh_ct_rot.v"),
    "nh_dc_cng": ("nh_dc_cng.v", "nh_dc_cnode.v"),
}
BLOCK_DIR = ROOT / "build" / "blocks"

# Line, branch and cover-property coverage. The models are instrumented
# unless told otherwise, so that one build serves the tests, the coverage
# and the mutants. The counters cost little simulation time.
COVERAGE = ("--coverage-line", "--coverage-user")
COVERAGE_DIR = ROOT / "build" / "coverage"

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
    ap.add_argument("--codewords", type=int, default=0,
                    help="codewords of the line-rate delivery test, 0 for its CI length")
    ap.add_argument("--full", action="store_true", help="full-length delineation run of the correlator unit")
    ap.add_argument("--coverage", action=argparse.BooleanOptionalAction, default=True,
                    help="instrumented models, and a manifest of the coverage files in build/coverage")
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


def digest_of(commands, files, incdirs):
    """Digest of the commands, Verilator's version and every file and header they read."""
    digest = hashlib.sha256(subprocess.run(["verilator", "--version"], capture_output=True,
                                           text=True).stdout.encode())
    digest.update(repr(commands).encode())
    for path in files:
        digest.update(Path(path).read_bytes())
    for folder in incdirs:
        for header in sorted(Path(folder).glob("*.vh")):
            digest.update(header.read_bytes())
    return digest.hexdigest()


def run_steps(steps, folder, log_name, mode="w", cwd=ROOT):
    """Run the commands in order with their output in the folder's log; returns (error or None, seconds)."""
    times = []
    with open(Path(folder) / log_name, mode) as log:
        for step in steps:
            start = time.time()
            log.write("$ " + " ".join(str(word) for word in step) + "\n")
            log.flush()
            if subprocess.run(step, stdout=log, stderr=subprocess.STDOUT, cwd=cwd).returncode:
                return f"{Path(step[0]).name} failed, see {Path(folder) / log_name}", times
            times.append(time.time() - start)
    return None, times


class BlockBuild:
    """One shared block built as a library in a thread of its own.

    The folder is named after the digest of the block's commands and files, so
    every tree with the same block files, a mutant's copy among them, links
    the same library. A lock file keeps two builds of one block apart. The
    wrapper exists once Verilator has run, and the model is verilated while
    the block's C++ compiles.
    """

    def __init__(self, name, files, incdirs, params, jobs, opt, coverage=False):
        self.name = name
        cmd = ["verilator", "-cc", "--lib-create", name, "--top-module", name, "--assert",
               "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "--timescale", "1ns/1ps"]
        cmd += COVERAGE if coverage else []
        cmd += [f"-G{key}={value}" for key, value in params.items()]
        waivers = RTL / "lint" / "nh_waivers.vlt"
        if waivers.exists():
            cmd.append(str(waivers))
        make = ["make", "-f", f"V{name}.mk", f"OPT_FAST={opt[0]}", f"OPT_SLOW={opt[1]}", f"OPT_GLOBAL={opt[2]}"]
        # the files count by name and content, wherever the tree is
        self.digest = digest_of((cmd, make, [Path(path).name for path in files]), files, incdirs)
        self.folder = BLOCK_DIR / f"{name}_{self.digest[:16]}"
        self.wrapper = self.folder / f"{name}.sv"
        self.library = self.folder / f"lib{name}.a"
        self.cmd = cmd[:1] + ["-Mdir", str(self.folder)] + cmd[1:]
        self.cmd += [f"+incdir+{include}" for include in incdirs] + [str(path) for path in files]
        self.make = make[:1] + ["-j", str(jobs), "-C", str(self.folder)] + make[1:]
        self.wrapped = threading.Event()
        self.outcome = (None, "")
        self.thread = threading.Thread(target=self.run, daemon=True)
        self.thread.start()

    def run(self):
        try:
            self.outcome = self.steps()
        except OSError as exc:
            self.outcome = (f"block {self.name}: {exc}", "")
        finally:
            self.wrapped.set()

    def steps(self):
        BLOCK_DIR.mkdir(parents=True, exist_ok=True)
        with open(BLOCK_DIR / f"{self.folder.name}.lock", "w") as lock:
            # While another build holds the block, its wrapper is enough to go on with.
            wrapped = self.folder / "wrapper.stamp"
            while True:
                try:
                    fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
                    break
                except BlockingIOError:
                    if wrapped.exists() and wrapped.read_text() == self.digest:
                        self.wrapped.set()
                    time.sleep(1)
            stamp = self.folder / "build.stamp"
            if self.library.exists() and stamp.exists() and stamp.read_text() == self.digest:
                return None, f"{self.name} reused"
            self.folder.mkdir(parents=True, exist_ok=True)
            stamp.unlink(missing_ok=True)
            wrapped.unlink(missing_ok=True)
            problem, times = run_steps([self.cmd], self.folder, "build.log")
            if problem:
                return f"block {self.name}: {problem}", ""
            wrapped.write_text(self.digest)
            self.wrapped.set()
            problem, more = run_steps([self.make], self.folder, "build.log", mode="a")
            if problem:
                return f"block {self.name}: {problem}", ""
            stamp.write_text(self.digest)
        return None, f"{self.name} {times[0] + more[0]:.0f} s"

    def wait(self, wrapper_only=False):
        """Error or None once the wrapper, or the whole library, is there."""
        if wrapper_only:
            self.wrapped.wait()
        else:
            self.thread.join()
        return self.outcome[0]


def start_blocks(sources, incdirs, params, jobs, opt, coverage=False):
    """Starts a build of each shared block that the sources contain; returns (sources, block builds).

    In the sources returned, the wrappers stand in place of the blocks' own files.
    """
    by_name = {Path(source).name: Path(source) for source in sources}
    builds = [BlockBuild(name, [by_name[file] for file in files], incdirs, params, jobs, opt, coverage)
              for name, files in BLOCKS.items() if all(file in by_name for file in files)]
    replaced = {by_name[f"{block.name}.v"] for block in builds}
    return [source for source in sources if Path(source) not in replaced] + [block.wrapper for block in builds], builds


def carry_objects(earlier, build_dir):
    """Takes over the objects of an earlier build of the same model where its C++ is unchanged.

    Verilator writes every file anew, so each generated file that equals the
    earlier build's gets that build's time stamp back, and the earlier
    objects, dependency lists and precompiled headers are copied in. make
    then compiles only the files that changed and whatever includes them.
    Returns the number of generated files that were unchanged.
    """
    earlier, build_dir = Path(earlier), Path(build_dir)
    if not (earlier / "build.stamp").exists():
        return 0

    def same(path, before):
        if path.suffix != ".mk":
            return filecmp.cmp(path, before, shallow=False)
        # The run-time library's objects depend on the makefile. Its list of
        # source folders is relative to the build folder and differs from
        # one folder depth to another, while the folders are the same.
        def text(file):
            return re.sub(r"\nVM_USER_DIR = \\\n(?:.*\\\n)*", "\n", file.read_text())

        return text(path) == text(before)

    def compiled(path):
        return path.suffix in (".o", ".gch") or (path.suffix == ".d" and not path.name.endswith("__ver.d"))

    unchanged = 0
    for path in list(build_dir.iterdir()):
        before = earlier / path.name
        if compiled(path):
            path.unlink()
        elif path.suffix in (".cpp", ".h", ".mk") and before.is_file() and same(path, before):
            os.utime(path, ns=(before.stat().st_atime_ns, before.stat().st_mtime_ns))
            unchanged += 1
    for before in earlier.iterdir():
        if compiled(before):
            shutil.copy2(before, build_dir / before.name)
    return unchanged


def tree_of(sources):
    """The folder that holds the rtl/ of the first source in one, or the repository root."""
    for source in sources:
        parts = Path(source).parts
        if "rtl" in parts:
            return Path(*parts[:len(parts) - 1 - parts[::-1].index("rtl")])
    return ROOT


def within(path, tree):
    try:
        return Path(path).relative_to(tree)
    except ValueError:
        return Path(path)


def link_blocks(tree):
    """The shared blocks under the same relative name from a copy of the tree, through a link."""
    link = Path(tree) / BLOCK_DIR.relative_to(ROOT)
    if Path(tree).resolve() != ROOT and not link.exists():
        link.parent.mkdir(parents=True, exist_ok=True)
        try:
            link.symlink_to(BLOCK_DIR)
        except FileExistsError:
            pass
    return link


def build(top, sources, incdirs, build_dir, params, jobs, extra=(), opt=OPT, log_name="build.log", earlier=None,
          coverage=False):
    """Verilate and compile a model for cocotb; returns (error or None, text for the log).

    An unchanged build is reused: the stamp holds a digest of the commands,
    Verilator's version and every source and header. The objects of an
    earlier build of the same model, in another folder, are taken over where
    the C++ has not changed.
    """
    import cocotb_tools.config as cocotb_config

    libs = cocotb_config.libs_dir
    build_dir = Path(build_dir)
    sources, blocks = start_blocks(sources, incdirs, params, jobs, opt, coverage)
    cmd = ["verilator", "-cc", "--exe", "-Mdir", str(build_dir), "--top-module", top, "--vpi",
           "--prefix", "Vtop", "-o", top,
           "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
           "--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "--timescale", "1ns/1ps"]
    cmd += [f"-G{name}={value}" for name, value in params.items()]
    cmd += COVERAGE if coverage else []
    waivers = RTL / "lint" / "nh_waivers.vlt"
    if waivers.exists():
        cmd.append(str(waivers))
    # Verilator runs in the tree and reads its files by relative name, so that
    # a copy of the tree writes the same file names into the assertion
    # messages and coverage points, and a mutant recompiles only the code
    # that its line changes.
    tree = tree_of(sources)
    blocks_here = link_blocks(tree)
    cmd += [f"+incdir+{within(folder, tree)}" for folder in incdirs] + [str(arg) for arg in extra]
    # The wrappers have no parameters, and the blocks are built with the model's own.
    if blocks:
        cmd += ["-Wno-PINNOTFOUND"] + [str(block.library) for block in blocks]
    ports = port_config(top, sources, build_dir)
    cmd.append(str(ports))
    cmd += [str(cocotb_config.share_dir / "lib" / "verilator" / "verilator.cpp")]
    cmd += [str(within(blocks_here / Path(source).relative_to(BLOCK_DIR), tree)) if BLOCK_DIR in Path(source).parents
            else str(within(source, tree)) for source in sources]
    make = ["make", "-C", str(build_dir), "-f", "Vtop.mk", "VM_TRACE=0",
            f"OPT_FAST={opt[0]}", f"OPT_SLOW={opt[1]}", f"OPT_GLOBAL={opt[2]}"]

    # A library counts by the digest in its folder name. The job counts do not
    # change the model, so they stay out of the digest.
    for block in blocks:
        problem = block.wait(wrapper_only=True)
        if problem:
            return problem, ""
    digest = digest_of((cmd, make), sources + [ports] + [Path(arg) for arg in extra if Path(str(arg)).is_file()],
                       incdirs)
    # One C++ file per class and function group, so that make -j spreads the
    # model over every core; Verilator would otherwise merge them into as
    # many files as it has threads.
    cmd[1:1] = ["-j", str(min(jobs, 4)), "--output-groups", "0"]
    make[1:1] = ["-j", str(jobs)]
    stamp = build_dir / "build.stamp"
    model = build_dir / top
    reuse = model.exists() and stamp.exists() and stamp.read_text() == digest
    if not reuse:
        build_dir.mkdir(parents=True, exist_ok=True)
        stamp.unlink(missing_ok=True)
        problem, times = run_steps([cmd], build_dir, log_name, cwd=tree)
        if problem:
            return problem, ""
    for block in blocks:
        problem = block.wait()
        if problem:
            return problem, ""
    notes = ", ".join(block.outcome[1] for block in blocks)
    notes = f"; blocks {notes}" if notes else ""
    if reuse:
        return None, "reused" + notes
    # A block port of another width means that an instance has parameters of
    # its own, which the library does not follow.
    if blocks and "%Warning-WIDTH" in (build_dir / log_name).read_text(errors="replace"):
        return f"width warning at a shared block, see {build_dir / log_name}", ""
    carried = ""
    if earlier and Path(earlier).resolve() != build_dir.resolve():
        carried = f" ({carry_objects(earlier, build_dir)} files unchanged)"
    problem, more = run_steps([make], build_dir, log_name, mode="a")
    if problem:
        return problem, ""
    stamp.write_text(digest)
    return None, f"verilate {times[0]:.0f} s, C++ {more[0]:.0f} s{carried}" + notes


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


@functools.cache
def testbench_digest():
    digest = hashlib.sha256()
    for path in sorted(DV.rglob("*")):
        if path.is_file() and "__pycache__" not in path.parts:
            digest.update(str(path.relative_to(DV)).encode() + path.read_bytes())
    return digest.hexdigest()


def simulate(top, build_dir, test_dir, module, name, seed, plusargs, env, slots, timeout=None, reuse=False,
             stop=None):
    """Run one cocotb test in its own simulator process; returns (passed, message, seconds).

    A run stopped by the wall-clock limit gets the message "time-out". With
    reuse, a pass is taken from the folder's last run where that run had the
    same model, testbench, seed, plusargs and environment. Once the stop
    event is set, a test that has not started yet is not run and fails.
    """
    test_dir = Path(test_dir)
    test_dir.mkdir(parents=True, exist_ok=True)
    xml = test_dir / "results.xml"
    stamp = Path(build_dir) / "build.stamp"
    inputs = repr((top, module, name, seed, list(plusargs), sorted(env.items()),
                   stamp.read_text() if stamp.is_file() else None, testbench_digest()))
    ran = test_dir / "inputs.txt"
    if reuse and ran.is_file() and ran.read_text() == inputs and (name, True, "") in results(xml):
        return True, "", 0.0
    ran.unlink(missing_ok=True)
    xml.unlink(missing_ok=True)
    for stale in ("coverage.dat", "coverage_top.xml"):
        (test_dir / stale).unlink(missing_ok=True)
    note = ""
    with slots:
        if stop is not None and stop.is_set():
            return False, "not run after a failure", 0.0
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
    ran.write_text(inputs)
    return ok, msg, took


class Context:
    """Shared limits of one run: memory for builds, simulator processes, compile jobs."""

    def __init__(self, jobs, build_jobs=None, timeout=None, coverage=False, reuse=False, first_failure=False):
        self.jobs = max(1, jobs)
        self.coverage = coverage
        self.reuse = reuse
        # stop the tests of a model at their first failure
        self.first_failure = first_failure
        # (model, test case, folder) of every simulation
        self.simulated = []
        self.build_jobs = build_jobs or self.jobs
        self.timeout = timeout
        self.gate = MemoryGate()
        self.slots = threading.BoundedSemaphore(self.jobs)
        # build folder -> folder of an earlier build of the same model
        self.earlier = {}

    def build(self, top, sources, incdirs, build_dir, *args, memory=None, **kwargs):
        need = memory or BUILD_MEMORY.get(top, 3.0)
        self.gate.take(need)
        try:
            start = time.time()
            problem, note = build(top, sources, incdirs, build_dir, *args, jobs=self.build_jobs,
                                  earlier=self.earlier.get(Path(build_dir).resolve()), coverage=self.coverage,
                                  **kwargs)
            return problem, note, time.time() - start
        finally:
            self.gate.give(need)

    def run_tests(self, top, build_dir, run_dir, cases, seed, plusargs, env):
        """cases: (module, name) pairs, each in its own process; returns {name: (ok, msg, seconds)}."""
        stop = threading.Event() if self.first_failure else None

        def one(case):
            module, name = case
            self.simulated.append((top, name, Path(run_dir) / name))
            found = simulate(top, build_dir, Path(run_dir) / name, module, name, seed, plusargs, env,
                             self.slots, self.timeout, self.reuse, stop)
            if stop is not None and not found[0]:
                stop.set()
            return name, found

        with ThreadPoolExecutor(max_workers=max(1, len(cases))) as pool:
            return dict(pool.map(one, cases))


# test groups
def unit_sources(root, file_list, checker, keep=None):
    """Sources and include folders of one unit's file list, with its bound checker; keep names the files to use."""
    rtl = Path(root) / "rtl"
    files, incdirs = expand(rtl / file_list, [], [rtl / "include"])
    if keep is not None:
        files = [path for path in files if path.name in keep or path.parent.name == "macros"]
    if (rtl / "sva" / checker).exists():
        files.append(rtl / "sva" / checker)
    return files, incdirs


def run_unit(ctx, label, top, model, build_dir, params, module, tests, seed, plusargs, env, run_dir=None,
             memory=None):
    """Build a unit model and run each test in its own process; returns (passed, message).

    model is a function that returns the sources and include folders. The
    simulator runs in another folder, so a relative build folder is made
    absolute first.
    """
    build_dir = Path(build_dir).resolve()
    try:
        sources, incdirs = model()
    except (OSError, ValueError) as exc:
        return False, f"no {top} sources: {exc}"
    problem, note, took = ctx.build(top, sources, incdirs, build_dir, params, memory=memory)
    if problem:
        return False, f"build of {top} failed: {problem}"
    say(f"build of {top}{''.join(f' at {key}={value}' for key, value in params.items())}: {took:.0f} s ({note})")

    done = ctx.run_tests(top, build_dir, run_dir or build_dir / f"run_seed{seed}",
                         [(module, name) for name in tests], seed, plusargs, env)
    bad = []
    for name in tests:
        ok, msg, took = done[name]
        say(f"{'PASS' if ok else 'FAIL'} {label}.{name} ({took:.0f} s){'' if ok else ': ' + msg}")
        if not ok:
            bad.append(f"{name}: {msg}")
    return not bad, "; ".join(bad)


def python_path(*folders):
    return os.pathsep.join([str(folder) for folder in folders] + os.environ.get("PYTHONPATH", "").split(os.pathsep))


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
    env["NH_CODEWORDS"] = str(getattr(args, "codewords", 0))
    start = time.time()
    order = sorted(names, key=lambda name: SLOW_FIRST.index(name) if name in SLOW_FIRST else len(SLOW_FIRST))
    done = ctx.run_tests("nh_top", build_dir, build_dir / f"run_seed{args.seed}",
                         [(",".join(TOP_MODULES), name) for name in order], args.seed, plusargs, env)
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


def verdict(name, ok, message):
    """pass, known or fail. Only the failure that a test's listing names is known."""
    if ok:
        return "pass"
    issue = KNOWN_ISSUES.get(name)
    first = message.splitlines()[0] if message else ""
    return "known" if issue is not None and re.fullmatch(issue.failure, first) else "fail"


def write_manifest(names, outcome, ctx):
    """The tests asked for, their outcomes and the folder of every simulation, for dv/coverage_check/report.py."""
    COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
    text = "tests " + " ".join(names) + "\n"
    text += "".join(f"result {name} {verdict(name, ok, msg)}\n" for name, ok, msg in outcome)
    text += "".join(f"case {top} {name} {folder.resolve()}\n" for top, name, folder in ctx.simulated)
    (COVERAGE_DIR / "manifest.txt").write_text(text)


def run_co(args, plusargs, ctx):
    import run_co

    name = "co_unit_full" if args.full else "co_unit"
    ok, msg = run_co.run(ROOT, args.seed, full=args.full, plusargs=plusargs, ctx=ctx)
    return [(name, ok, msg)]


def run_dc(names, args, plusargs, ctx):
    import run_dc

    # Each turnaround entry gives two results, the decode of its run and the
    # figures of that run against the plan, so that a figure above the plan
    # does not hide a wrong decode.
    found = []
    if "dc_unit" in names:
        ok, msg = run_dc.run(ROOT, args.seed, plusargs=plusargs, ctx=ctx)
        found.append(("dc_unit", ok, msg))
    for entry, test in (("dc_turnaround", "test_slot_turnaround"),
                        ("dc_turnaround_decided", "test_slot_turnaround_decided")):
        if entry in names:
            for result, case in ((entry, test), (f"{entry}_figure", f"{test}_figure")):
                ok, msg = run_dc.run(ROOT, args.seed, tests=[case], plusargs=plusargs, ctx=ctx)
                found.append((result, ok, msg))
    if "dc_unit_z256" in names:
        ok, msg = run_dc.run(ROOT, args.seed, plusargs=plusargs, zmax=256, ctx=ctx)
        found.append(("dc_unit_z256", ok, msg))
    return found


def run_sc(args, plusargs, ctx):
    import run_sc

    ok, msg = run_sc.run(ROOT, args.seed, plusargs=plusargs, ctx=ctx)
    return [("sc_unit", ok, msg)]


def run_rg(names, args, plusargs, ctx):
    import run_rg

    found = []
    if "rg_unit" in names:
        ok, msg = run_rg.run(ROOT, args.seed, plusargs=plusargs, ctx=ctx)
        found.append(("rg_unit", ok, msg))
    return found


def main():
    args = parse_args()
    names = [n for n in re.split(r"[,\s]+", args.tests) if n] or list(CI_TESTS)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{max(args.seed, 1)}"]
    ctx = Context(args.jobs, coverage=args.coverage)
    if args.coverage:
        (COVERAGE_DIR / "manifest.txt").unlink(missing_ok=True)
    args.full = args.full or "co_unit_full" in names

    groups = []
    if "tlm_selfcheck" in names:
        groups.append(run_selfcheck)
    top = [n for n in names if n.startswith("test_")]
    if top:
        groups.append(lambda: run_top(top, args, plusargs, ctx))
    if "co_unit" in names or "co_unit_full" in names:
        groups.append(lambda: run_co(args, plusargs, ctx))
    if {"dc_unit", "dc_turnaround", "dc_turnaround_decided", "dc_unit_z256"} & set(names):
        groups.append(lambda: run_dc(names, args, plusargs, ctx))
    if "sc_unit" in names:
        groups.append(lambda: run_sc(args, plusargs, ctx))
    if "rg_unit" in names:
        groups.append(lambda: run_rg(names, args, plusargs, ctx))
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

    counts = {"pass": 0, "known": 0, "fail": 0}
    for name, ok, msg in outcome:
        state = verdict(name, ok, msg)
        counts[state] += 1
        issue = KNOWN_ISSUES.get(name)
        if state == "pass":
            print(f"PASS {name}" + (" (listed as a known issue, not shown in this run)" if issue else ""))
        elif state == "known":
            print(f"KNOWN {name}: {msg} [{issue.reason}]")
        else:
            print(f"FAIL {name}: {msg}" + (f" (its listed failure is: {issue.failure})" if issue else ""))
    if args.coverage:
        write_manifest(names, outcome, ctx)
    print(f"{counts['pass']} passed, {counts['fail']} failed, {counts['known']} known, "
          f"{time.time() - start:.0f} s with {ctx.jobs} jobs")
    return 1 if counts["fail"] else 0


if __name__ == "__main__":
    sys.exit(main())
