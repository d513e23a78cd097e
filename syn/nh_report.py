#!/usr/bin/env python3
"""Print cell, flop and macro counts, setup and hold slack per corner and run times
from the flow's synthesis reports, or with --release the recovery and removal
slack of each reset release register of nh_top."""

import argparse
import re
import sys
from pathlib import Path

STAT = "synth_stat.txt"
# syn/nh_sta.tcl keeps the flow's report name for the setup corner
SETUP_CORNER = "WC"
CORNERS = ("WC", "BC")
TIMING = {"WC": "1_Post_synthesis.rpt", "BC": "1_Post_synthesis_BC.rpt"}
SYNTH_LOGS = ("1_1_yosys_canonicalize.log", "1_2_yosys.log")
# the database step, which a design over black boxes does not run
ODB_LOG = "1_synth.log"
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)", re.M)

FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
MACRO = re.compile(r"^fake")
STDCELL = re.compile(r"_ASAP7_")
COUNT = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    return path.read_text()


def stat_section(text, path):
    # A kept hierarchy ends in its own summary, a flat design has one module
    sections = re.split(r"^=== (.+) ===$", text, flags=re.M)
    named = dict(zip(sections[1::2], sections[2::2]))
    if "design hierarchy" in named:
        return named["design hierarchy"]
    if len(named) == 1:
        return next(iter(named.values()))
    raise ReportError(f"{path}: no design hierarchy section")


def cell_figures(path, designs):
    # The cell list runs from the cells total to the submodules or a blank line
    lines = stat_section(read(path), path).splitlines()
    starts = [n for n, line in enumerate(lines) if re.match(r"^\s+\d+\s+\S+\s+cells$", line)]
    if len(starts) != 1:
        raise ReportError(f"{path}: no cell count")
    total = int(lines[starts[0]].split()[0])

    figures = {"cells": 0, "flops": 0, "macros": 0, "boxes": {}}
    for line in lines[starts[0] + 1:]:
        if not line.strip() or re.match(r"^\s+\d+\s+\S+\s+submodules$", line):
            break
        found = COUNT.match(line)
        if not found:
            raise ReportError(f"{path}: unparsed line '{line.strip()}'")
        count, name = int(found.group(1)), found.group(3)
        if name in designs:
            figures["boxes"][name] = count
            continue
        if not (STDCELL.search(name) or MACRO.match(name)):
            raise ReportError(f"{path}: unmapped cell {name}")
        figures["cells"] += count
        if FLOP.match(name):
            figures["flops"] += count
        elif MACRO.match(name):
            figures["macros"] += count

    if figures["cells"] + sum(figures["boxes"].values()) != total:
        raise ReportError(f"{path}: cell list does not add up to {total}")
    return figures


def timing_sections(text):
    parts = re.split(r"^={20,}\n(.+)\n-{20,}\n", text, flags=re.M)
    return {title.strip(): body for title, body in zip(parts[1::2], parts[2::2])}


def section(sections, key, path):
    for title, body in sections.items():
        if title.endswith(key):
            return body
    raise ReportError(f"{path}: section '{key}' missing")


def check_slack(sections, key, path):
    body = section(sections, key, path)
    start = re.search(r"^Startpoint: (\S+)", body, flags=re.M)
    end = re.search(r"^Endpoint: (\S+)", body, flags=re.M)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", body, flags=re.M)
    if not (start and end and slack):
        raise ReportError(f"{path}: path of '{key}' not parsed")
    return start.group(1), end.group(1), float(slack.group(1))


def corner_timing(path, corner):
    # Every report of syn/nh_sta.tcl names its corner in a section of its own
    sections = timing_sections(read(path))
    found = re.search(r"^Corner: (\S+)", section(sections, "Post synthesis corner", path),
                      flags=re.M)
    if not found or found.group(1) != corner:
        raise ReportError(f"{path}: report is not of corner {corner}")
    start, end, setup = check_slack(sections, "report_checks -path_delay max", path)
    hold = check_slack(sections, "report_checks -path_delay min", path)[2]
    return {"start": start, "end": end, "setup": setup, "hold": hold}


def elapsed(path):
    # the run time at the end of a flow log or an OpenSTA log, in seconds
    found = ELAPSED.findall(path.read_text(errors="replace")) if path.is_file() else []
    if not found:
        return None
    hours, minutes, seconds = found[-1]
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)


def run_times(directory):
    # Synthesis is the flow's Yosys steps and its database step where that
    # ran. Timing is the newest OpenSTA run of each corner, whose log stem
    # names its steps and corner.
    logs = directory.parents[3] / "logs" / directory.relative_to(directory.parents[2])
    synth = [elapsed(logs / name) for name in SYNTH_LOGS]
    if (logs / ODB_LOG).is_file():
        synth.append(elapsed(logs / ODB_LOG))
    sta = []
    for corner in CORNERS:
        runs = sorted(logs.glob(f"1_3_sta_*_{corner}.log"), key=lambda log: log.stat().st_mtime)
        sta.append(elapsed(runs[-1]) if runs else None)
    return {"synth_s": None if None in synth else sum(synth),
            "sta_s": None if None in sta else sum(sta)}


def instances(rows, top, path):
    # A black box count in a design's netlist multiplies the instances of that design
    counts = {top: 1}
    pending = [top]
    while pending:
        parent = pending.pop()
        for child, count in rows[parent]["boxes"].items():
            if child not in rows:
                raise ReportError(f"{path}: no report for black box {child}")
            counts[child] = counts.get(child, 0) + count * counts[parent]
            pending.append(child)
    missing = sorted(set(rows) - set(counts))
    if missing:
        raise ReportError(f"{path}: not instanced under {top}: {', '.join(missing)}")
    return counts


def subtree(rows, counts, design, key):
    return rows[design][key] + sum(count * subtree(rows, counts, child, key)
                                   for child, count in rows[design]["boxes"].items())


RELEASE = re.compile(r"^release (\S+) setup (\S+) hold (\S+) recovery (\S+) removal (\S+) "
                     r"arrival_max (\S+) arrival_min (\S+)$", re.M)


def slack_value(text, path):
    if text == "none":
        return None
    try:
        return float(text)
    except ValueError as error:
        raise ReportError(f"{path}: unparsed slack '{text}'") from error


def release_timing(directory, units):
    # Each named unit and nh_top's own flops (top) need a release register
    # whose data path from the synchronizer is timed. The register of top
    # must reach its flops with timed recovery and removal, and a unit's must
    # reach the unit's rst_n within the budget of the unit's own run.
    failures = []
    for corner in CORNERS:
        path = directory / TIMING[corner]
        sections = timing_sections(read(path))
        found = re.search(r"^Corner: (\S+)", section(sections, "Post synthesis corner", path),
                          flags=re.M)
        if not found or found.group(1) != corner:
            raise ReportError(f"{path}: report is not of corner {corner}")
        body = section(sections, "Post synthesis recovery and removal", path)
        checks = re.search(r"^recovery removal checks (\d+)$", body, flags=re.M)
        if not checks or checks.group(1) != "1":
            raise ReportError(f"{path}: recovery and removal checks are off")
        budget = re.search(r"^unit budget max (\S+) min (\S+)$", body, flags=re.M)
        lines = RELEASE.findall(body)
        if not budget or not lines:
            raise ReportError(f"{path}: no release registers")
        if len(lines) != len(re.findall(r"^release ", body, flags=re.M)):
            raise ReportError(f"{path}: unparsed release register line")
        budget_max, budget_min = float(budget.group(1)), float(budget.group(2))

        found_units = [line[0] for line in lines]
        for unit in list(units) + ["top"]:
            if found_units.count(unit) != 1:
                failures.append(f"{corner}: {found_units.count(unit)} release registers of {unit}")
        for unit, *figures in lines:
            setup, hold, recovery, removal, late, early = (slack_value(text, path) for text in figures)
            print(f"{corner} {unit:<4} setup {figures[0]:>8} hold {figures[1]:>8} "
                  f"recovery {figures[2]:>8} removal {figures[3]:>8} "
                  f"arrival {figures[4]:>7} / {figures[5]:>7}")
            checked = [("setup", setup), ("hold", hold)]
            if unit == "top":
                checked += [("recovery", recovery), ("removal", removal)]
            else:
                if late is None or early is None:
                    failures.append(f"{corner}: release of {unit} does not reach u_{unit}/rst_n")
                else:
                    if late > budget_max:
                        failures.append(f"{corner}: u_{unit}/rst_n arrives at {late} ps, "
                                        f"past the budget of {budget_max} ps")
                    if early < budget_min:
                        failures.append(f"{corner}: u_{unit}/rst_n arrives at {early} ps, "
                                        f"before the hold budget of {budget_min} ps")
            for check, slack in checked:
                if slack is None:
                    failures.append(f"{corner}: release of {unit} {check} untimed")
                elif slack < 0:
                    failures.append(f"{corner}: release of {unit} {check} slack {slack} ps")
            if unit != "top" and None not in (recovery, removal) and min(recovery, removal) < 0:
                failures.append(f"{corner}: release of {unit} recovery or removal slack negative")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", nargs="+", type=Path,
                        help="flow report directory of one design, named DESIGN_zZMAX")
    parser.add_argument("--top", help="design whose black boxes give the instance counts")
    parser.add_argument("--release", nargs="+", metavar="UNIT",
                        help="check the release register of each unit in the one report directory")
    args = parser.parse_args()

    if args.release:
        if len(args.reports) != 1:
            parser.error("--release takes one report directory")
        try:
            failures = release_timing(args.reports[0], args.release)
        except ReportError as error:
            failures = [str(error)]
        for failure in failures:
            print(f"fail: {failure}")
        return 1 if failures else 0

    names = {directory: directory.parent.name.rsplit("_z", 1)[0] for directory in args.reports}
    designs = set(names.values())
    rows = {}
    failed = False
    for directory, name in names.items():
        try:
            rows[name] = cell_figures(directory / STAT, designs)
        except ReportError as error:
            print(f"error: {error}", file=sys.stderr)
            failed = True
            continue
        # a design without timing keeps its cell figures for the totals
        rows[name].update(start="-", end="-")
        for corner in CORNERS:
            try:
                timing = corner_timing(directory / TIMING[corner], corner)
            except ReportError as error:
                print(f"error: {error}", file=sys.stderr)
                rows[name].update({f"{corner}_setup": None, f"{corner}_hold": None})
                failed = True
                continue
            rows[name].update({f"{corner}_setup": timing["setup"], f"{corner}_hold": timing["hold"]})
            if corner == SETUP_CORNER:
                rows[name].update(start=timing["start"], end=timing["end"])
        rows[name].update(run_times(directory))

    counts = {}
    if args.top and len(rows) == len(names):
        try:
            counts = instances(rows, args.top, args.reports[0])
        except ReportError as error:
            print(f"error: {error}", file=sys.stderr)
            failed = True

    def number(value, form):
        return "-" if value is None else format(value, form)

    def minutes(seconds):
        return number(None if seconds is None else seconds / 60, ".1f")

    slack_titles = [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")]
    print(f"{'design':<14} {'inst':>5} {'cells':>9} {'cells x inst':>12} {'flops':>8} {'macros':>6} "
          + " ".join(f"{title:>9}" for title in slack_titles)
          + f" {'syn min':>7} {'sta min':>7}  worst {SETUP_CORNER} setup path")
    for name, row in rows.items():
        count = counts.get(name)
        slacks = [row.get(f"{corner}_{check}") for corner in CORNERS for check in ("setup", "hold")]
        print(f"{name:<14} {count if count else '-':>5} {row['cells']:>9} "
              f"{row['cells'] * count if count else '-':>12} {row['flops']:>8} {row['macros']:>6} "
              + " ".join(f"{number(slack, '.1f'):>9}" for slack in slacks)
              + f" {minutes(row['synth_s']):>7} {minutes(row['sta_s']):>7}"
              f"  {row['start']} -> {row['end']}")

    # totals of every design that holds black boxes, its own logic included
    for name in rows:
        if counts and rows[name]["boxes"]:
            print(f"{'total ' + name:<14} {'':>5} {'':>9} "
                  f"{subtree(rows, counts, name, 'cells'):>12} "
                  f"{subtree(rows, counts, name, 'flops'):>8} "
                  f"{subtree(rows, counts, name, 'macros'):>6}")
    times = [row[key] for row in rows.values() for key in ("synth_s", "sta_s")]
    if None in times:
        print("run time: some logs hold no elapsed time")
    else:
        print(f"run time: {sum(times) / 3600:.2f} h, every design synthesized and timed once in turn")
    slacks = [row.get(f"{corner}_{check}") for row in rows.values()
              for corner in CORNERS for check in ("setup", "hold")]
    negative = [slack for slack in slacks if slack is not None and slack < 0]
    if negative:
        print(f"negative slack: {len(negative)} of {len(slacks)} checks, worst {min(negative):.1f} ps")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
