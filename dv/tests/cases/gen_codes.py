#!/usr/bin/env python3
"""Generates the team's base graphs r81.json and r50.json, into this folder or the one given."""

import json
import sys
import zlib
from itertools import combinations
from pathlib import Path

import numpy as np

Z_REF = 256
LOW_Z = 16

# name, rows, columns, information column degrees, middle row of the first parity column
CODES = [
    ("r81", 12, 64, [6] * 4 + [4] * 36 + [3] * 12, 5),
    ("r50", 8, 16, [6] * 2 + [3] * 6, 3),
]


def seed_of(name):
    return zlib.crc32(name.encode())


def parity_part(m_b, n_b, middle):
    """Dual-diagonal parity columns as in IEEE 802.11n, shifts in a -1 matrix."""
    k_b = n_b - m_b
    base = -np.ones((m_b, n_b), dtype=int)
    base[0, k_b] = 1
    base[middle, k_b] = 0
    base[m_b - 1, k_b] = 1
    for j in range(1, m_b):
        base[j - 1, k_b + j] = 0
        base[j, k_b + j] = 0
    return base


def place_rows(rng, m_b, degrees, base):
    weight = (base >= 0).sum(axis=1).astype(float)
    pair_use = np.zeros((m_b, m_b))
    rows_of = []
    for degree in degrees:
        chosen = []
        for _ in range(degree):
            score = weight + rng.random(m_b) * 0.5
            for r in chosen:
                score += pair_use[r] * 0.7
            score[chosen] = np.inf
            r = int(np.argmin(score))
            chosen.append(r)
        for a, b in combinations(chosen, 2):
            pair_use[a, b] += 1
            pair_use[b, a] += 1
        weight[chosen] += 1
        rows_of.append(sorted(chosen))
    return rows_of


def used_differences(base):
    """Shift differences mod LOW_Z already taken by each row pair."""
    used = {}
    m_b, n_b = base.shape
    for c in range(n_b):
        rows = np.flatnonzero(base[:, c] >= 0)
        for a, b in combinations(rows, 2):
            used.setdefault((a, b), set()).add(int(base[a, c] - base[b, c]) % LOW_Z)
    return used


def low_shifts(rng, rows, used):
    """Low shift bits of one column so that no row pair repeats a difference."""
    values = [int(rng.integers(LOW_Z))]

    def extend(depth):
        if depth == len(rows):
            return True
        for v in rng.permutation(LOW_Z):
            ok = all((values[i] - int(v)) % LOW_Z not in used.get((rows[i], rows[depth]), ())
                     for i in range(depth))
            if ok:
                values.append(int(v))
                if extend(depth + 1):
                    return True
                values.pop()
        return False

    return values if extend(1) else None


def generate(name, m_b, n_b, degrees, middle):
    attempt = 0
    while True:
        rng = np.random.default_rng(seed_of(f"{name}-base-graph-{attempt}"))
        base = parity_part(m_b, n_b, middle)
        rows_of = place_rows(rng, m_b, degrees, base)
        used = used_differences(base)
        ok = True
        for c, rows in enumerate(rows_of):
            low = low_shifts(rng, rows, used)
            if low is None:
                ok = False
                break
            for r, v in zip(rows, low):
                base[r, c] = v + LOW_Z * int(rng.integers(Z_REF // LOW_Z))
            for a, b in combinations(range(len(rows)), 2):
                used.setdefault((rows[a], rows[b]), set()).add((low[a] - low[b]) % LOW_Z)
        weights = (base >= 0).sum(axis=1)
        if ok and weights.min() >= 2 and weights.max() <= 24:
            return base, f"{name}-base-graph-{attempt}"
        attempt += 1


def main():
    here = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).resolve().parent
    for name, m_b, n_b, degrees, middle in CODES:
        base, seed_name = generate(name, m_b, n_b, degrees, middle)
        record = {
            "name": name,
            "generator": "dv/tests/cases/gen_codes.py",
            "note": "Generated file, do not edit. Run the generator to remake it.",
            "seed": seed_name,
            "m_b": m_b,
            "n_b": n_b,
            "z_ref": Z_REF,
            "shift_rule": "h mod z",
            "middle_row": middle,
            "base": base.tolist(),
        }
        text = json.dumps({k: v for k, v in record.items() if k != "base"}, indent=1)[:-2]
        rows = ",\n".join("  [" + ", ".join(f"{v:3d}" for v in row) + "]" for row in base.tolist())
        text += ',\n "base": [\n' + rows + "\n ]\n}\n"
        (here / f"{name}.json").write_text(text)
        print(f"{name}: {m_b} x {n_b}, seed {seed_name}, row weights "
              f"{(base >= 0).sum(axis=1).tolist()}")


if __name__ == "__main__":
    main()
