#!/usr/bin/env python3
"""Print cells, area, macros, setup, hold, recovery and removal slack per
corner, router DRC count and unrouted nets of each finished layout, and fail
on a missing figure, a port without drive or load, an output that holds for
less than the inputs' hold credit, or a failed check."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
# written by syn/nh_corners.tcl after the flow's final report
CORNER_REPORT = "6_finish_corners.rpt"
ROUTE_METRICS = "5_2_route.json"
ROUTE_DRC_METRIC = "detailedroute__route__drc_errors"
ROUTE_DRC_REPORT = "5_route_drc.rpt"
FINISH_METRICS = "6_report.json"
PORTS_LISTED = 8


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    return path.read_text(errors="replace")


def sections(text):
    parts = re.split(r"^={20,}\n(.+)\n-{20,}\n", text, flags=re.M)
    return {title.strip(): body for title, body in zip(parts[1::2], parts[2::2])}


def section(found, title, path):
    if title not in found:
        raise ReportError(f"{path}: section '{title}' missing")
    return found[title]


def worst_slack(body, corner, title, path):
    # one path per path group, each naming its corner
    slacks = [float(value) for value in
              re.findall(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", body, flags=re.M)]
    named = re.findall(r"^Corner: (\S+)", body, flags=re.M)
    if not slacks or len(named) != len(slacks):
        raise ReportError(f"{path}: no path parsed in '{title}'")
    if set(named) != {corner}:
        raise ReportError(f"{path}: '{title}' reports corner {', '.join(sorted(set(named)))}")
    return min(slacks)


def figure(body, name, path, kind=int):
    found = re.search(rf"^{name} (\S+)", body, flags=re.M)
    if not found:
        raise ReportError(f"{path}: no figure '{name}'")
    try:
        return kind(found.group(1))
    except ValueError as error:
        raise ReportError(f"{path}: figure '{name}': {error}") from error


def reset_timing(body, path, title):
    """Worst recovery and removal slack, or None for a design without
    asynchronous reset pins."""
    if figure(body, "recovery removal checks", path) != 1:
        raise ReportError(f"{path}: recovery and removal checks are off in '{title}'")
    pins = figure(body, "asynchronous pins", path)
    if pins == 0:
        if figure(body, "reset port", path):
            raise ReportError(f"{path}: rst_n is a port but no asynchronous pin was found")
        return None, None
    slacks = []
    for check in ("recovery", "removal"):
        timed = figure(body, f"{check} timed pins", path)
        if timed != pins:
            raise ReportError(f"{path}: {check} timed at {timed} of {pins} asynchronous pins")
        slacks.append(figure(body, f"{check} slack", path, float))
    return tuple(slacks)


def route_drc(logs, reports):
    path = logs / ROUTE_METRICS
    try:
        metrics = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    if ROUTE_DRC_METRIC not in metrics:
        raise ReportError(f"{path}: metric {ROUTE_DRC_METRIC} missing")
    count = int(metrics[ROUTE_DRC_METRIC])

    # The router writes its violation list only when it has one
    listed = reports / ROUTE_DRC_REPORT
    if listed.is_file():
        entries = len(re.findall(r"^\s*violation type", read(listed), flags=re.M))
        if entries != count:
            raise ReportError(f"{listed}: {entries} violations against {count} in {path}")
    return count


def module_row(work, design):
    reports = work / "reports" / "asap7" / design / "base"
    logs = work / "logs" / "asap7" / design / "base"
    read(logs / FINISH_METRICS)

    path = reports / CORNER_REPORT
    found = sections(read(path))
    row = {}
    for corner in CORNERS:
        for check, delay in (("setup", "max"), ("hold", "min")):
            title = f"finish {corner} report_checks -path_delay {delay}"
            row[f"{corner} {check}"] = worst_slack(section(found, title, path), corner, title, path)
        title = f"finish {corner} recovery and removal"
        row[f"{corner} recovery"], row[f"{corner} removal"] = reset_timing(
            section(found, title, path), path, title)
    ports = section(found, "finish port drive and load", path)
    row["undriven"] = figure(ports, "undriven inputs", path)
    row["unloaded"] = figure(ports, "unloaded outputs", path)
    row["output hold"] = figure(ports, "output hold", path, float)
    row["input hold"] = figure(ports, "input hold credit", path, float)
    for kind in ("undriven", "unloaded"):
        listed = re.findall(rf"^{kind} (\S+)$", ports, flags=re.M)
        if len(listed) != row[kind]:
            raise ReportError(f"{path}: {len(listed)} {kind} ports listed against {row[kind]}")
        row[f"{kind} ports"] = listed
    cells = section(found, "finish cells", path)
    row["cells"] = figure(cells, "cells", path)
    row["macros"] = figure(cells, "macros", path)
    row["area"] = figure(cells, "area", path, float)
    row["unrouted"] = figure(section(found, "finish unrouted nets", path), "unrouted nets", path)
    row["drc"] = route_drc(logs, reports)
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("modules", nargs="+")
    parser.add_argument("--work", type=Path, required=True, help="WORK_HOME of the layout runs")
    parser.add_argument("--zmax", type=int, required=True)
    args = parser.parse_args()

    slacks = [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")]
    resets = [f"{corner} {check}" for corner in CORNERS for check in ("recovery", "removal")]
    print(f"{'module':<14} {'cells':>8} {'area um2':>10} {'macros':>6} "
          + " ".join(f"{title:>9}" for title in slacks + resets)
          + f" {'DRC':>5} {'unrouted':>8} {'undriven':>8} {'unloaded':>8}")
    failures = []
    for module in args.modules:
        try:
            row = module_row(args.work, f"{module}_z{args.zmax}")
        except ReportError as error:
            print(f"{module:<14} missing: {error}")
            failures.append(f"{module}: missing figure")
            continue
        print(f"{module:<14} {row['cells']:>8} {row['area']:>10.1f} {row['macros']:>6} "
              + " ".join(f"{'-' if row[title] is None else format(row[title], '.1f'):>9}"
                         for title in slacks + resets)
              + f" {row['drc']:>5} {row['unrouted']:>8} {row['undriven']:>8} {row['unloaded']:>8}")
        failures += [f"{module}: {title} slack {row[title]:.1f} ps" for title in slacks + resets
                     if row[title] is not None and row[title] < 0]
        failures += [f"{module}: {row[key]} {name}" for key, name in
                     (("drc", "router DRC violations"), ("unrouted", "unrouted nets"),
                      ("undriven", "inputs without a driving cell"),
                      ("unloaded", "outputs without a load")) if row[key]]
        if row["output hold"] < row["input hold"]:
            failures.append(f"{module}: outputs hold {row['output hold']:.1f} ps after the clock, "
                            f"inputs are credited with {row['input hold']:.1f} ps")
        for kind in ("undriven", "unloaded"):
            for port in row[f"{kind} ports"][:PORTS_LISTED]:
                print(f"  {kind} {port}")
            if row[kind] > PORTS_LISTED:
                print(f"  {row[kind] - PORTS_LISTED} more {kind} ports in the corner report")

    for failure in failures:
        print(f"fail: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
