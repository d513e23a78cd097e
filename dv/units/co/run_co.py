"""Build nh_co alone and run its unit tests; the full run measures delineation over 10,000 bursts."""

from pathlib import Path

SHORT = {"NH_CO_BURSTS": "500", "NH_CO_WINDOWS": "500"}
FULL = {"NH_CO_BURSTS": "10000", "NH_CO_WINDOWS": "10000"}
TESTS = ["test_co_rules", "test_co_delineation", "test_co_zero_words"]


def sources(root):
    from run import expand

    rtl = root / "rtl"
    files, incdirs = expand(rtl / "nh_co.f", [], [rtl / "include"])
    checker = rtl / "sva" / "nh_co_sva.sv"
    if checker.exists():
        files.append(checker)
    return files, incdirs


def run(root, seed, full=False, plusargs=(), ctx=None, build_dir=None):
    """Build and run each test in its own process; returns (passed, message)."""
    from run import Context, say

    ctx = ctx or Context(1)
    root = Path(root)
    build_dir = Path(build_dir or root / "build" / "sim_co").resolve()
    try:
        files, incdirs = sources(root)
    except (OSError, ValueError) as exc:
        return False, f"no correlator sources: {exc}"
    problem, note, took = ctx.build("nh_co", files, incdirs, build_dir, {"ZMAX": 64})
    if problem:
        return False, f"build of nh_co failed: {problem}"
    say(f"build of nh_co: {took:.0f} s ({note})")

    run_dir = build_dir / ("run_full" if full else "run")
    env = dict(FULL if full else SHORT, NH_SEED=str(seed), NH_CO_REPORT=str(run_dir / "delineation.txt"))
    done = ctx.run_tests("nh_co", build_dir, run_dir, [("test_co", name) for name in TESTS], seed, plusargs, env)
    report = run_dir / "delineation.txt"
    line = report.read_text().strip() if report.exists() else "no delineation figure"
    say(f"nh_co: run {max(d[2] for d in done.values()):.0f} s; {line}")
    bad = [f"{name}: {msg}" for name, (ok, msg, _) in done.items() if not ok]
    return not bad, "; ".join(bad)
