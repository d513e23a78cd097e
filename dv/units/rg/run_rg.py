"""Unit tests of the per-ONU counters: fields, saturation and event storms."""

import os
from pathlib import Path

HERE = Path(__file__).resolve().parent
TESTS = ["test_onu_fields", "test_onu_corr_saturates", "test_onu_storm"]
ZMAX = 64


def sources(root):
    from run import expand

    rtl = Path(root) / "rtl"
    files, incdirs = expand(rtl / "nh_top.f", [], [rtl / "include"])
    keep = {"nh_rg_onu.v", "nh_rg_field.v", "nh_ram_sp.v", "nh_ram_1r1w.v", "nh_fifo.v"}
    files = [path for path in files if path.name in keep or path.parent.name == "macros"]
    checker = rtl / "sva" / "nh_rg_sva.sv"
    if checker.exists():
        files.append(checker)
    return files, incdirs


def run(root, seed, tests=None, plusargs=(), ctx=None, build_dir=None):
    """Build nh_rg_onu, then run each test in its own process; returns (passed, message)."""
    from run import Context, say

    ctx = ctx or Context(len(os.sched_getaffinity(0)))
    root = Path(root)
    tests = list(tests or TESTS)
    build_dir = Path(build_dir or root / "build" / "sim_rg_onu").resolve()
    try:
        files, incdirs = sources(root)
    except (OSError, ValueError) as exc:
        return False, f"no per-ONU counter sources: {exc}"
    problem, note, took = ctx.build("nh_rg_onu", files, incdirs, build_dir, {"ZMAX": ZMAX}, memory=1.0)
    if problem:
        return False, f"build of nh_rg_onu failed: {problem}"
    say(f"build of nh_rg_onu: {took:.0f} s ({note})")

    env = {"NH_SEED": str(seed),
           "PYTHONPATH": os.pathsep.join([str(HERE)] + os.environ.get("PYTHONPATH", "").split(os.pathsep))}
    done = ctx.run_tests("nh_rg_onu", build_dir, build_dir / f"run_seed{seed}",
                         [("test_rg", name) for name in tests], seed, plusargs, env)
    bad = []
    for name in tests:
        ok, msg, took = done[name]
        say(f"{'PASS' if ok else 'FAIL'} rg_unit.{name} ({took:.0f} s){'' if ok else ': ' + msg}")
        if not ok:
            bad.append(f"{name}: {msg}")
    return not bad, "; ".join(bad)
