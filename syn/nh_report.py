#!/usr/bin/env python3
"""Print cell, flop, macro and setup figures from the flow's synthesis reports."""

import argparse
import re
import sys
from pathlib import Path

STAT = "synth_stat.txt"
TIMING = "1_Post_synthesis.rpt"
SETUP_CORNER = "WC"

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


def worst_path(path):
    sections = timing_sections(read(path))
    body = section(sections, "report_checks -path_delay max", path)
    start = re.search(r"^Startpoint: (\S+)", body, flags=re.M)
    end = re.search(r"^Endpoint: (\S+)", body, flags=re.M)
    # A path timed at one corner does not name it. The report's corner section
    # does, and without one the report is that of syn/nh_sta.tcl, which gives
    # this name to the report of the setup corner alone.
    corner = re.search(r"^(?:Corner|Scene): (\S+)", body, flags=re.M)
    if not corner and "Post synthesis corner" in sections:
        corner = re.search(r"^Corner: (\S+)", sections["Post synthesis corner"], flags=re.M)
    corner = corner.group(1) if corner else SETUP_CORNER
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", body, flags=re.M)
    if not (start and end and slack):
        raise ReportError(f"{path}: setup path not parsed")
    if corner != SETUP_CORNER:
        raise ReportError(f"{path}: worst setup path at corner {corner}, not {SETUP_CORNER}")
    return {"start": start.group(1), "end": end.group(1), "slack": float(slack.group(1))}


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", nargs="+", type=Path,
                        help="flow report directory of one design, named DESIGN_zZMAX")
    parser.add_argument("--top", help="design whose black boxes give the instance counts")
    args = parser.parse_args()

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
        try:
            rows[name].update(worst_path(directory / TIMING))
        except ReportError as error:
            print(f"error: {error}", file=sys.stderr)
            rows[name].update(start="-", end="-", slack=None)
            failed = True

    counts = {}
    if args.top and len(rows) == len(names):
        try:
            counts = instances(rows, args.top, args.reports[0])
        except ReportError as error:
            print(f"error: {error}", file=sys.stderr)
            failed = True

    print(f"{'design':<14} {'instances':>9} {'cells':>9} {'cells x inst':>12} {'flops':>8} "
          f"{'macros':>6} {'WC slack ps':>11}  worst setup path")
    for name, row in rows.items():
        count = counts.get(name)
        slack = "-" if row["slack"] is None else f"{row['slack']:.1f}"
        print(f"{name:<14} {count if count else '-':>9} {row['cells']:>9} "
              f"{row['cells'] * count if count else '-':>12} {row['flops']:>8} "
              f"{row['macros']:>6} {slack:>11}  {row['start']} -> {row['end']}")

    # totals of every design that holds black boxes, its own logic included
    for name in rows:
        if counts and rows[name]["boxes"]:
            print(f"{'total ' + name:<14} {'':>9} {'':>9} "
                  f"{subtree(rows, counts, name, 'cells'):>12} "
                  f"{subtree(rows, counts, name, 'flops'):>8} "
                  f"{subtree(rows, counts, name, 'macros'):>6}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
