"""Unit tests of the per-ONU counters: fields, saturation and event storms."""

from pathlib import Path

HERE = Path(__file__).resolve().parent
TESTS = ["test_onu_fields", "test_onu_corr_saturates", "test_onu_storm"]
ZMAX = 64
KEEP = {"nh_rg_onu.v", "nh_rg_field.v", "nh_ram_sp.v", "nh_ram_1r1w.v", "nh_fifo.v"}


def run(root, seed, tests=None, plusargs=(), ctx=None, build_dir=None):
    """Build nh_rg_onu, then run each test in its own process; returns (passed, message)."""
    from run import Context, python_path, run_unit, unit_sources

    env = {"NH_SEED": str(seed), "PYTHONPATH": python_path(HERE)}
    return run_unit(ctx or Context(1), "rg_unit", "nh_rg_onu",
                    lambda: unit_sources(root, "nh_top.f", "nh_rg_sva.sv", KEEP),
                    build_dir or Path(root) / "build" / "sim_rg_onu", {"ZMAX": ZMAX}, "test_rg",
                    list(tests or TESTS), seed, plusargs, env, memory=1.0)
