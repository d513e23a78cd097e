#!/usr/bin/env python3
"""Print cell, flop and setup figures from the flow's synthesis reports."""

import argparse
import re
import sys
from pathlib import Path

STAT = "synth_stat.txt"
TIMING = "1_Post_synthesis.rpt"

FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
LATCH = re.compile(r"^(DHL|DLL)")
MACRO = re.compile(r"^fake")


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


def cell_figures(path):
    body = stat_section(read(path), path)
    leaves = re.findall(r"^\s*(\d+)\s+\S+\s+(\S+_ASAP7\S*|fake\S+)$", body, flags=re.M)
    if not leaves:
        raise ReportError(f"{path}: no cell list")

    # Kept submodules are not cells, so the leaf cells are summed
    figures = {"cells": 0, "flops": 0, "latches": 0, "macros": 0}
    for count, name in leaves:
        figures["cells"] += int(count)
        if FLOP.match(name):
            figures["flops"] += int(count)
        elif LATCH.match(name):
            figures["latches"] += int(count)
        elif MACRO.match(name):
            figures["macros"] += int(count)
    return figures


def timing_sections(text):
    parts = re.split(r"^={20,}\n(.+)\n-{20,}\n", text, flags=re.M)
    return {title.strip(): body for title, body in zip(parts[1::2], parts[2::2])}


def section(sections, key, path):
    for title, body in sections.items():
        if title.endswith(key):
            return body
    raise ReportError(f"{path}: section '{key}' missing")


def number(pattern, body, path, what):
    found = re.search(pattern, body, flags=re.M)
    if not found:
        raise ReportError(f"{path}: no {what}")
    return float(found.group(1))


def worst_path(body, path):
    start = re.search(r"^Startpoint: (\S+)\s+\((.+)\)", body, flags=re.M)
    end = re.search(r"^Endpoint: (\S+)", body, flags=re.M)
    corner = re.search(r"^Corner: (\S+)", body, flags=re.M)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", body, flags=re.M)
    if not (start and end and corner and slack):
        raise ReportError(f"{path}: setup path not parsed")
    if corner.group(1) != "WC":
        raise ReportError(f"{path}: setup path timed at corner {corner.group(1)}, not WC")

    # Depth counts the driving pins along the path, less the launching flop
    arrival = body.split("data arrival time")[0]
    drivers = re.findall(r"^\s+\d+\s+[\d.]+\s+[\d.]+\s+[\d.]+\s+[\d.]+ [\^v] \S+ \((\S+)\)$",
                         arrival, flags=re.M)
    depth = len([cell for cell in drivers if cell != "in"])
    if "flip-flop" in start.group(2) or "latch" in start.group(2):
        depth -= 1
    return {
        "start": start.group(1),
        "end": end.group(1),
        "slack": float(slack.group(1)),
        "depth": depth,
    }


def timing_figures(path):
    sections = timing_sections(read(path))
    figures = {
        "tns": number(r"^tns max (-?[\d.]+)", section(sections, "report_tns", path), path, "tns"),
        "wns": number(r"^wns max (-?[\d.]+)", section(sections, "report_wns", path), path, "wns"),
    }
    figures.update(worst_path(section(sections, "report_checks -path_delay max", path), path))
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", nargs="+", type=Path,
                        help="flow report directory of one design")
    args = parser.parse_args()

    rows = []
    failed = False
    for directory in args.reports:
        try:
            figures = cell_figures(directory / STAT)
            figures.update(timing_figures(directory / TIMING))
        except ReportError as error:
            print(f"error: {error}", file=sys.stderr)
            failed = True
            continue
        rows.append((directory.parent.name, figures))

    print(f"{'design':<22} {'cells':>9} {'flops':>8} {'latches':>7} {'macros':>6} "
          f"{'wns ps':>9} {'tns ps':>11} {'depth':>5}  worst setup path (slack ps)")
    for name, row in rows:
        print(f"{name:<22} {row['cells']:>9} {row['flops']:>8} {row['latches']:>7} "
              f"{row['macros']:>6} {row['wns']:>9.1f} {row['tns']:>11.1f} {row['depth']:>5}  "
              f"{row['start']} -> {row['end']} ({row['slack']:.1f})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
