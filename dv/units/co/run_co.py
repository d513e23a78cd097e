"""Build nh_co alone and run its unit tests; the full run measures delineation over 10,000 bursts."""

from pathlib import Path

SHORT = {"NH_CO_BURSTS": "500", "NH_CO_WINDOWS": "500"}
FULL = {"NH_CO_BURSTS": "10000", "NH_CO_WINDOWS": "10000"}
TESTS = ["test_co_rules", "test_co_delineation", "test_co_zero_words"]


def run(root, seed, full=False, plusargs=(), ctx=None, build_dir=None):
    """Build and run each test in its own process; returns (passed, message)."""
    from run import Context, run_unit, say, unit_sources

    build_dir = Path(build_dir or Path(root) / "build" / "sim_co").resolve()
    run_dir = build_dir / ("run_full" if full else "run")
    report = run_dir / "delineation.txt"
    env = dict(FULL if full else SHORT, NH_SEED=str(seed), NH_CO_REPORT=str(report))
    outcome = run_unit(ctx or Context(1), "co_unit", "nh_co", lambda: unit_sources(root, "nh_co.f", "nh_co_sva.sv"),
                       build_dir, {"ZMAX": 64}, "test_co", TESTS, seed, plusargs, env, run_dir=run_dir)
    say(f"nh_co: {report.read_text().strip() if report.exists() else 'no delineation figure'}")
    return outcome
