#!/usr/bin/env python3
"""Draw mutant lines with shuf and pick each fault from a fixed operator list.

Run once. Later draws only append rows, so existing ids keep their meaning.
"""
import argparse
import csv
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")

# unit, rows wanted, the test that the unit's rows run against
UNITS = [
    ("gs", 4, "test_burst_mix"),
    ("co", 4, "co_unit"),
    ("ig", 4, "test_burst_mix"),
    ("dc", 5, "dc_unit"),
    ("ct", 3, "test_burst_mix"),
    ("sc", 3, "test_burst_mix"),
    ("ro", 4, "test_burst_mix"),
    ("rg", 3, "test_registers"),
]

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" <= ", " < "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + 1'b1", " - 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " ~^ "),
    ("!", ""),
]

CONTROL = re.compile(
    r"\b(if|case)\b|valid|ready|state|busy|free|open|search|abort|admit|release|"
    r"stop|done|last|first|ptr|level|armed|synced|pending|_en\b|req|ack|err|full|empty"
)
SKIP = re.compile(r"^\s*(//|input|output|wire\s*\[|localparam|parameter|`|module|endmodule|\.|\)|genvar|for \()")


def is_nonblocking(line, col):
    # "<=" that is an assignment, not a compare
    return line[:col].strip().endswith(("]", "_q", "_s1", "_s2", "_s3", "_s4")) or re.match(
        r"^\s*[\w\[\]:+\-\*]+\s*$", line[:col]
    )


def fault_for(line):
    code = line.split("//")[0]
    for old, new in OPERATORS:
        col = code.find(old)
        while col >= 0:
            if old == " <= " and is_nonblocking(code, col):
                col = code.find(old, col + 1)
                continue
            if old == "!" and code[col : col + 2] == "!=":
                col = code.find(old, col + 2)
                continue
            # a replication count only sizes zero padding
            if code.rfind("{(", 0, col) > code.rfind(")", 0, col):
                col = code.find(old, col + 1)
                continue
            return old, new, line[:col] + new + line[col + len(old) :]
    return None


def candidates(unit):
    rows = []
    folder = os.path.join(ROOT, "rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".v"):
            continue
        path = os.path.join(folder, name)
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.rstrip("\n")
                if not text.strip() or SKIP.match(text) or "rst_n" in text:
                    continue
                if fault_for(text) is None:
                    continue
                kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
                rows.append((os.path.relpath(path, ROOT), number, kind, text))
    return rows


def shuf(items, count):
    if count <= 0 or not items:
        return []
    listing = "\n".join(str(index) for index in range(len(items))) + "\n"
    picked = subprocess.run(
        ["shuf", "-n", str(count)], input=listing, capture_output=True, text=True, check=True
    ).stdout.split()
    return [items[int(index)] for index in picked]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default=",".join(unit for unit, _, _ in UNITS))
    parser.add_argument("--add", default="",
                        help="later draw for units already in the table, as unit=rows[,unit=rows]")
    args = parser.parse_args()
    wanted = set(args.units.split(","))
    added = {unit: int(count) for unit, count in (item.split("=") for item in args.add.split(",") if item)}

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = list(csv.DictReader(row for row in handle if not row.startswith("#")))
    drawn_units = {row["unit"] for row in existing}
    # rows whose line is gone have left the table, so ids continue from the highest
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    taken = {(row["file"], row["line"]) for row in existing}

    new_rows = []
    for unit, count, test in UNITS:
        if unit in added:
            count = added[unit]
        elif unit not in wanted or unit in drawn_units:
            continue
        lines = [row for row in candidates(unit) if (row[0], str(row[1])) not in taken]
        control = [row for row in lines if row[2] == "control"]
        data = [row for row in lines if row[2] == "data"]
        half = (count + 1) // 2 if unit in ("gs", "ig", "ro", "dc") else count // 2
        picked = shuf(control, half) + shuf(data, count - half)
        for path, number, kind, text in picked:
            old, new, mutated = fault_for(text)
            new_rows.append(
                {
                    "id": f"M{next_id:02d}",
                    "unit": unit,
                    "file": path,
                    "line": number,
                    "kind": kind,
                    "old": text.strip(),
                    "new": mutated.strip(),
                    "test": test,
                    "waiver": "",
                }
            )
            next_id += 1

    if not new_rows:
        print("nothing drawn")
        return 0
    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a", newline="") as handle:
        if write_header:
            handle.write("# Deliberate test bugs: each row is one planted fault, applied to a copy of the RTL only.\n")
        writer = csv.DictWriter(handle, lineterminator="\n",
                                fieldnames=["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"])
        if write_header:
            writer.writeheader()
        writer.writerows(new_rows)
    print(f"drew {len(new_rows)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
