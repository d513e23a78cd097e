"""Build nh_sc alone and run its unit tests."""

from pathlib import Path

HERE = Path(__file__).resolve().parent
TESTS = ["test_admission", "test_admission_meets_abort", "test_floor_and_cap", "test_pool_accounting", "test_soft_mark",
         "test_high_mark", "test_high_mark_after_refusals", "test_high_mark_long_load", "test_high_mark_aborted_load",
         "test_fairness", "test_fairness_quantum", "test_deficit_reset", "test_announce_cap",
         "test_announce_pool_empty", "test_announce_soft_mark", "test_announce_round_robin", "test_announce_refund",
         "test_reset_mid_traffic", "test_random_busy_line", "test_random_tight_pool", "test_random_many_onus"]
ZMAX = 64


def run(root, seed, tests=None, plusargs=(), ctx=None, build_dir=None):
    """Build, then run each test in its own process; returns (passed, message)."""
    from run import Context, python_path, run_unit, unit_sources

    env = {"NH_SEED": str(seed), "NH_ZMAX": str(ZMAX), "PYTHONPATH": python_path(HERE)}
    return run_unit(ctx or Context(1), "sc_unit", "nh_sc", lambda: unit_sources(root, "nh_sc.f", "nh_sc_sva.sv"),
                    build_dir or Path(root) / "build" / "sim_sc", {"ZMAX": ZMAX}, "test_sc", list(tests or TESTS),
                    seed, plusargs, env, memory=1.0)
