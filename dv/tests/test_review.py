"""Top-level tests of the failing cases in the design review."""

import os
from dataclasses import dataclass

import cocotb
import numpy as np

from nh_model import channel, codes, fixed
from nh_model.cut import cut, transmitted_positions

from tb import regmap as rm
from tb.agents import Agent, read_int
from tb.env import Env
from tb.firmware import CT_CMD_LEAD
from tb.start import bring_up, named_seed, settle_grants
from tb.line import D32, D64, FULL_RATE, LANES, RANDOM_LLRS
from tb.tlm import PROFILE_SETTLE, GrantTxn, Profile, StimulusError, Tlm
from tb.watchdog import bounded, size_scale

SEED = int(os.environ.get("NH_SEED", "1"))
ZMAX = int(os.environ.get("NH_ZMAX", "64"))
CODEWORDS = int(os.environ.get("NH_CODEWORDS", "0") or 0)

RAM_WORD = 4 * ZMAX


# shortening gap geometry
@dataclass(frozen=True)
class GapWord:
    """The aligned input word in which a codeword jumps over its shortened positions.

    lane is the lane of position K, offset the first shortened position within
    its RAM word, touched and completed count the codeword's RAM words that
    the input word writes to and finishes, and skipped counts the RAM words
    that lie wholly in the gap.
    """

    lane: int
    offset: int
    touched: int
    completed: int
    skipped: int

    @property
    def kind(self):
        return (self.touched, self.completed)


def gap_word(code, p, s, start):
    n, k = code.n, code.k
    gap = k - s
    jump = start + gap - p
    lane = jump % LANES
    word = jump - lane
    pre_first = gap - (jump - max(start, word))
    post_last = k + min(word + LANES, start + n - p - s) - jump - 1
    segments = [(k, post_last)]
    if pre_first < gap:
        segments.append((pre_first, gap - 1))

    def last_sent(ram):
        top = min((ram + 1) * RAM_WORD, n) - 1
        if top >= k:
            return top
        last = min(top, gap - 1)
        return last if last >= max(p, ram * RAM_WORD) else None

    touched = set()
    for a, b in segments:
        touched.update(range(a // RAM_WORD, b // RAM_WORD + 1))
    completed = 0
    for ram in touched:
        last = last_sent(ram)
        if last is not None and any(a <= last <= b for a, b in segments):
            completed += 1
    skipped = max(0, k // RAM_WORD - -(-gap // RAM_WORD))
    return GapWord(lane, gap % RAM_WORD, len(touched), completed, skipped)


def burst_gaps(code, p, s, words):
    layout = cut(code.n, code.k, p, s, words)
    return layout, [gap_word(code, p, layout.shortening(j), layout.start(j))
                    for j in range(layout.count) if layout.shortening(j)]


def word_completions(code, p, s, words):
    """Most RAM words that one input word finishes, over all codewords of a burst."""
    layout = cut(code.n, code.k, p, s, words)
    finished = []
    for j in range(layout.count):
        pos = transmitted_positions(code.n, code.k, p, layout.shortening(j))
        word = (layout.start(j) + np.arange(len(pos))) // LANES
        ram = pos // RAM_WORD
        last = np.append(np.flatnonzero(np.diff(ram)), len(ram) - 1)
        finished.append(word[last])
    _, counts = np.unique(np.concatenate(finished), return_counts=True)
    return int(counts.max())


def words_for(code, p, s, full, extra):
    """Payload words for full codewords of shortening s, followed by a shortened last one when extra."""
    n_tx = code.n - p - s
    words = -(-(full * n_tx) // LANES)
    if extra:
        words = -(-(full * n_tx + code.n - code.k + 1) // LANES)
    return words


def max_puncture(code):
    # Puncturing more than one block column leaves the team's codes stuck
    # even without noise, and slow codewords would overflow ingest at full rate.
    return code.z


def hazard_cases(code):
    """One burst (p, s, words) for each kind of gap word, the rarest ones included.

    The gap starts one RAM word below the RAM word of K, so it crosses a RAM
    boundary, and every offset of the gap is tried with every puncturing up to
    one block column and with the gap in each of the first four codewords.
    """
    k, n = code.k, code.n
    found = {}
    base = (k // RAM_WORD - 1) * RAM_WORD
    for offset in range(RAM_WORD if base >= 0 else 0):
        gap = base + offset
        s = k - gap
        for p in range(max_puncture(code) + 1):
            n_tx = n - p - s
            if gap <= p or s <= 0 or n_tx < LANES:
                continue
            for j in range(MAX_CODEWORDS):
                kind = gap_word(code, p, s, j * n_tx).kind
                if kind not in found or (j, p) < found[kind][0]:
                    found[kind] = ((j, p), (p, s, words_for(code, p, s, j + 1, False)))
    hazards = {kind: burst for kind, (_, burst) in found.items()}

    # Where the parity part is shorter than an input word, one input word can
    # end one codeword and start the next with several RAM words finished in
    # each, so we look for the most RAM words that one input word can finish.
    if n - k < LANES:
        step = max(1, k // 256)
        for p in (0, max_puncture(code) // 2, max_puncture(code)):
            for s in range(1, k - p, step):
                if n - p - s < LANES:
                    continue
                for full in (2, 3):
                    words = words_for(code, p, s, full, True)
                    if cut(n, k, p, s, words).count > MAX_CODEWORDS:
                        continue
                    kind = ("word", word_completions(code, p, s, words))
                    if kind[1] >= 3 and kind not in hazards:
                        hazards[kind] = (p, s, words)

    # Trains of the shortest codewords, each a few input words long, so that
    # RAM words finish in nearly every input word of the burst.
    for extra in (0, 7, 56, 120):
        n_tx = max(LANES, n - k + 1) + extra
        s = n - n_tx
        if 0 < s < k:
            hazards[("train", n_tx)] = (0, s, words_for(code, 0, s, TRAIN_CODEWORDS, False))
    return hazards


@dataclass
class SweepCover:
    lanes: set
    offsets: set
    kinds: set
    flags: set

    @classmethod
    def empty(cls):
        return cls(set(), set(), set(), set())

    def gain(self, gaps, p, layout, want_offsets, want_kinds):
        new = SweepCover.empty()
        self.add(gaps, p, layout, into=new)
        return (len(new.lanes - self.lanes) + len((new.offsets - self.offsets) & want_offsets)
                + 8 * len((new.kinds - self.kinds) & want_kinds) + 4 * len(new.flags - self.flags))

    def add(self, gaps, p, layout, into=None):
        into = self if into is None else into
        for g in gaps:
            into.lanes.add(g.lane)
            into.offsets.add(g.offset)
            into.kinds.add(g.kind)
            if g.skipped >= 2:
                into.flags.add("heavy")
        if p:
            into.flags.add("punctured")
        if layout.extra and layout.s_last > layout.s:
            into.flags.add("last")


SWEEP_FLAGS = {"heavy", "punctured", "last"}
MAX_CODEWORDS = 4
TRAIN_CODEWORDS = 6


def sweep_plan(code, rng, offset_stride, limit):
    """Bursts (p, s, words) whose gap words cover every lane, the RAM offsets at the stride and every kind.

    Where the parity part is shorter than an input word, some lanes cannot be
    reached with four codewords to a burst, so lanes are not required there.
    """
    k, n, z = code.k, code.n, code.z
    hazards = hazard_cases(code)
    want_lanes = set(range(LANES)) if n - k >= LANES else set()
    want_offsets = set(range(0, RAM_WORD, offset_stride)) & {gap % RAM_WORD for gap in range(1, k)}
    want_kinds = set(hazards)
    want_flags = SWEEP_FLAGS if k >= 3 * RAM_WORD else SWEEP_FLAGS - {"heavy"}
    cover = SweepCover.empty()
    plan = []

    def take(p, s, words):
        layout, gaps = burst_gaps(code, p, s, words)
        cover.add(gaps, p, layout)
        if layout.count >= TRAIN_CODEWORDS:
            cover.kinds.add(("train", layout.n_tx))
        if n - k < LANES:
            cover.kinds.add(("word", word_completions(code, p, s, words)))
        plan.append((p, s, words))

    for kind, burst in sorted(hazards.items(), key=str):
        if kind[0] in ("word", "train") or kind[0] >= 3:
            take(*burst)

    def candidate():
        p = 0 if rng.random() < 0.7 else int(rng.integers(1, max_puncture(code) + 1))
        missing = sorted(want_offsets - cover.offsets)
        if missing and rng.random() < 0.7:
            offset = missing[int(rng.integers(len(missing)))]
            top = (k - p - 1 - offset) // RAM_WORD
            gap = RAM_WORD * int(rng.integers(0, top + 1)) + offset if top >= 0 else k - 1
        else:
            gap = int(rng.integers(p + 1, k))
        s = k - gap
        if rng.random() < 0.3:
            lanes = sorted(set(range(LANES)) - cover.lanes)
            p_lane = (gap - lanes[int(rng.integers(len(lanes)))]) % LANES if lanes else LANES
            if p_lane <= max_puncture(code):
                p = p_lane
        if gap <= p or s <= 0 or n - p - s < LANES:
            return None
        full = int(rng.integers(1, MAX_CODEWORDS))
        words = words_for(code, p, s, full, rng.random() < 0.6)
        layout = cut(n, k, p, s, words)
        if not 0 < layout.count <= MAX_CODEWORDS:
            return None
        return p, s, words

    def done():
        return (want_lanes <= cover.lanes and want_offsets <= cover.offsets
                and want_kinds <= cover.kinds and want_flags <= cover.flags)

    stalls = 0
    while not done() and len(plan) < limit and stalls < 200:
        best, best_gain = None, 0
        for _ in range(24):
            c = candidate()
            if c is None:
                continue
            layout, gaps = burst_gaps(code, *c)
            g = cover.gain(gaps, c[0], layout, want_offsets, want_kinds)
            if g > best_gain:
                best, best_gain = c, g
        if best is None:
            stalls += 1
            continue
        take(*best)
    return plan, (want_lanes, want_offsets, want_kinds, want_flags)


# Random codes of the sweep: (rows, columns, seed). k192 puts K at three
# quarters of a RAM word, which the team's codes never do, and the four- and seven-row
# codes have a parity part shorter than one input word.
SWEEP_RANDOM_CODES = {"k192": (12, 63, 192), "m7k720": (7, 52, 0), "m4k672": (4, 25, 672)}


def sweep_code(name, z):
    z = min(z, ZMAX)
    if name in SWEEP_RANDOM_CODES:
        rows, columns, seed = SWEEP_RANDOM_CODES[name]
        return codes.random_code(np.random.default_rng(seed), rows, columns, z, name=name)
    return codes.load(name, z)


class LevelProbe:
    """Reads STATUS back to back and keeps the ingest level of each read with its cycle."""

    def __init__(self, env):
        self.env = env
        self.samples = []
        self.running = True

    async def run(self):
        while self.running:
            status = await self.env.fw.read(rm.STATUS)
            self.samples.append((self.env.engine.cycle, (status >> 8) & 0xF))

    def highest(self, first, last):
        levels = [level for cycle, level in self.samples if first <= cycle <= last]
        return max(levels) if levels else None


def profile_key(item):
    slot, code, p, s, words = item
    return slot, p, s


async def run_sweep(dut, name, groups, stride, limit):
    # Full line rate, with codewords that converge in one or two iterations
    # and idle words after each burst, so the decoder keeps up and an overflow
    # points at ingest. A train can still fill ingest to the high-water mark,
    # so forced stops are legal.
    env = await bring_up(dut, name, rate=FULL_RATE, frame_words=1024, ready_prob=1.0, stall_prob=0.0,
                         allow_forced_stop=True)
    rng = np.random.default_rng(named_seed(name))
    probe = LevelProbe(env)
    cocotb.start_soon(probe.run())
    geometry = {}
    covers = {}
    onu = 0
    for group in groups:
        group_codes = [sweep_code(*entry) for entry in group]
        for slot, code in enumerate(group_codes):
            await env.fw.load_code(slot, code)
        queue = []
        for slot, code in enumerate(group_codes):
            plan, want = sweep_plan(code, rng, stride, limit)
            covers[(code.name, code.z)] = (SweepCover.empty(), *want)
            env.log.info(f"sweep {code.name} Z={code.z}: {len(plan)} bursts")
            queue += [(slot, code, *burst) for burst in plan]
        order = rng.permutation(len(queue))
        queue = [queue[i] for i in order]

        previous = 0
        while queue:
            batch, profiles = [], {}
            while queue and (len(profiles) < rm.PROFILES or profile_key(queue[0]) in profiles):
                item = queue.pop(0)
                profiles.setdefault(profile_key(item), len(profiles))
                batch.append(item)
            await settle_grants(env)
            for (slot, p, s), number in profiles.items():
                await env.fw.set_profile(number, D64, max_err=8, puncture=p, shorten=s, window=4,
                                         code_slot=slot)
            await env.cycles(60)
            # A check node whose smallest other magnitude is 1 sends a zero message
            # after the offset, which can keep a punctured position at zero for
            # good, so punctured bursts use LLR magnitudes from 3.
            for slot, code, p, s, words in batch:
                while env.frames_ahead(env.epoch.line.plan_end // LANES + 600) > 5:
                    await env.cycles(50)
                plan = env.burst(onu % 256, profiles[(slot, p, s)], code, words, D64, puncture=p,
                                 shorten=s, window=4, gap_bits=LANES * 30 * previous,
                                 magnitude=(3, 7) if p else (1, 7))
                geometry[id(plan.txn)] = (code, p, s, words)
                previous = cut(code.n, code.k, p, s, words).count
                onu += 1
        await settle_grants(env)
        await env.drain()

    probe.running = False
    errors = env.check()
    overflow = {rec.burst for rec in env.epoch.records if rec.aborted and rec.cause == rm.CAUSE_OVERFLOW}
    failing = []
    for pred in env.predictions:
        if not pred.accepted or pred.lock < 0:
            continue
        code, p, s, words = geometry[id(pred.grant)]
        layout, gaps = burst_gaps(code, p, s, words)
        cover = covers[(code.name, code.z)][0]
        cover.add(gaps, p, layout)
        if layout.count >= TRAIN_CODEWORDS:
            cover.kinds.add(("train", layout.n_tx))
        if code.n - code.k < LANES:
            cover.kinds.add(("word", word_completions(code, p, s, words)))
        if pred.burst in overflow or any(pred.describe() in text for text in errors):
            cycles = env.epoch.word_cycle
            level = probe.highest(cycles[pred.lock // LANES], cycles[min(pred.lock // LANES + words,
                                                                         len(cycles) - 1)])
            failing.append(f"{code.name} Z={code.z} p={p} s={s} words={words} count={layout.count} "
                           f"s'={layout.s_last}, ingest level read during the payload at most {level}: "
                           "gap words (lane, offset, touched, completed) "
                           + ", ".join(f"({g.lane}, {g.offset}, {g.touched}, {g.completed})" for g in gaps))
    for text in failing:
        env.log.error(f"failing geometry: {text}")
    for (code_name, z), (cover, want_lanes, want_offsets, want_kinds, want_flags) in covers.items():
        env.log.info(f"sweep {code_name} Z={z}: {len(cover.lanes)} lanes, {len(cover.offsets)} RAM offsets, "
                     f"gap words {sorted(cover.kinds, key=str)}")
        missing = []
        if not want_lanes <= cover.lanes:
            missing.append(f"lanes {sorted(want_lanes - cover.lanes)}")
        if not want_offsets <= cover.offsets:
            missing.append(f"RAM offsets {sorted(want_offsets - cover.offsets)}")
        if not want_kinds <= cover.kinds:
            missing.append(f"gap words {sorted(want_kinds - cover.kinds, key=str)}")
        if not want_flags <= cover.flags:
            missing.append(f"cases {sorted(want_flags - cover.flags)}")
        if missing:
            errors.append(f"sweep of {code_name} Z={z} did not reach " + "; ".join(missing))
    overflows = await env.fw.read(rm.CNT_OVERFLOW)
    if overflows:
        errors.append(f"CNT_OVERFLOW reads {overflows}, {len(overflow)} bursts aborted on overflow")
    env.log.info(f"scoreboard: {env.scoreboard.tally.line()}")
    env.report(errors, f"check failures ({len(failing)} failing geometries)")


SWEEP_GROUPS = [
    [("r81", 64), ("r81", 32)],
    [("r81", 16), ("k192", 64)],
    [("r50", 16), ("m7k720", 16)],
    [("m4k672", 32)],
]
SWEEP_GROUPS_FULL = SWEEP_GROUPS + [[("r50", 64), ("r50", 32)]]
SWEEP_BURSTS = 120
SWEEP_BURSTS_FULL = 240

# the CI sweep's bound, which the full sweep scales by its codes and bursts per code
SWEEP_CYCLES = 248_000

# codewords of the delivery test in CI
DELIVERY_CODEWORDS = 120

# cycle watchdog, about three times each test's simulated time at seed 1, scaled with the sizes the test reads
SIZE = size_scale(ZMAX)
CYCLE_LIMITS = {
    "test_shortening_sweep": SWEEP_CYCLES * SIZE,
    "test_shortening_sweep_full": SWEEP_CYCLES * SIZE * SWEEP_BURSTS_FULL / SWEEP_BURSTS
    * sum(map(len, SWEEP_GROUPS_FULL)) / sum(map(len, SWEEP_GROUPS)),
    "test_abort_in_payload": 31_000 * SIZE,
    "test_long_sink_stall": 36_000 * SIZE,
    "test_slow_first_codeword": 30_000 * SIZE,
    "test_high_water": 28_000 * SIZE,
    "test_short_burst_stress": 30_000 * SIZE,
    "test_overflow_above_capacity": 35_000 * SIZE,
    "test_line_rate_delivery": 21_000 * (CODEWORDS or DELIVERY_CODEWORDS) / DELIVERY_CODEWORDS * SIZE,
    "test_code_reload_refused": 54_000 * SIZE,
    "test_open_at_acceptance": 39_000 * SIZE,
}


@bounded(CYCLE_LIMITS)
async def test_shortening_sweep(dut):
    """Shortening gap at every lane and every fourth RAM offset, the rarest gap words and trains of short codewords."""
    await run_sweep(dut, "test_shortening_sweep", SWEEP_GROUPS, stride=4, limit=SWEEP_BURSTS)


@bounded(CYCLE_LIMITS)
async def test_shortening_sweep_full(dut):
    """Shortening gap at every lane and every RAM offset, over more codes."""
    await run_sweep(dut, "test_shortening_sweep_full", SWEEP_GROUPS_FULL, stride=1, limit=SWEEP_BURSTS_FULL)


def finish_cycles(env):
    """Cycle at which each record's packet completed, keyed by (burst, index)."""
    finished = {}
    deliver = env.sink.on_record

    def on_record(rec):
        finished[(rec.burst, rec.index)] = env.engine.cycle
        deliver(rec)

    env.sink.on_record = on_record
    return finished


async def hold_packet_across(env, onu, collision_word, lead_words, hold_words):
    """Stall the sink on a packet of onu that is on the output when the collision word arrives.

    From lead_words before the collision word we wait for a packet of the
    burst whose record beat has left, then hold out_tready low until
    hold_words after it. Returns the held record, or None when no packet of
    the burst was on the output in time.
    """
    sink, pma = env.sink, env.pma
    while pma.next_word < collision_word - lead_words:
        await env.cycles(1)
    held = None
    while pma.next_word < collision_word - 2:
        packet = sink.packet
        if packet is not None and packet[0].onu == onu and not packet[0].aborted:
            held = packet[0]
            sink.stall = 1 << 30
            break
        await env.cycles(1)
    if held is None:
        return None
    while pma.next_word < collision_word + hold_words:
        await env.cycles(1)
    sink.stall = 0
    return held


@bounded(CYCLE_LIMITS)
async def test_abort_in_payload(dut):
    """Collisions that land while a payload of the aborted burst is on the output, with backpressure."""
    code = codes.r81(min(64, ZMAX))
    env = await bring_up(dut, "test_abort_in_payload", [(0, code)], ready_prob=0.6, stall_prob=0.01)
    await env.fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    finished = finish_cycles(env)
    failures = []
    cases = []
    for number, back_words in enumerate((150, 95, 200)):
        # The next burst's window opens back_words before its delimiter, which
        # sits right after the long burst, so it opens inside the long payload.
        window = back_words + 4
        await env.fw.set_profile(1, D64, max_err=8, window=window, code_slot=0)
        await env.cycles(60)
        onu = 60 + number
        long_burst = env.burst(onu, 0, code, (10 * code.n) // LANES, D64, window=4)
        follower = env.burst(onu + 10, 1, code, (2 * code.n) // LANES, D64, window=window, collide=True,
                             back_words=back_words)
        collision_word = follower.open_word
        if collision_word > long_burst.last_word:
            failures.append(f"case {number}: window at word {collision_word} opens after the payload")
            continue
        # The specification gives no abort latency. We hold the packet for 25
        # words (about 100 cycles) past the collision word, so the next record
        # beat of the burst can only leave after the abort.
        held = await hold_packet_across(env, onu, collision_word, lead_words=40, hold_words=25)
        cases.append((number, onu, collision_word, held))
        await settle_grants(env)
        await env.drain()

    errors = env.check()
    by_onu = {}
    for rec in env.epoch.records:
        by_onu.setdefault(rec.onu, []).append(rec)
    for number, onu, collision_word, held in cases:
        if held is None:
            failures.append(f"case {number}: no packet of onu {onu} was on the output before the collision")
            continue
        collision_cycle = env.epoch.word_cycle[collision_word]
        recs = by_onu.get(onu, [])
        done = finished.get((held.burst, held.index))
        env.log.info(f"case {number}: codeword {held.index} record at cycle {held.cycle}, collision word at "
                     f"cycle {collision_cycle}, last beat at cycle {done}; records "
                     + " ".join(f"{r.index}{'A' if r.aborted else ''}" for r in recs))
        if done is None or not held.cycle < collision_cycle < done:
            failures.append(f"case {number}: held packet did not span the collision")
        for rec in recs:
            if rec.index <= held.index and rec.aborted:
                failures.append(f"case {number}: codeword {rec.index} aborted although its record had left "
                                f"before the collision: {rec.brief()}")
            if rec.index > held.index and not (rec.aborted and rec.cause == rm.CAUSE_COLLISION):
                failures.append(f"case {number}: codeword {rec.index} after the held packet is not aborted "
                                f"on the collision: {rec.brief()}")
    collisions = await env.fw.read(rm.CNT_COLLISION)
    if collisions != len(cases):
        failures.append(f"CNT_COLLISION reads {collisions}, expected {len(cases)}")
    errors += failures
    env.report(errors)


class GrantReadyProbe:
    """Samples grant_tready every cycle while a grant waits at the port."""

    def __init__(self, env):
        self.env = env
        self.low_while_waiting = []

    def reset_done(self):
        pass

    def edge(self):
        pass

    def sample(self):
        env = self.env
        if env.engine.in_reset or not env.grant_port.pending():
            return
        if not read_int(env.dut.grant_tready):
            self.low_while_waiting.append(env.engine.cycle)


def entries_in_use(env, cycle):
    """Accepted bursts whose last record beat had not left by the end of cycle."""
    accepted = sum(1 for g in env.epoch.grants if 0 <= g.cycle <= cycle)
    # the sink stamps a record in the cycle after its beat moved
    released = sum(1 for rec in env.epoch.records if rec.last and rec.cycle - 1 <= cycle)
    return accepted - released


@bounded(CYCLE_LIMITS)
async def test_long_sink_stall(dut):
    """A long sink stall under one-codeword bursts fills the burst table, and nothing is lost."""
    code = codes.r81(min(16, ZMAX))
    # With the sink stalled the reorder buffer and then ingest fill up, so
    # later bursts are aborted on overflow and decoding is stopped early.
    env = await bring_up(dut, "test_long_sink_stall", [(0, code)], rate=FULL_RATE, frame_words=2048,
                         ready_prob=0.0, stall_prob=0.0, allow_overflow=True, allow_forced_stop=True)
    await env.fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await env.cycles(60)
    probe = env.engine.add(GrantReadyProbe(env))

    table = rm.BURST_TABLE
    extra = 8
    words = code.n // LANES + 1
    for i in range(table):
        env.burst(i % 256, 0, code, words, D64, window=4)
    first_end = env.epoch.plans[-1].last_word

    # The bursts held back at the port start well after the stall ends, so
    # they are accepted in time to open.
    resume_word = first_end + 400
    late_start = resume_word + 2500
    for i in range(extra):
        env.burst(200 + i, 0, code, words, D64, window=4, open_word=late_start if i == 0 else None)

    while env.pma.next_word < resume_word:
        await env.cycles(50)
    status = await env.fw.read(rm.STATUS)
    in_use_read = (status >> 16) & 0xFF
    accepted_during_stall = sum(1 for g in env.epoch.grants if g.cycle >= 0)
    stall_end = env.engine.cycle
    env.sink.ready_prob = 1.0
    await settle_grants(env)
    await env.drain()
    errors = env.check()

    failures = []
    if accepted_during_stall != table:
        failures.append(f"{accepted_during_stall} grants accepted during the stall, expected {table}")
    if in_use_read != table:
        failures.append(f"STATUS reads {in_use_read} burst table entries in use during the stall, expected {table}")
    over = [g for g in env.epoch.grants if g.cycle >= 0 and entries_in_use(env, g.cycle - 1) >= table]
    if over:
        first = over[0]
        left = sorted(rec.cycle - 1 for rec in env.epoch.records if rec.last and rec.cycle - 1 < first.cycle + 20)
        failures.append(f"{len(over)} grants accepted while {table} bursts still had records to send, "
                        f"first at cycle {first.cycle}; last record beats left at cycles {left[-4:]}")
    full_since = sorted(g.cycle for g in env.epoch.grants if g.cycle >= 0)[table - 1]
    low = set(probe.low_while_waiting)
    high = [c for c in range(full_since + 1, stall_end) if c not in low]
    if high:
        failures.append(f"grant_tready high for {len(high)} cycles with the table full, first at cycle {high[0]}")
    overflows = await env.fw.read(rm.CNT_OVERFLOW)
    overflowed = {rec.burst for rec in env.epoch.records if rec.aborted and rec.cause == rm.CAUSE_OVERFLOW}
    if overflows != len(overflowed):
        failures.append(f"CNT_OVERFLOW reads {overflows}, but {len(overflowed)} bursts have overflow records")
    env.log.info(f"burst table full from cycle {full_since} to {stall_end}, {overflows} overflows; "
                 f"scoreboard: {env.scoreboard.tally.line()}")
    errors += failures
    env.report(errors)


def set_noise(env, plan, index, ebn0_db, converge=None, tries=400):
    """Replace the LLRs of codeword index of a placed burst by noisy ones before the line sends them.

    With converge=(first, last) the noise is drawn again until the model
    converges within first to last iterations.
    """
    image, code = plan.image, plan.image.code
    layout = cut(code.n, code.k, image.puncture, image.shorten, image.words)
    s = layout.shortening(index)
    start = image.preamble_bits + image.delim.length + layout.start(index)
    length = layout.length(index)
    line = env.epoch.line
    if not any(segment is image.llr for _, segment in line.segments):
        raise StimulusError("the burst image is not on the line as placed")
    if LANES * line.made > plan.lock - image.delim_end + start:
        raise StimulusError(f"codeword {index} is already on the line")
    bits = image.bits[start:start + length]
    rate = (code.k - s) / length
    for _ in range(tries):
        llr = channel.quantize(channel.bpsk_awgn(env.rng, bits, ebn0_db, rate))
        if converge is None:
            break
        result = fixed.decode(code, channel.decoder_input(llr, code.n, code.k, image.puncture, s), converge[1])
        if result.converged and result.iters >= converge[0]:
            break
    else:
        raise StimulusError(f"no noise at {ebn0_db} dB converges in {converge[0]} to {converge[1]} iterations")
    image.llr[start:start + length] = llr


async def back_to_back(env, count, place, pending=4, ahead_words=400):
    """Place count bursts one after the other at minimum guard, a few grants at a time."""
    for i in range(count):
        while env.mac.pending() >= pending or env.epoch.line.plan_end // LANES > env.pma.next_word + ahead_words:
            await env.cycles(10)
        place(i)


def records_of(env, onu):
    return [rec for rec in env.epoch.records if rec.onu == onu]


@bounded(CYCLE_LIMITS)
async def test_slow_first_codeword(dut):
    """A first codeword that runs to the cap holds back full codewords while short bursts arrive at minimum guard."""
    code = codes.r81(min(64, ZMAX))

    # Rounds of (onu, codewords in the slow burst, SC_CAP). At a quarter of
    # the line rate a burst of nine full codewords outlasts a codeword that
    # runs to the default cap, so the second round raises the cap to keep the
    # first codeword decoding while the rest of its burst and the short bursts
    # arrive.
    rounds = [(90, 4, 16), (91, 9, 40)]
    shorts = 40

    # A quarter of the line rate at ZMAX=64 gives the decoder the same budget
    # per codeword as the full rate at ZMAX=256. Only the slow codewords may be
    # stopped by the high-water mark.
    env = await bring_up(dut, "test_slow_first_codeword", [(0, code)], ready_prob=1.0, stall_prob=0.0,
                         allow_forced_stop={onu for onu, _, _ in rounds})
    await env.fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await env.cycles(60)
    short_words = (code.n - code.k) // LANES + 1
    assert cut(code.n, code.k, 0, 0, short_words).count == 1, "short burst does not carry one codeword"
    slow_plans = []
    for onu, count, cap in rounds:
        await env.fw.set_budget(cap=cap)
        slow = env.burst(onu, 0, code, (count * code.n) // LANES, D64, window=4)
        set_noise(env, slow, 0, 1.5)
        slow_plans.append((slow, cap))
        await back_to_back(env, shorts, lambda i: env.burst(100 + i, 0, code, short_words, D64, window=4))
        await settle_grants(env)
        await env.drain()
    errors = env.check()

    for plan, cap in slow_plans:
        pred = next(p for p in env.predictions if p.grant is plan.txn)
        if Tlm.decode(code, pred.codewords[0], cap).converged:
            errors.append(f"stimulus: the first codeword of onu {plan.txn.onu} converges within the cap")
        recs = records_of(env, plan.txn.onu)
        if not recs:
            continue
        followers = range(pred.burst + 1, pred.burst + 1 + shorts)
        overtaken = sum(1 for rec in env.epoch.records if rec.burst in followers and rec.cycle < recs[0].cycle)
        env.log.info(f"slow codeword at cap {cap}: {recs[0].brief()}; {overtaken} short bursts delivered "
                     "before it")
        if not overtaken:
            errors.append(f"stimulus: no short burst overtook the slow codeword of onu {plan.txn.onu}")
    overflows = await env.fw.read(rm.CNT_OVERFLOW)
    if overflows:
        errors.append(f"CNT_OVERFLOW reads {overflows}")
    env.report(errors)


@bounded(CYCLE_LIMITS)
async def test_high_water(dut):
    """Noisy codewords in all four decoder slots while ingest fills to the high-water mark."""
    code = codes.r81(min(16, ZMAX))
    noisy = {10, 11, 12}
    env = await bring_up(dut, "test_high_water", [(0, code)], ready_prob=1.0, stall_prob=0.0,
                         allow_forced_stop=noisy)
    floor = 24
    await env.fw.set_budget(floor=floor, cap=32)
    await env.fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await env.cycles(60)
    high_mark = await env.fw.read(rm.SC_HIGH_MARK)
    probe = LevelProbe(env)
    cocotb.start_soon(probe.run())

    def words(count):
        return -(-(count * code.n) // LANES)

    # Phases: the noisy codewords fill the decoder slots first, then
    # codewords that converge in a few iterations wait in ingest. The last
    # phase has one noisy codeword well ahead of three that converge late
    # but within the floor, which must not be stopped.
    phases = [
        ("four noisy, level below the mark", 10, 4, 0, high_mark - 1),
        ("four noisy, level at the mark", 12, 4, 0, high_mark),
        ("one noisy ahead of three slow clean", 11, 1, 3, high_mark),
    ]
    spans = []
    for name, noisy_onu, noisy_count, slow_count, waiting in phases:
        start = env.engine.cycle
        env.burst(noisy_onu, 0, code, words(noisy_count), D64, window=4, ebn0_db=1.0)
        if slow_count:
            slow = env.burst(30, 0, code, words(slow_count), D64, window=4, gap_bits=20 * LANES)
            for index in range(slow_count):
                set_noise(env, slow, index, 3.0, converge=(12, floor - 2))
        env.burst(20, 0, code, words(waiting), D64, window=4, ebn0_db=5.0)
        await settle_grants(env)
        await env.drain()
        spans.append((name, noisy_onu, waiting, start, env.engine.cycle))
    probe.running = False
    errors = env.check()

    for name, noisy_onu, waiting, start, end in spans:
        forced = [rec for rec in records_of(env, noisy_onu) if rec.failed and rec.iters < floor]
        level = probe.highest(start, end)
        env.log.info(f"{name}: highest ingest level read {level}, forced stops "
                     + (", ".join(rec.brief() for rec in forced) or "none"))
        if level is None or level > high_mark:
            errors.append(f"{name}: ingest level {level} above the high-water mark {high_mark}")
        expect = 1 if waiting >= high_mark else 0
        if waiting >= high_mark and level != high_mark:
            errors.append(f"stimulus: {name}: ingest level reached {level}, not the mark {high_mark}")
        if waiting < high_mark and level is not None and level >= high_mark:
            errors.append(f"stimulus: {name}: ingest level reached the mark")
        if len(forced) != expect:
            errors.append(f"{name}: {len(forced)} codewords stopped below the floor, expected {expect}")
    overflows = await env.fw.read(rm.CNT_OVERFLOW)
    if overflows:
        errors.append(f"CNT_OVERFLOW reads {overflows}")
    env.report(errors)


@bounded(CYCLE_LIMITS)
async def test_short_burst_stress(dut):
    """Back-to-back bursts of one full codeword and one just above N - K, at minimum guard."""
    code = codes.r81(min(64, ZMAX))
    # The codeword rate outruns the floor rate on purpose, so forced stops are legal.
    env = await bring_up(dut, "test_short_burst_stress", [(0, code)], ready_prob=1.0, stall_prob=0.0,
                         allow_forced_stop=True)
    await env.fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await env.cycles(60)
    words = -(-(2 * code.n - code.k + 1) // LANES)
    layout = cut(code.n, code.k, 0, 0, words)
    assert layout.count == 2 and layout.extra, f"{words} words do not cut into a full and a short codeword"
    # At 2 dB the full codewords do not converge, so their iteration counts
    # show what the decoder sustains at this codeword rate.
    await back_to_back(env, 40, lambda i: env.burst(i, 0, code, words, D64, window=4, ebn0_db=2.0))
    await settle_grants(env)
    await env.drain()
    errors = env.check()
    errors += env.refused_plans()

    decoded = [rec for rec in env.epoch.records if not rec.aborted]
    floor = env.epoch.floor
    if decoded:
        iters = np.array([rec.iters for rec in decoded])
        failed = np.array([rec.iters for rec in decoded if rec.failed])
        below = int(np.count_nonzero(failed < floor))
        env.log.info(f"short-burst stress: {len(decoded)} codewords, average {iters.mean():.2f} iterations "
                     f"(min {iters.min()}, max {iters.max()}); {len(failed)} did not converge, average "
                     f"{failed.mean() if len(failed) else 0:.2f} iterations, {below} stopped below the floor "
                     f"of {floor}")
    overflows = await env.fw.read(rm.CNT_OVERFLOW)
    if overflows:
        errors.append(f"CNT_OVERFLOW reads {overflows}")
    env.report(errors)


# Forced stops on the 12-row code hold ingest while any four consecutive
# codewords start at least 72 cycles apart, and no forced stop keeps up with
# more than one codeword every 18 cycles (one iteration per codeword).
HOLD_WINDOW = 4
HOLD_SPAN = 72
ONE_ITERATION_CYCLES = 18


def codeword_starts(env, plans, code, shorten):
    """Cycles at which the first payload word of each codeword of the planned bursts was driven."""
    starts = []
    for plan in plans:
        if plan.lock < 0:
            continue
        layout = cut(code.n, code.k, 0, shorten, plan.txn.words)
        for index in range(layout.count):
            starts.append(env.epoch.word_cycle[(plan.lock + 1 + layout.start(index)) // LANES])
    return sorted(starts)


# Phases of the forced-stop test: name, line rate, codewords per burst, bursts,
# first ONU, transmitted bits per codeword, channel and whether overflow is
# expected. At ZMAX=256 the codewords are Z = 256 at the full line rate, and
# above the stated rate they are the shortest the line carries (N - K + 1
# bits) with LLRs that carry nothing, so none converges. Those still come 22
# cycles apart, slower than one iteration per codeword keeps up with, so
# overflow may or may not happen there (None) and we record it.
SMALL_PHASES = [
    ("within the stated rate", 0.27, 2, 30, 0, 987, 4.5, False),
    ("above capacity", FULL_RATE, 6, 12, 100, 987, 4.5, True),
    ("within the stated rate again", 0.27, 2, 15, 150, 987, 4.5, False),
]
FULL_PHASES = [
    ("within the stated rate", FULL_RATE, 2, 30, 0, 3400, 4.5, False),
    ("above capacity", FULL_RATE, 6, 12, 100, 3073, RANDOM_LLRS, None),
    ("within the stated rate again", FULL_RATE, 2, 15, 150, 3400, 4.5, False),
]


def four_codeword_spans(starts):
    return [last - first for first, last in zip(starts, starts[HOLD_WINDOW - 1:])]


@bounded(CYCLE_LIMITS)
async def test_overflow_above_capacity(dut):
    """Short codewords within the stated rate, then faster than the stated rate, then within it again."""
    full = ZMAX >= 256
    code = codes.r81(256) if full else codes.r81(min(16, ZMAX))
    phases = FULL_PHASES if full else SMALL_PHASES
    env = await bring_up(dut, "test_overflow_above_capacity", [(0, code)], ready_prob=1.0, stall_prob=0.0,
                         allow_overflow=True, allow_forced_stop=True)

    # one profile per codeword length
    profile_of = {}
    for n_tx in sorted({phase[5] for phase in phases}):
        profile_of[n_tx] = len(profile_of)
        await env.fw.set_profile(profile_of[n_tx], D64, max_err=8, window=4, code_slot=0, shorten=code.n - n_tx)
    await env.cycles(60)

    errors = []
    onus_of = {}
    for name, rate, per_burst, bursts, first_onu, n_tx, noise_db, overload in phases:
        env.pattern.rate = rate
        shorten = code.n - n_tx
        words = -(-(per_burst * n_tx) // LANES)
        profile = profile_of[n_tx]
        before = await env.fw.read(rm.CNT_OVERFLOW)
        plans = []
        # At Z = 256 and 4.5 dB the delimiter would be lost, so only the codewords are noisy there.
        noise = {"codeword_ebn0": [noise_db] * per_burst} if full else {"ebn0_db": noise_db}
        await back_to_back(env, bursts, lambda i: plans.append(
            env.burst(first_onu + i, profile, code, words, D64, window=4, shorten=shorten, **noise)))
        await settle_grants(env)
        await env.drain()
        overflows = await env.fw.read(rm.CNT_OVERFLOW) - before
        irq = await env.fw.read(rm.IRQ_STATUS)
        await env.fw.write(rm.IRQ_STATUS, rm.IRQ_OVERFLOW)
        onus_of[name] = set(range(first_onu, first_onu + bursts))

        starts = codeword_starts(env, plans, code, shorten)
        if len(starts) < HOLD_WINDOW:
            errors.append(f"stimulus: {name}: {len(starts)} codewords locked")
            continue
        spans = four_codeword_spans(starts)
        average = (starts[-1] - starts[0]) / (len(starts) - 1)
        env.log.info(f"forced stops at Z = {code.z}, {name}: {len(starts)} codewords of {n_tx} bits, "
                     f"{average:.1f} cycles apart on average, four consecutive ones at least {min(spans)} "
                     f"cycles apart, {overflows} overflows")
        if overload:
            if average >= ONE_ITERATION_CYCLES:
                errors.append(f"stimulus: {name}: codewords {average:.1f} cycles apart on average")
            if not overflows:
                errors.append(f"{name}: CNT_OVERFLOW did not rise")
            if not irq & rm.IRQ_OVERFLOW:
                errors.append(f"{name}: IRQ_STATUS {irq:#x} without the overflow bit")
        elif overload is None:
            if min(spans) >= HOLD_SPAN:
                errors.append(f"stimulus: {name}: four codewords at least {min(spans)} cycles apart")
            if bool(overflows) != bool(irq & rm.IRQ_OVERFLOW):
                errors.append(f"{name}: CNT_OVERFLOW rose by {overflows}, IRQ_STATUS {irq:#x}")
        else:
            if min(spans) < HOLD_SPAN:
                errors.append(f"stimulus: {name}: four codewords within {min(spans)} cycles")
            if overflows:
                errors.append(f"{name}: CNT_OVERFLOW rose by {overflows}")
            if irq & rm.IRQ_OVERFLOW:
                errors.append(f"{name}: IRQ_STATUS {irq:#x} with the overflow bit")

    errors += env.check()
    preds = env.predictions
    records = env.epoch.records
    want = sum(p.count for p in preds if p.accepted)
    if len(records) != want:
        errors.append(f"{len(records)} records, the model expects {want}")

    # every overflow abort is counted once and falls in the fast phase
    overflowed = {rec.burst for rec in records if rec.aborted and rec.cause == rm.CAUSE_OVERFLOW}
    counted = await env.fw.read(rm.CNT_OVERFLOW)
    if counted != len(overflowed):
        errors.append(f"CNT_OVERFLOW reads {counted}, {len(overflowed)} bursts have overflow records")
    stray = {rec.onu for rec in records if rec.aborted and rec.cause == rm.CAUSE_OVERFLOW}
    stray -= onus_of["above capacity"]
    if stray:
        errors.append(f"overflow records of ONUs {sorted(stray)} outside the fast phase")

    # the other abort counters stay as the model predicts
    for register, cause in ((rm.CNT_MISS, rm.CAUSE_MISS), (rm.CNT_COLLISION, rm.CAUSE_COLLISION),
                            (rm.CNT_LATE, rm.CAUSE_LATE)):
        expected = sum(1 for p in preds if p.accepted and p.cause == cause)
        got = await env.fw.read(register)
        if got != expected:
            errors.append(f"counter {register:#05x} reads {got}, the model expects {expected}")
    rejected = await env.fw.read(rm.CNT_REJECT)
    if rejected != sum(1 for p in preds if not p.accepted):
        errors.append(f"CNT_REJECT reads {rejected}")
    seen = len(env.engine.errors)
    await env.check_statistics()
    errors += env.engine.errors[seen:]

    decoded = [rec for rec in records if not rec.aborted]
    if decoded:
        env.log.info(f"{len(decoded)} codewords decoded, average {np.mean([r.iters for r in decoded]):.2f} "
                     f"iterations; {len(overflowed)} bursts aborted on overflow")
    env.report(errors)


# Delivery at the full line rate. Bursts of the 64-column code at Z = ZMAX
# follow each other at minimum guard: the next window opens on the word after
# the last payload word, and its first 64 bits hold the delimiter. Every
# codeword converges in its first iteration, so the decoder keeps up easily
# and the output alone decides whether the line overflows.
LINE_RATE = 139 / 144
DELIVERY_BURST_CODEWORDS = (4, 12)
DELIVERY_MAGNITUDE = (4, 7)
DELIVERY_LANE = 63


def wide_code(z):
    return codes.staircase_code(np.random.default_rng(list(b"wide staircase")), 12, 64, z, name="wide staircase")


class BeatWatch(Agent):
    """Output beats, and the cycles inside a packet in which no beat is offered."""

    def __init__(self, engine):
        super().__init__(engine)
        self.first = None
        self.last = None
        self.beats = 0
        self.not_ready = 0
        self.inside = False
        self.gap = 0
        self.gaps = []

    def sample(self):
        if self.engine.in_reset:
            return
        cycle = self.engine.cycle
        if not self.read("out_tready"):
            self.not_ready += 1
        if not self.read("out_tvalid"):
            self.gap += self.inside
            return
        if self.gap:
            self.gaps.append((cycle, self.gap))
            self.gap = 0
        if self.first is None:
            self.first = cycle
        self.last = cycle
        self.beats += 1
        self.inside = not self.read("out_tlast")


def spacing(cycles):
    steps = np.diff(cycles)
    if not len(steps):
        return "none"
    return f"{np.mean(steps):.1f} apart on average ({steps.min()} to {steps.max()})"


@bounded(CYCLE_LIMITS)
async def test_line_rate_delivery(dut):
    """Full codewords of the 64-column code at the full line rate and minimum guard, sink always ready: every
    codeword decodes and leaves, and no packet waits for a beat."""
    code = wide_code(ZMAX)
    total = CODEWORDS or DELIVERY_CODEWORDS
    env = await bring_up(dut, "test_line_rate_delivery", [(0, code)], rate=LINE_RATE, ready_prob=1.0,
                         stall_prob=0.0)
    env.pattern.jitter = 0.0
    await env.fw.set_profile(0, D64, max_err=4, window=2, code_slot=0)
    await env.cycles(60)
    watch = env.engine.add(BeatWatch(env.engine))

    counts = []
    while sum(counts) < total:
        counts.append(env.random.randint(*DELIVERY_BURST_CODEWORDS))
    plans = []
    await back_to_back(env, len(counts), lambda i: plans.append(env.burst(
        i % 256, 0, code, -(-counts[i] * code.n // LANES), D64, window=2, lane=DELIVERY_LANE, back_words=0,
        magnitude=DELIVERY_MAGNITUDE)))
    await settle_grants(env)
    await env.drain()
    overflows = await env.fw.read(rm.CNT_OVERFLOW)
    checked = env.check()
    failures = []

    # no abort, every codeword decoded
    sent = sum(counts)
    records = env.epoch.records
    aborted = [rec for rec in records if rec.aborted]
    decoded = len(records) - len(aborted)
    if decoded != sent or aborted or overflows:
        failures.append(f"{sent - decoded} of {sent} codewords not decoded ({len(aborted)} aborted records in "
                        f"{len({rec.burst for rec in aborted})} bursts), CNT_OVERFLOW {overflows}")

    # one beat per cycle inside a packet
    longest = max((length for _, length in watch.gaps), default=0)
    if watch.gaps:
        failures.append(f"{len(watch.gaps)} gaps inside packets with out_tready high, longest {longest} cycles, "
                        f"first in cycle {watch.gaps[0][0]}")

    # figures
    starts = codeword_starts(env, plans, code, 0)
    line_end = env.epoch.word_cycle[plans[-1].last_word]
    while_line = sorted(rec.cycle for rec in records if not rec.aborted and rec.cycle <= line_end)
    beat_cycles = watch.last - watch.first + 1 if watch.beats else 0
    env.log.info(f"delivery at Z = {code.z}: {sent} codewords in {len(counts)} bursts, {watch.beats} beats "
                 f"delivered in {beat_cycles} cycles from the first beat to the last, longest gap inside a "
                 f"packet {longest} cycles, {len(aborted)} aborted records; while the line runs, decoded records "
                 f"{spacing(while_line)} and codeword starts {spacing(starts)}")

    # stimulus as planned
    stimulus = []
    for earlier, later in zip(plans, plans[1:]):
        if later.open_word != earlier.last_word + 1:
            stimulus.append(f"window at word {later.open_word}, {later.open_word - earlier.last_word - 1} words "
                            f"after the last payload word")
    preds = {id(p.grant): p for p in getattr(env, "predictions", [])}
    for plan in plans:
        p = preds.get(id(plan.txn))
        if plan.lock != LANES * plan.open_word + DELIVERY_LANE or p is None or p.lock != plan.lock:
            stimulus.append(f"burst of onu {plan.txn.onu} placed at bit {plan.lock}, window at word "
                            f"{plan.open_word}, the model locks at {None if p is None else p.lock}")
            continue
        slow = [index for index, cwp in enumerate(p.codewords)
                if cwp is None or not Tlm.decode(code, cwp, 1).converged]
        if slow:
            stimulus.append(f"{p.describe()}: codewords {slow} do not converge in one iteration")
    spans = four_codeword_spans(starts)
    if len(starts) != sent or not spans or min(spans) < HOLD_SPAN:
        stimulus.append(f"{len(starts)} codeword starts of {sent}, four consecutive ones at least "
                        f"{min(spans, default=0)} cycles apart")
    if watch.not_ready:
        stimulus.append(f"out_tready low in {watch.not_ready} cycles")
    env.report(failures + checked + env.refused_plans() + [f"stimulus: {text}" for text in stimulus])


class CycleHook:
    """Runs callbacks in the drive phase of a given cycle, after every agent has driven."""

    def __init__(self, engine):
        self.engine = engine
        self.due = []

    def at(self, cycle, call):
        self.due.append((cycle, call))

    def reset_done(self):
        pass

    def edge(self):
        now = [call for cycle, call in self.due if cycle == self.engine.cycle]
        self.due = [(cycle, call) for cycle, call in self.due if cycle != self.engine.cycle]
        for call in now:
            call()

    def sample(self):
        pass


PROFILE_FIELDS = {
    "old": dict(delim=D64, max_err=8, window=4, puncture=0, shorten=100),
    "new": dict(delim=D32, max_err=2, window=4, puncture=0, shorten=400),
}


def active_profile(fields, code_slot=0):
    delim = fields["delim"]
    return Profile(delim.value, delim.length, fields["max_err"], fields["window"], fields["puncture"],
                   fields["shorten"], code_slot, True)


async def write_shadow(env, number, fields, code_slot=0):
    fw, delim = env.fw, fields["delim"]
    await fw.write(rm.prf_delim_lo(number), delim.value & 0xFFFFFFFF)
    await fw.write(rm.prf_delim_hi(number), delim.value >> 32)
    await fw.write(rm.prf_search(number), rm.search_word(delim.length, fields["max_err"], fields["window"]))
    await fw.write(rm.prf_cut(number), rm.cut_word(fields["puncture"], fields["shorten"]))
    await fw.write(rm.prf_mode(number), rm.mode_word(code_slot, True))


async def commit_at_acceptance(env, hook, number, code, offset, onu):
    """Commit profile number's shadow offset cycles after (or before, when negative) a grant's acceptance.

    The old profile is active and the new one waits in the shadow. The burst
    on the line follows the profile that the specification gives the grant.
    """
    sees_new = offset < 0
    fields = PROFILE_FIELDS["new" if sees_new else "old"]
    env.fw.profiles[number] = active_profile(fields)
    open_word = max(env.epoch.line.plan_end // LANES + 2, env.pma.next_word + 150)
    frame, start_word = env.position(open_word)
    words = 20
    txn = GrantTxn(frame, start_word, words, onu, number)
    env.burst(onu, number, code, words, fields["delim"], puncture=fields["puncture"], shorten=fields["shorten"],
              window=fields["window"], open_word=open_word, back_words=0, txn=txn)

    # The APB write completes two cycles after it is queued and the grant moves
    # one cycle after it is queued, when grant_tready is high.
    commit = {}
    now = env.engine.cycle + 2

    def queue_commit():
        commit["op"] = env.apb.submit(rm.prf_commit(number), True, 0)

    def queue_grant():
        env.grant_port.post(txn, rm.pack_grant(frame, start_word, words, onu, number))
        env.epoch.grants.append(txn)

    hook.at(now, queue_commit)
    hook.at(now + 1 - offset, queue_grant)
    while txn.cycle < 0 or "op" not in commit:
        await env.cycles(1)
    op = commit["op"]
    await op.done.wait()
    landed = op.cycle - txn.cycle
    if landed != offset:
        raise StimulusError(f"commit completed {landed} cycles after the acceptance, planned {offset}")

    # The TLM refuses a commit within PROFILE_SETTLE cycles after an acceptance,
    # although the specification decides it (the grant sees the old profile),
    # so the commit is logged past that window. No grant is accepted in between.
    logged = op.cycle if sees_new else txn.cycle + PROFILE_SETTLE + 1
    env.epoch.profile_log.append((logged, number, active_profile(PROFILE_FIELDS["new"])))
    env.fw.profiles[number] = active_profile(PROFILE_FIELDS["new"])
    await env.cycles(PROFILE_SETTLE + 2)
    return txn


@bounded(CYCLE_LIMITS)
async def test_code_reload_refused(dut):
    """Opens of a code slot that a queued or decoding burst uses are refused, and a commit meets an acceptance."""
    small, other = codes.r81(min(16, ZMAX)), codes.r50(min(16, ZMAX))
    env = await bring_up(dut, "test_code_reload_refused", [(0, small), (1, other)])
    fw = env.fw
    failures = []

    def expect(cond, text):
        if not cond:
            failures.append(text)

    await fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await fw.set_profile(1, D64, max_err=8, window=4, code_slot=1)
    await env.cycles(60)

    # a queued grant holds its code slot
    queued = env.burst(5, 0, small, 40, D64, window=4, lead_words=300)
    await queued.txn.done.wait()
    await env.cycles(40)
    status = await fw.read(rm.CT_STATUS)
    expect((status >> 8) & 0xFF == 1 and (status >> 16) & 0xFF == 0,
           f"CT_STATUS {status:#x} with one queued grant on slot 0")
    await fw.load_code(0, codes.r81(min(32, ZMAX)), expect_refusal=True)
    expect(await fw.read(rm.CNT_CT_REFUSED) == 1, "CNT_CT_REFUSED after an open of a queued grant's slot")
    expect(await fw.read(rm.IRQ_STATUS) & rm.IRQ_CT_REFUSED, "code table refusal bit not set")
    status = await fw.read(rm.CT_STATUS)
    expect(status & 0xF == 0x3, f"CT_STATUS {status:#x} after a refused open, both slots should stay valid")
    expect(env.pma.next_word < queued.open_word, "the queued burst opened before the refused open")

    # the other slot reloads while slot 0 is in use
    reloaded = await fw.load_code(1, codes.r50(min(32, ZMAX)))
    await env.cycles(60)
    env.burst(6, 1, reloaded, 30, D64, window=4)

    # still refused while the queued burst decodes
    while env.pma.next_word <= queued.open_word + 4:
        await env.cycles(10)
    await fw.load_code(0, codes.r81(min(32, ZMAX)), expect_refusal=True)
    expect(await fw.read(rm.CNT_CT_REFUSED) == 2, "CNT_CT_REFUSED after an open during the burst")
    await settle_grants(env)
    await env.drain()

    # free once the last record has left
    status = await fw.read(rm.CT_STATUS)
    expect((status >> 8) & 0xFFFF == 0, f"CT_STATUS {status:#x} after every record left")
    larger = await fw.load_code(0, codes.r81(min(32, ZMAX)))
    await env.cycles(60)
    env.burst(7, 0, larger, 40, D64, window=4)
    await settle_grants(env)
    await env.drain()

    # profile commit one cycle before, in and one cycle after the acceptance cycle
    hook = env.engine.add(CycleHook(env.engine))
    for offset in (-1, 0, 1):
        await fw.set_profile(3, PROFILE_FIELDS["old"]["delim"], max_err=8, window=4, shorten=100, code_slot=0)
        await write_shadow(env, 3, PROFILE_FIELDS["new"])
        await env.cycles(100)
        onu = 40 + offset
        await commit_at_acceptance(env, hook, 3, larger, offset, onu)
        await env.drain()
        seen = "new" if offset < 0 else "old"
        recs = records_of(env, onu)
        info = larger.k - PROFILE_FIELDS[seen]["shorten"]
        env.log.info(f"commit {offset:+d} cycles from the acceptance: "
                     + "; ".join(rec.brief() for rec in recs))
        expect(recs and not recs[0].aborted and recs[0].info_bits == info,
               f"commit {offset:+d} cycles from the acceptance: first record should carry the {seen} "
               f"profile's {info} information bits")
    errors = env.check() + failures
    env.report(errors)


async def open_meets_acceptance(env, hook, slot, profile, code, offset, waits, onu):
    """A CT_CMD open of slot that completes offset cycles after the acceptance of a grant naming it.

    The open is queued in the drive phase of a cycle and completes after
    its setup and access cycles and the expected wait states. The grant is
    queued so that it moves in the planned cycle. Returns (open operation,
    grant, burst plan).
    """
    open_word = max(env.epoch.line.plan_end // LANES + 2, env.pma.next_word + 150)
    frame, start_word = env.position(open_word)
    words = -(-2 * code.n // LANES)
    txn = GrantTxn(frame, start_word, words, onu, profile)
    plan = env.burst(onu, profile, code, words, D64, window=4, open_word=open_word, back_words=0, txn=txn,
                     ebn0_db=4.5)
    posted = {}
    now = env.engine.cycle + 4

    def queue_open():
        posted["op"] = env.apb.submit(rm.CT_CMD, True, rm.ct_cmd(rm.CT_OPEN, slot), expect_err=None)

    def queue_grant():
        env.grant_port.post(txn, rm.pack_grant(frame, start_word, words, onu, profile))
        env.epoch.grants.append(txn)

    hook.at(now, queue_open)
    hook.at(now + 1 + waits - offset, queue_grant)
    while txn.cycle < 0 or "op" not in posted:
        await env.cycles(1)
    op = posted["op"]
    await op.done.wait()
    return op, txn, plan


@bounded(CYCLE_LIMITS)
async def test_open_at_acceptance(dut):
    """A code slot open decided before, in or after the acceptance cycle of a grant that names the slot.

    The open is decided CT_CMD_LEAD cycles before its write completes. An open
    decided before the acceptance succeeds and the grant is rejected for its
    invalid slot. From the acceptance cycle on the grant holds a use, so the
    open is refused and the burst decodes with the code it was accepted with.
    """
    slot, profile = 1, 1
    env = await bring_up(dut, "test_open_at_acceptance")
    fw = env.fw
    code_pair = [codes.r50(min(16, ZMAX)), codes.random_code(env.rng, 4, 16, min(16, ZMAX), name="other")]
    failures = []

    def expect(cond, text):
        if not cond:
            failures.append(f"cycle {env.engine.cycle}: {text}")
        return bool(cond)

    async def load_first_code():
        await fw.load_code(slot, code_pair[0])
        await fw.set_profile(profile, D64, max_err=8, window=4, code_slot=slot)
        await env.cycles(60)

    await load_first_code()
    hook = env.engine.add(CycleHook(env.engine))
    open_command = rm.ct_cmd(rm.CT_OPEN, slot)
    waits = [op.waits for op in env.apb.log if op.addr == rm.CT_CMD and op.data == open_command][-1]
    current = 0
    landed_at = {}
    onu = 100
    for planned in (0, 1, 2, 3, 4):
        for _ in range(3):
            # the slot must be valid and without a use before every try
            status = await fw.read(rm.CT_STATUS)
            while rm.ct_uses(status, slot):
                await env.cycles(100)
                status = await fw.read(rm.CT_STATUS)
            expect(status & (1 << slot) and not status & (4 << slot), f"CT_STATUS {status:#x} before a try")
            await fw.write(rm.IRQ_STATUS, 0x3F)
            refused_before = await fw.read(rm.CNT_CT_REFUSED)
            rejected_before = await fw.read(rm.CNT_REJECT)
            await env.cycles(60)

            code = code_pair[current]
            op, txn, plan = await open_meets_acceptance(env, hook, slot, profile, code, planned, waits, onu)
            landed = op.cycle - txn.cycle
            where = f"open {landed:+d} cycles from the acceptance (onu {onu})"
            await env.cycles(100)
            refused = await fw.read(rm.CNT_CT_REFUSED) - refused_before
            rejected = await fw.read(rm.CNT_REJECT) - rejected_before
            irq = await fw.read(rm.IRQ_STATUS)
            status = await fw.read(rm.CT_STATUS)
            env.log.info(f"{where}: open {'refused' if op.err else 'done'} after {op.waits} wait states, grant "
                         f"{'rejected' if rejected else 'accepted'}, CT_STATUS {status:#x}")
            if landed < CT_CMD_LEAD:
                kept = expect(not op.err and refused == 0 and not irq & rm.IRQ_CT_REFUSED,
                              f"{where}: the open was refused with no use on the slot")
                expect(rejected == 1 and irq & rm.IRQ_REJECT,
                       f"{where}: the grant was not rejected (CNT_REJECT rose by {rejected})")
                expect(status & (4 << slot) and not status & (1 << slot),
                       f"{where}: CT_STATUS {status:#x}, the slot should be open and invalid")
            else:
                kept = expect(op.err and refused == 1 and irq & rm.IRQ_CT_REFUSED,
                              f"{where}: the open was not refused (CNT_CT_REFUSED rose by {refused})")
                expect(rejected == 0 and not irq & rm.IRQ_REJECT,
                       f"{where}: the grant was rejected (CNT_REJECT rose by {rejected})")
                valid = status & (1 << slot) and not status & (4 << slot)
                expect(valid and rm.ct_uses(status, slot) == 1,
                       f"{where}: CT_STATUS {status:#x}, the slot should stay valid with one use")
            landed_at.setdefault(landed, onu)
            onu += 1

            if not op.err and not kept:
                # The open went through where it must be refused. The model
                # keeps the grant, which the block rejected, so the epoch is
                # closed by a reset to keep later burst numbers in step.
                while env.pma.next_word <= plan.last_word + 8:
                    await env.cycles(50)
                await env.cycles(300)
                broken = env.epoch
                await env.reset()
                broken.complete = True
                await env.sync(3, wait=False)
                await load_first_code()
                await env.synced()
                current = 0
            else:
                # An open that went through leaves the slot invalid, so the
                # load is finished with the other code for the next try.
                checked = [(txn.onu, plan, code, not rejected)]
                if not op.err:
                    env.epoch.code_log.append((op.cycle - CT_CMD_LEAD, slot, None))
                    current = 1 - current
                    await fw.load_code(slot, code_pair[current], opened=True)
                    await env.cycles(60)
                    follow = env.burst(onu + 100, profile, code_pair[current], plan.txn.words, D64, window=4,
                                       ebn0_db=4.5)
                    checked.append((onu + 100, follow, code_pair[current], True))
                await settle_grants(env)
                await env.drain()
                for number, burst, used, accepted in checked:
                    recs = records_of(env, number)
                    if not accepted:
                        expect(not recs, f"{where}: {len(recs)} records for a rejected grant")
                        continue
                    expect(len(recs) == len(burst.image.codewords) and not any(rec.aborted for rec in recs)
                           and all(rec.info_bits == used.k for rec in recs),
                           f"{where}: records of onu {number} should carry the {used.k} information bits of "
                           f"{used.name}: " + "; ".join(rec.brief() for rec in recs))
            if landed == planned:
                break
            waits += landed - planned
    missing = [offset for offset in (1, 2, 3) if offset not in landed_at]
    expect(not missing, f"stimulus: no open landed at {missing} cycles from the acceptance "
                        f"(landed at {sorted(landed_at)})")
    env.report(env.check() + failures)
