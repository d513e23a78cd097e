#!/usr/bin/env python3
"""Sweep of the ingest write path over its geometry classes, on a cycle model of the cut and the sources."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor

LANES = 144
TILE = 64
SLOTS = 8
WINDOW_END_MAX = 207

# Deliberate test bugs of the model, one per option. Each must make the sweep fail.
FAULTS = {
    "gap-on-words": "shared-gap flag compared on RAM words of 256 positions",
    "empty-run-clears": "a run of length 0 clears its slot's open tile",
    "parity-same-cycle": "parity runs placed in the word's own cycle",
}


class Failure(Exception):
    pass


def runs_of_burst(k, n, p, s, s_last, count):
    """Runs per line word: (segment, codeword, kind, lane, first position, length, fresh, ends, cw_done)."""
    words = []
    lane = 0
    word = []
    for index in range(count):
        short = s_last if index == count - 1 else s
        parts = [("info", p, k - short), ("parity", k, n)]
        fresh = True
        for kind, first, end in parts:
            pos = first
            while pos < end:
                take = min(end - pos, LANES - lane)
                ends_info = kind == "info" and pos + take == end
                cw_done = kind == "parity" and pos + take == end
                word.append(dict(cw=index, kind=kind, lane=lane, pos=pos, len=take, fresh=fresh,
                                 info_done=ends_info, cw_done=cw_done, k=k, short=short))
                fresh = False
                pos += take
                lane += take
                if lane == LANES:
                    words.append(word)
                    word = []
                    lane = 0
    if word:
        words.append(word)
    return words


def segments(word):
    """Group a word's runs into segment 0 and segment 1 by codeword, as the cut does."""
    codewords = []
    for run in word:
        if not codewords or codewords[-1] != run["cw"]:
            codewords.append(run["cw"])
    if len(codewords) > 2:
        raise Failure("three codewords in one word")
    out = []
    for seg, cw in enumerate(codewords):
        info = [r for r in word if r["cw"] == cw and r["kind"] == "info"]
        par = [r for r in word if r["cw"] == cw and r["kind"] == "parity"]
        out.append((seg, cw, info[0] if info else None, par[0] if par else None))
    return out


def shared_gap(k, short, fault):
    shift = 8 if fault == "gap-on-words" else 6
    return ((k - short - 1) >> shift) == (k >> shift)


def simulate(k, n, p, s, s_last, count, fault=None, tpw=4):
    """Run one burst through the model and check every property; raise Failure on the first fault."""
    words = runs_of_burst(k, n, p, s, s_last, count)
    open_tiles = {}
    written = {}
    done = set()
    delay = 0 if fault == "parity-same-cycle" else 1
    cycles = {}
    for t, word in enumerate(words):
        for seg, cw, info, par in segments(word):
            for run in (info, par):
                if run is None:
                    continue
                fresh = run["fresh"]
                cycle = t if run["kind"] == "info" else t + delay
                cycles.setdefault(cycle, []).append((seg, cw, run, fresh))
        if fault == "empty-run-clears":
            # segment 0 with parity only still drives an empty information run
            for seg, cw, info, par in segments(word):
                if info is None and par is not None:
                    cycles.setdefault(t, []).append((seg, cw, None, False))

    for cycle in sorted(cycles):
        sources = cycles[cycle]
        named = [cw % SLOTS for _, cw, run, _ in sources if run is not None]
        if len(named) != len(set(named)):
            raise Failure(f"cycle {cycle}: two sources name one slot")
        ports = set()
        for seg, cw, run, fresh in sources:
            slot = cw % SLOTS
            if run is None:
                open_tiles.pop(slot, None)
                continue
            q, length = run["pos"], run["len"]
            offset = q % TILE
            end = offset + length
            if end > WINDOW_END_MAX:
                raise Failure(f"window end {end}")
            g0 = q // TILE
            last = (end - 1) // TILE
            if run["kind"] == "info":
                complete = end % TILE == 0 or (run["info_done"] and not shared_gap(k, run["short"], fault))
            else:
                complete = end % TILE == 0 or run["cw_done"]
            window = {g0 + i: set() for i in range(4)}
            for pos in range(q, q + length):
                window[pos // TILE].add(pos)
            held = open_tiles.get(slot)
            if not fresh and held is not None:
                if held[0] != g0:
                    raise Failure(f"cycle {cycle}: open tile {held[0]} merged at tile {g0}")
                window[g0] |= held[1]
            for i in range(last + 1):
                tile = g0 + i
                if i == last and not complete:
                    open_tiles[slot] = (tile, window[tile])
                    continue
                key = (cw, tile)
                if key in written:
                    raise Failure(f"tile {tile} of codeword {cw} written twice")
                written[key] = window[tile]
                column, ram_word = tile % tpw, tile // tpw
                if (slot, column) in ports:
                    raise Failure(f"cycle {cycle}: two writes to column {column} of slot {slot}")
                ports.add((slot, column))
                del ram_word
            if complete:
                open_tiles.pop(slot, None)
            if run["cw_done"]:
                done.add(cw)

    for index in range(count):
        short = s_last if index == count - 1 else s
        expect = set(range(p, k - short)) | set(range(k, n))
        got = set()
        for (cw, tile), positions in written.items():
            if cw != index:
                continue
            if any(pos // TILE != tile for pos in positions):
                raise Failure(f"codeword {index}: position outside tile {tile}")
            if got & positions:
                raise Failure(f"codeword {index}: position placed twice")
            got |= positions
        if got != expect:
            missing = sorted(expect - got)[:4]
            raise Failure(f"codeword {index}: {len(expect - got)} positions missing, first {missing}")
        if index not in done:
            raise Failure(f"codeword {index} never completed")


def check_mapping(tpw, depth=16):
    """The RAM port mapping of the write stage against its definition, at every first tile."""
    for g0 in range(depth * tpw):
        columns = set()
        for column in range(tpw):
            index = (column - g0 % tpw) % tpw
            if index >= 4:
                continue
            carry = (g0 % tpw + index) >= tpw
            word = (g0 // tpw + carry) % depth
            tile = g0 + index
            if tile % tpw != column or (tile // tpw) % depth != word:
                raise Failure(f"TPW {tpw}: first tile {g0}, column {column} maps to word {word}")
            columns.add(index)
        if columns != set(range(4)):
            raise Failure(f"TPW {tpw}: first tile {g0} covers window tiles {sorted(columns)}")


def geometries():
    """Every puncturing below 64 and every shortening of the codes with K up to 160 at ZMAX=64.

    M_b of 4, 5, 7 and 12 give every parity count modulo 64 at Z = 16 and 32,
    and the fewest and most parity positions.
    """
    for z in (16, 32, 64):
        for mb in (4, 5, 7, 12):
            for nb in range(mb + 1, 65):
                k = z * (nb - mb)
                n = z * nb
                if k > 160:
                    break
                for p in range(0, min(64, k)):
                    for s in range(0, k - p + 1):
                        if n - p - s < LANES:
                            break
                        yield (k, n, p, s)


def sweep_one(args):
    k, n, p, s, fault = args
    lasts = sorted({s, min(k - p, s + 1)})
    for s_last in lasts:
        if n - p - s_last < 1:
            continue
        try:
            simulate(k, n, p, s, s_last, 3, fault)
        except Failure as error:
            return f"K={k} N={n} p={p} s={s} s_last={s_last}: {error}"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--fault", choices=sorted(FAULTS))
    args = parser.parse_args()
    start = time.time()
    for tpw in (4, 8, 16):
        check_mapping(tpw)
    print("column and RAM word mapping: ZMAX=64, 128 and 256 pass")
    cases = [(k, n, p, s, args.fault) for k, n, p, s in geometries()]
    failures = []
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(sweep_one, cases, chunksize=512):
            if result:
                failures.append(result)
                # a planted fault needs one failing geometry only
                if args.fault:
                    pool.shutdown(wait=False, cancel_futures=True)
                    break
    print(f"{len(cases)} geometries, {len(failures)} failing ({time.time() - start:.0f} s)")
    for line in failures[:10]:
        print("  " + line)
    if args.fault:
        print(f"planted fault {args.fault} ({FAULTS[args.fault]}): {'caught' if failures else 'NOT caught'}")
        return 0 if failures else 1
    return 1 if failures or not cases else 0


if __name__ == "__main__":
    sys.exit(main())
