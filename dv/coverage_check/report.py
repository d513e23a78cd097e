#!/usr/bin/env python3
"""Merge the coverage of a test run and check it against the sign-off figures."""

import argparse
import csv
import fnmatch
import subprocess
import sys
from collections import defaultdict
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))

from run import CI_TESTS, KNOWN_ISSUES  # noqa: E402

THRESHOLD = 90.0
EXCLUSION_COLUMNS = ["kind", "target", "text", "reason"]
TESTS_WITHOUT_SIMULATION = ("tlm_selfcheck", "model_tests")
UNIT_MODELS = {"co_unit": "nh_co", "co_unit_full": "nh_co", "dc_unit": "nh_dc", "dc_turnaround": "nh_dc",
               "dc_turnaround_decided": "nh_dc", "sc_unit": "nh_sc", "rg_unit": "nh_rg_onu"}


class Problem(Exception):
    pass


def read_manifest(path, any_tests):
    """(tests asked for, [(model, case, folder)]) of the run that wrote the manifest."""
    if not path.is_file():
        raise Problem(f"no manifest at {path}, run make test on instrumented models first")
    asked, results, cases = [], {}, []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if words[:1] == ["tests"]:
            asked = words[1:]
        elif words[:1] == ["result"] and len(words) == 3:
            results[words[1]] = words[2]
        elif words[:1] == ["case"] and len(words) == 4:
            cases.append((words[1], words[2], Path(words[3])))
        else:
            raise Problem(f"{path.name} line {number} not understood: {line!r}")
    missing = [name for name in CI_TESTS if name not in asked]
    if missing and not any_tests:
        raise Problem(f"the run left out CI tests: {' '.join(missing)}")
    # dv/run.py writes known only for the failure that a test's listing names
    failed = [name for name, state in results.items()
              if state != "pass" and not (state == "known" and name in KNOWN_ISSUES)]
    failed += [name for name in asked if name not in results]
    if failed:
        raise Problem(f"tests failed or gave no result: {' '.join(failed)}")
    models = {model for model, _, _ in cases}
    tops = {case for model, case, _ in cases if model == "nh_top"}
    silent = [name for name in asked if name not in TESTS_WITHOUT_SIMULATION and
              (name not in tops if name.startswith("test_") else UNIT_MODELS.get(name) not in models)]
    if silent:
        raise Problem(f"no simulation recorded for: {' '.join(silent)}")
    return asked, cases


def read_exclusions(path):
    with open(path, newline="") as handle:
        reader = csv.DictReader(line for line in handle if not line.startswith("#"))
        if reader.fieldnames != EXCLUSION_COLUMNS:
            raise Problem(f"columns of {path.name} are {reader.fieldnames}, expected {EXCLUSION_COLUMNS}")
        rows = list(reader)
    for number, row in enumerate(rows, 2):
        if row["kind"] not in ("file", "line", "user", "bin"):
            raise Problem(f"{path.name} row {number}: unknown kind {row['kind']!r}")
        if not row["reason"].strip():
            raise Problem(f"{path.name} row {number}: no reason")
        row["used"] = 0
    return rows


def parse_points(dat):
    """Points of a Verilator coverage file as dicts of its keys, with the count under 'count'."""
    points = []
    lines = dat.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Problem(f"{dat} is not a Verilator coverage file")
    for number, line in enumerate(lines[1:], 2):
        if not line.startswith("C '") or "' " not in line:
            raise Problem(f"{dat} line {number} not understood: {line[:80]!r}")
        body, count = line[3:].rsplit("' ", 1)
        point = dict(field.partition("\x02")[::2] for field in body.split("\x01")[1:])
        if not {"f", "l", "page"} <= point.keys():
            raise Problem(f"{dat} line {number} has no f, l or page key")
        point["count"] = int(count)
        points.append(point)
    return points


def span(point):
    """Source lines that a point stands for, as verilator_coverage --write-info counts them."""
    lines = {int(point["l"])}
    for part in filter(None, point.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def repo_path(name):
    path = Path(name) if Path(name).is_absolute() else (ROOT / name).resolve()
    return path.relative_to(ROOT).as_posix() if path.is_relative_to(ROOT) else path.as_posix()


def unit_of(path):
    parts = path.split("/")
    return None if parts[0] != "rtl" else parts[1] if len(parts) > 2 else "top"


def verilator_coverage(args, log):
    done = subprocess.run(["verilator_coverage"] + [str(arg) for arg in args], capture_output=True, text=True)
    log.write(f"$ verilator_coverage {' '.join(str(arg) for arg in args)}\n{done.stdout}{done.stderr}")
    if done.returncode:
        raise Problem(f"verilator_coverage {args[0]} failed: {done.stderr.strip()[:200]}")


def read_bins(path):
    """Hits per (cover point, bin) of a cocotb-coverage XML file."""
    bins = defaultdict(int)
    for element in ElementTree.parse(path).getroot().iter():
        if "bin" in element.attrib:
            bins[(element.attrib["abs_name"].rsplit(".", 1)[0], element.attrib["bin"])] += int(element.attrib["hits"])
    return bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", type=Path, default=ROOT / "build" / "coverage" / "manifest.txt")
    parser.add_argument("--exclusions", type=Path, default=HERE / "exclusions.csv")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--any-tests", action="store_true", help="accept a run of other tests than the CI list")
    args = parser.parse_args()
    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    try:
        asked, cases = read_manifest(args.manifest, args.any_tests)
        exclusions = read_exclusions(args.exclusions)
    except (OSError, Problem) as exc:
        print(f"coverage: {exc}")
        return 1

    # coverage files of every simulated test case
    failures = [f"no coverage file from {model} {case}" for model, case, folder in cases
                if not (folder / "coverage.dat").is_file()]
    dats = [folder / "coverage.dat" for _, _, folder in cases if (folder / "coverage.dat").is_file()]
    xmls = [folder / "coverage_top.xml" for _, _, folder in cases if (folder / "coverage_top.xml").is_file()]
    without_xml = [case for model, case, folder in cases if model == "nh_top" and
                   (folder / "coverage.dat").is_file() and not (folder / "coverage_top.xml").is_file()]
    print(f"coverage of {len(cases)} simulations from {len(asked)} tests, {len(xmls)} with cover points")
    if failures or not dats:
        for text in failures or ["no coverage files"]:
            print(f"FAIL {text}")
        return 1

    # merge, annotate and write the lcov file
    # We read every file first, because verilator_coverage skips a line that it cannot read.
    merged = out / "merged.dat"
    try:
        for dat in dats:
            parse_points(dat)
        with open(out / "verilator_coverage.log", "w") as log:
            verilator_coverage(["--write", merged] + dats, log)
            verilator_coverage(["--write-info", out / "merged.info", merged], log)
            verilator_coverage(["--annotate", out / "annotated", "--annotate-all", "--annotate-min", "1", merged], log)
        points = parse_points(merged)
    except (OSError, Problem) as exc:
        print(f"FAIL coverage: {exc}")
        return 1

    sources = {}

    def text_at(path, number):
        return sources[path][number - 1].strip() if sources.get(path) else None

    def excluded(kind, path=None, number=None, name=None, label=None):
        for row in exclusions:
            if row["kind"] == "file":
                hit = kind == "line" and fnmatch.fnmatch(path, row["target"])
            elif row["kind"] == "bin":
                hit = kind == "bin" and (name, label) == (row["target"], row["text"])
            else:
                hit = row["kind"] == kind and (path == row["target"] if kind == "line" else
                                               fnmatch.fnmatch(path, row["target"])) and \
                    text_at(path, number) == row["text"]
            if hit:
                row["used"] += 1
                return row
        return None

    # RTL lines, branches and user points per source file, instances merged
    lines = defaultdict(lambda: defaultdict(int))
    branches, users = defaultdict(int), defaultdict(int)
    outside = set()
    for point in points:
        path = repo_path(point["f"])
        if unit_of(path) is None:
            if not excluded("line", path):
                outside.add(path)
            continue
        if path not in sources:
            source = ROOT / path
            sources[path] = source.read_text().splitlines() if source.is_file() else None
        kind = point["page"].split("/")[0]
        where = (path, int(point["l"]), point.get("n", ""), point.get("o", ""))
        if kind in ("v_line", "v_branch"):
            for number in span(point):
                lines[path][number] = max(lines[path][number], point["count"])
            if kind == "v_branch":
                branches[where] += point["count"]
        elif kind == "v_user":
            users[where] += point["count"]
        else:
            failures.append(f"coverage point of unknown kind {point['page']} at {path}:{point['l']}")
    failures += [f"coverage points in {path}, outside rtl/" for path in sorted(outside)]
    failures += [f"{path} has coverage points but is not in the tree" for path, text in sources.items() if text is None]

    # A line exclusion covers every line of the points that start on it.
    dropped = defaultdict(set)
    for point in points:
        path = repo_path(point["f"])
        if path in sources and point["page"].split("/")[0] in ("v_line", "v_branch") and \
                excluded("line", path, int(point["l"])):
            dropped[path] |= span(point)
    figures = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = defaultdict(list)
    for path, counts in sorted(lines.items()):
        for number, count in sorted(counts.items()):
            if number not in dropped[path]:
                figures[unit_of(path)][0] += count > 0
                figures[unit_of(path)][1] += 1
                if not count:
                    uncovered[path].append(f"line {number}: {text_at(path, number)}")
    for (path, number, column, label), count in sorted(branches.items()):
        if number not in dropped[path]:
            figures[unit_of(path)][2] += count > 0
            figures[unit_of(path)][3] += 1
            if not count:
                uncovered[path].append(f"branch {number}:{label or column}: {text_at(path, number)}")

    # report per unit and in total
    print(f"{'unit':8} {'lines':>17} {'branches':>17}")
    total = [0, 0, 0, 0]
    for unit in sorted(figures) + ["total"]:
        hit_lines, all_lines, hit_branches, all_branches = figures[unit] if unit != "total" else total
        low = min(percent(hit_lines, all_lines), percent(hit_branches, all_branches)) < THRESHOLD
        print(f"{unit:8} {hit_lines:5}/{all_lines:5} {percent(hit_lines, all_lines):5.1f} % "
              f"{hit_branches:5}/{all_branches:5} {percent(hit_branches, all_branches):5.1f} %"
              f"{' (under 90 %)' if low and unit != 'total' else ''}")
        total = [a + b for a, b in zip(total, figures[unit])] if unit != "total" else total
    for name, hit, count in (("line", *total[:2]), ("branch", *total[2:])):
        if percent(hit, count) < THRESHOLD:
            failures.append(f"{name} coverage {percent(hit, count):.1f} % is under {THRESHOLD:.0f} %")

    # Lines are listed before branches in each file.
    with open(out / "uncovered.txt", "w") as listing:
        for path in sorted(uncovered):
            listing.write(f"{path}\n" + "".join(f"  {entry}\n" for entry in uncovered[path]))
    print(f"uncovered lines and branches per file in {out / 'uncovered.txt'}, "
          f"annotated sources in {out / 'annotated'}")

    # cover properties of the checkers
    for (path, number, column, label), count in sorted(users.items()):
        row = None if count else excluded("user", path, number)
        state = "hit" if count else f"excluded: {row['reason']}" if row else "NOT HIT"
        print(f"cover property {path}:{number}: {count} ({state})")
        if not count and not row:
            failures.append(f"cover property at {path}:{number} not hit")

    # cover points of the test plan, merged by cocotb-coverage and checked against the sum of the files
    if not xmls:
        failures.append("no cover-point file from any top-level test")
    else:
        bins = {}
        try:
            from cocotb_coverage.coverage import merge_coverage

            merge_coverage(lambda text: None, str(out / "cover_points.xml"), *[str(path) for path in xmls])
            bins = read_bins(out / "cover_points.xml")
            summed = defaultdict(int)
            for path in xmls:
                for key, count in read_bins(path).items():
                    summed[key] += count
            if bins != summed:
                failures.append("merged cover points differ from the sum of the tests' files")
        except (OSError, ElementTree.ParseError, KeyError, ValueError) as exc:
            failures.append(f"cover points: {exc}")
        by_point = defaultdict(list)
        for (name, label), count in bins.items():
            by_point[name].append((label, count))
        for name in sorted(by_point):
            missed = [label for label, count in by_point[name] if not count]
            print(f"cover point {name}: {len(by_point[name]) - len(missed)} of {len(by_point[name])} bins hit")
            for label in missed:
                row = excluded("bin", name=name, label=label)
                if row:
                    print(f"  bin {label} not hit, listed: {row['reason']}")
                else:
                    failures.append(f"cover point {name} bin {label} not hit")
        if without_xml:
            print(f"top-level tests that sample no cover points: {' '.join(sorted(without_xml))}")

    # exclusions in use
    for row in exclusions:
        print(f"excluded {row['kind']} {row['target']} {row['text']!r}: {row['reason']} (points: {row['used']})")
        if not row["used"]:
            failures.append(f"exclusion {row['kind']} {row['target']} {row['text']!r} matches nothing")

    for text in failures:
        print(f"FAIL {text}")
    print("coverage " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
