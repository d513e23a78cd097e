"""Build nh_co alone and run its unit tests; the full run measures delineation over 10,000 bursts."""

import time
from pathlib import Path

SHORT = {"NH_CO_BURSTS": "500", "NH_CO_WINDOWS": "500"}
FULL = {"NH_CO_BURSTS": "10000", "NH_CO_WINDOWS": "10000"}


def sources(root):
    from run import expand

    rtl = root / "rtl"
    listed = rtl / "nh_co.f"
    if listed.exists():
        return expand(listed, [], [rtl / "include"])
    files = sorted((rtl / "co").glob("*.v")) + sorted((rtl / "common").glob("*.v"))
    return files, [rtl / "include"]


def run(root, seed, full=False, plusargs=()):
    from run import make_runner, results, verilator_args

    root = Path(root)
    build_dir = root / "build" / "sim_co"
    runner = make_runner()
    start = time.time()
    try:
        files, incdirs = sources(root)
        build_dir.mkdir(parents=True, exist_ok=True)
        runner.build(hdl_toplevel="nh_co", build_dir=build_dir, sources=files, parameters={"ZMAX": 64},
                     build_args=verilator_args(incdirs), timescale=("1ns", "1ps"),
                     log_file=build_dir / "build.log")
    except (RuntimeError, SystemExit, OSError, ValueError) as exc:
        return False, f"build of nh_co failed: {exc}"
    built = time.time() - start
    env = dict(FULL if full else SHORT)
    env["NH_SEED"] = str(seed)
    test_dir = build_dir / ("run_full" if full else "run")
    env["NH_CO_REPORT"] = str(test_dir / "delineation.txt")
    xml = test_dir / "results.xml"
    start = time.time()
    try:
        runner.test(test_module="test_co", hdl_toplevel="nh_co", seed=seed, plusargs=list(plusargs),
                    extra_env=env, build_dir=build_dir, test_dir=test_dir, results_xml=str(xml),
                    log_file=test_dir / "sim.log")
    except (RuntimeError, SystemExit) as exc:
        return False, f"simulation ended abnormally: {exc}"
    cases = results(xml)
    report = test_dir / "delineation.txt"
    line = report.read_text().strip() if report.exists() else "no delineation figure"
    print(f"nh_co: build {built:.0f} s, run {time.time() - start:.0f} s; {line}")
    bad = [f"{name}: {msg}" for name, ok, msg in cases if not ok]
    if len(cases) != 2:
        return False, f"{len(cases)} of 2 unit tests reported"
    return not bad, "; ".join(bad)
