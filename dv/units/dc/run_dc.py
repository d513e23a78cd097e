#!/usr/bin/env python3
"""Build nh_dc alone with Verilator at ZMAX=64 (unless told otherwise) and run its unit tests."""

import argparse
import os
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
TESTS = ["test_codes_and_sizes", "test_slot_reuse", "test_mixed_lifting_sizes", "test_abort",
         "test_reset_mid_traffic", "test_aborted_pop_keeps_mark", "test_abort_train_unload_queue"]
UNIT_LISTS = ("nh_dc.f", "nh_ct.f")


def file_list(root):
    """Sources and include folders for nh_dc alone, taken from rtl/nh_top.f.

    We keep the shared files that nh_top.f names directly and follow only the
    unit lists of the decoder and of the code table, whose rotator the
    decoder instantiates. A relative entry is resolved against its list's
    folder, as Verilator's -F does.
    """
    sources, includes = [], []

    def read(listed):
        for line in listed.read_text().splitlines():
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("+incdir+"):
                folder = (listed.parent / line[len("+incdir+"):]).resolve()
                if folder not in includes:
                    includes.append(folder)
            elif line.startswith(("-F ", "-f ")):
                sub = (listed.parent / line[3:].strip()).resolve()
                if sub.name in UNIT_LISTS:
                    read(sub)
            elif not line.endswith("nh_top.v"):
                path = (listed.parent / line).resolve()
                if not path.exists():
                    raise FileNotFoundError(f"{line} named in {listed.name} does not exist")
                sources.append(path)

    read(Path(root) / "rtl" / "nh_top.f")
    if not any(src.name == "nh_dc.v" for src in sources):
        raise FileNotFoundError("rtl/nh_top.f does not lead to nh_dc.v")
    checker = Path(root) / "rtl" / "sva" / "nh_dc_sva.sv"
    if checker.exists():
        sources.append(checker)
    return sources, includes


def run(root, seed, tests=None, plusargs=(), zmax=64, build_dir=None, ctx=None):
    """Build, then run each test in its own process; returns (passed, message)."""
    sys.path.insert(0, str(Path(root) / "dv"))
    from run import Context, python_path, run_unit

    env = {"NH_SEED": str(seed), "NH_ZMAX": str(zmax), "PYTHONPATH": python_path(HERE, ROOT / "dv" / "model")}
    return run_unit(ctx or Context(len(os.sched_getaffinity(0))), "dc_unit", "nh_dc", lambda: file_list(root),
                    build_dir or Path(root) / "build" / f"sim_dc_zmax{zmax}", {"ZMAX": zmax}, "test_dc",
                    list(tests or TESTS), seed, plusargs, env)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tests", nargs="*", default=None)
    parser.add_argument("--zmax", type=int, default=64)
    parser.add_argument("--build-dir", type=Path, help="build folder, build/sim_dc_zmax<ZMAX> by default")
    args = parser.parse_args()
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{max(args.seed, 1)}"]
    ok, message = run(ROOT, args.seed, args.tests, plusargs, args.zmax, args.build_dir)
    if not ok:
        print(f"FAIL dc_unit: {message}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
