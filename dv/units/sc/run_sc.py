"""Build nh_sc alone and run its unit tests."""

import os
from pathlib import Path

HERE = Path(__file__).resolve().parent
TESTS = ["test_admission", "test_admission_meets_abort", "test_floor_and_cap", "test_pool_accounting",
         "test_soft_mark", "test_high_mark", "test_high_mark_after_refusals", "test_fairness",
         "test_fairness_quantum", "test_deficit_reset", "test_announce_cap", "test_announce_pool_empty",
         "test_announce_soft_mark", "test_announce_round_robin", "test_announce_refund", "test_reset_mid_traffic",
         "test_random_busy_line", "test_random_tight_pool", "test_random_many_onus"]
ZMAX = 64


def sources(root):
    from run import expand

    rtl = Path(root) / "rtl"
    files, incdirs = expand(rtl / "nh_sc.f", [], [rtl / "include"])
    checker = rtl / "sva" / "nh_sc_sva.sv"
    if checker.exists():
        files.append(checker)
    return files, incdirs


def run(root, seed, tests=None, plusargs=(), ctx=None, build_dir=None):
    """Build, then run each test in its own process; returns (passed, message)."""
    from run import Context, say

    ctx = ctx or Context(len(os.sched_getaffinity(0)))
    root = Path(root)
    tests = list(tests or TESTS)
    build_dir = Path(build_dir or root / "build" / "sim_sc").resolve()
    try:
        files, incdirs = sources(root)
    except (OSError, ValueError) as exc:
        return False, f"no scheduler sources: {exc}"
    problem, note, took = ctx.build("nh_sc", files, incdirs, build_dir, {"ZMAX": ZMAX}, memory=1.0)
    if problem:
        return False, f"build of nh_sc failed: {problem}"
    say(f"build of nh_sc: {took:.0f} s ({note})")

    env = {"NH_SEED": str(seed), "NH_ZMAX": str(ZMAX),
           "PYTHONPATH": os.pathsep.join([str(HERE)] + os.environ.get("PYTHONPATH", "").split(os.pathsep))}
    done = ctx.run_tests("nh_sc", build_dir, build_dir / f"run_seed{seed}", [("test_sc", name) for name in tests],
                         seed, plusargs, env)
    bad = []
    for name in tests:
        ok, msg, took = done[name]
        say(f"{'PASS' if ok else 'FAIL'} sc_unit.{name} ({took:.0f} s){'' if ok else ': ' + msg}")
        if not ok:
            bad.append(f"{name}: {msg}")
    return not bad, "; ".join(bad)
