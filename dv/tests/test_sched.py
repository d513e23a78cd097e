"""Top-level tests of the iteration scheduler: floor, cap, pool, soft mark and deficit round robin."""

import bisect
import itertools
import os
import zlib
from dataclasses import dataclass

import cocotb

from nh_model import codes
from nh_model.cut import cut

from tb import regmap as rm
from tb import start
from tb.agents import Agent
from tb.env import Env
from tb.line import D32, D64, FULL_RATE, LANES, RANDOM_LLRS, codeword_rate
from tb.sched import Budget, Contender, LevelWatch, decoded, onu_extras, outcomes, wait_in_flight
from tb.watchdog import bounded, size_scale
from test_review import set_noise, wide_code

SEED = int(os.environ.get("NH_SEED", "1"))
ZMAX = int(os.environ.get("NH_ZMAX", "64"))

# cycle watchdog, about three times each test's simulated time at seed 1, scaled with the sizes the test reads
SIZE = size_scale(ZMAX)
CYCLE_LIMITS = {
    "test_sched_pool_to_cap": 40_000 * SIZE,
    "test_sched_no_pool": 65_000 * SIZE,
    "test_sched_soft_mark": 38_000 * SIZE,
    "test_sched_high_mark": 18_000 * SIZE,
    "test_sched_fairness": 27_000 * SIZE,
    "test_sched_fairness_quantum": 18_000 * SIZE,
    "test_sched_fairness_three_onus": 13_000 * SIZE,
    "test_sched_refund": 20_000 * SIZE,
    "test_sched_late_floor_one": 15_000 * SIZE,
    "test_sched_cap_below_floor": 36_000 * SIZE,
    "test_sched_soft_above_high": 21_000 * SIZE,
    "test_sched_stop_per_lift": 105_000 * SIZE,
}

# Eb/N0 of codewords that never converge, and of codewords that converge in two to four iterations
NOISY = 1.0
CLEAN = 4.5



@dataclass(frozen=True)
class ConvergesAt:
    """Noise drawn until the model converges at exactly this iteration, the floor if 0."""

    iteration: int = 0


AT_FLOOR = ConvergesAt()
CONVERGING_EBN0 = 3.0

AMPLE_CREDIT = 0xFFF
AMPLE_POOL = 0xFFFF


def test_seed(name):
    return SEED * 100003 + zlib.crc32(name.encode()) % 100000


async def bring_up(dut, name, code, shorten=0, **kwargs):
    env = Env(dut, test_seed(name), **kwargs)
    await env.start()
    ident = await env.fw.read(rm.ID)
    assert ident == rm.ID_VALUE, f"ID reads {ident:#x}"
    await env.sync(3, wait=False)
    await env.fw.load_code(0, code)
    await env.synced()
    await env.fw.set_profile(0, D64, max_err=8, shorten=shorten, window=4, code_slot=0)
    return env


def burst_words(code, count, shorten=0):
    """Payload words that carry exactly count codewords, the rest being padding."""
    n_tx = code.n - shorten
    words = -(-count * n_tx // LANES)
    assert LANES * words - count * n_tx <= code.n - code.k
    return words


async def send(env, code, bursts, in_flight):
    """Send (onu, channels) bursts, each only once no more than in_flight codewords would be outstanding."""
    for onu, channels in bursts:
        await wait_in_flight(env, in_flight - len(channels))
        env.burst(onu, 0, code, burst_words(code, len(channels)), D64, window=4,
                  codeword_ebn0=channels)
    while env.mac.pending():
        await env.cycles(20)
    await env.drain()


def check_counts(env, want, failures, what):
    """want(d) gives the iteration count that the rules fix for decoded codeword d."""
    seen = decoded(env)
    for d in seen:
        count = want(d)
        if count is None:
            continue
        converged = d.converges != 0 and d.converges <= count
        if d.record.iters != count or d.record.failed == converged:
            failures.append(f"{what}: expected {count} iterations, "
                            f"{'converged' if converged else 'failed'}: {d.describe()}")
    return seen


async def finish(env, failures):
    env.report(env.check() + failures)


def mixed_bursts(noisy_onus, clean_onus):
    """Bursts of one or two codewords: never-converging ones from the noisy ONUs, clean ones from the rest."""
    return [
        (noisy_onus[0], [NOISY]),
        (clean_onus[0], [CLEAN]),
        (noisy_onus[1], [NOISY]),
        (noisy_onus[0], [RANDOM_LLRS]),
        (clean_onus[1], [CLEAN, None]),
        (noisy_onus[1], [NOISY, CLEAN]),
        (clean_onus[2], [None]),
        (noisy_onus[0], [CLEAN, NOISY]),
        (noisy_onus[1], [NOISY, NOISY]),
        (clean_onus[0], [CLEAN]),
    ]


def expect_stuck(seen, bursts, failures):
    """The stimulus must have produced the planned codewords that do not converge."""
    planned = sum(channel in (NOISY, RANDOM_LLRS) for _, channels in bursts for channel in channels)
    stuck = sum(1 for d in seen if not d.converges)
    if stuck < planned - 1:
        failures.append(f"stimulus: {stuck} codewords do not converge, {planned} planned")


@bounded(CYCLE_LIMITS)
async def test_sched_pool_to_cap(dut):
    """Ample pool credit and a low ingest level: every codeword that does not converge runs to SC_CAP."""
    code = codes.r81(min(32, ZMAX))
    env = await bring_up(dut, "test_sched_pool_to_cap", code, rate=codeword_rate(code.n))
    await env.fw.set_scheduler(credit=AMPLE_CREDIT, pool_max=AMPLE_POOL)
    failures = []

    # With at most two codewords outstanding, the ingest level stays below
    # both marks and at most two ONUs ask at a time, which the round robin
    # never refuses.
    bursts = mixed_bursts([5, 9], [12, 20, 14])
    await send(env, code, bursts, in_flight=2)
    cap = env.epoch.cap
    seen = check_counts(env, lambda d: d.converges if d.converges else cap, failures, "pool to cap")
    expect_stuck(seen, bursts, failures)
    await finish(env, failures)


@bounded(CYCLE_LIMITS)
async def test_sched_no_pool(dut):
    """Zero pool credit: codewords that do not converge stop at SC_FLOOR, and the pool holds only unused floors."""
    code = codes.r81(min(32, ZMAX))
    env = await bring_up(dut, "test_sched_no_pool", code, rate=codeword_rate(code.n))
    floor, cap = 6, 12
    await env.fw.set_budget(floor=floor, cap=cap)
    failures = []

    # no pool at all
    await env.fw.set_scheduler(credit=0, pool_max=0)
    bursts = mixed_bursts([3, 7], [11, 21, 30])
    await send(env, code, bursts, in_flight=3)
    level = await env.fw.read(rm.SC_POOL_LEVEL)
    if level:
        failures.append(f"SC_POOL_LEVEL reads {level} with SC_POOL_MAX at 0")
    first = check_counts(env, lambda d: d.converges if d.converges and d.converges <= floor else floor,
                         failures, "no pool")
    expect_stuck(first, bursts, failures)

    # Unused floors are the only credit now. A lone codeword that does not
    # converge then takes exactly what the pool holds, up to the cap.
    await env.fw.set_scheduler(pool_max=1024)
    done = {(d.burst, d.index) for d in first}
    pool = 0
    for onu, clean in ((40, 1), (41, 3)):
        await send(env, code, [(onu, [CLEAN] * clean)], in_flight=clean)
        gained = [d for d in decoded(env) if (d.burst, d.index) not in done]
        done |= {(d.burst, d.index) for d in gained}
        pool = min(1024, pool + sum(16 * (floor - d.converges) for d in gained
                                    if d.converges and d.converges < floor))
        level = await env.fw.read(rm.SC_POOL_LEVEL)
        if level != pool:
            failures.append(f"SC_POOL_LEVEL reads {level} after {clean} clean codewords, expected {pool}")
            pool = level

        await send(env, code, [(onu, [NOISY])], in_flight=1)
        lone = {(d.burst, d.index) for d in decoded(env)} - done
        done |= lone
        extra = min(cap - floor, pool // 16)
        env.log.info(f"lone codeword with {pool} in the pool, {extra} iterations past the floor expected")
        if len(lone) != 1:
            failures.append(f"{len(lone)} lone codewords decoded, expected 1")

        def lone_count(d, count=floor + extra, lone=lone):
            return count if (d.burst, d.index) in lone else None

        check_counts(env, lone_count, failures, f"lone codeword with {pool} in the pool")
        pool -= 16 * extra
        level = await env.fw.read(rm.SC_POOL_LEVEL)
        if level != pool:
            failures.append(f"SC_POOL_LEVEL reads {level} after a lone codeword took {extra}, expected {pool}")
    await finish(env, failures)


@bounded(CYCLE_LIMITS)
async def test_sched_soft_mark(dut):
    """Ingest level at or above SC_SOFT_MARK: nothing passes the floor, and nothing stops below it."""
    code = codes.r81(min(32, ZMAX))
    env = await bring_up(dut, "test_sched_soft_mark", code, rate=codeword_rate(code.n))
    await env.fw.set_scheduler(credit=AMPLE_CREDIT, pool_max=AMPLE_POOL)
    floor = env.epoch.floor
    failures = []

    def at_floor(d):
        return d.converges if d.converges and d.converges <= floor else floor

    # A soft mark of 0 is never undercut. Three codewords outstanding keep the
    # level below the high-water mark.
    await env.fw.set_scheduler(soft_mark=0)
    bursts = mixed_bursts([4, 8], [13, 22, 31])
    await send(env, code, bursts, in_flight=3)
    first = check_counts(env, at_floor, failures, "soft mark 0")
    expect_stuck(first, bursts, failures)
    done = {(d.burst, d.index) for d in first}

    # One long burst keeps a slot filling, so the level is at least 1 until
    # its last codeword arrives. Its codewords that do not converge come
    # early, so their floor boundaries fall inside the burst.
    await env.fw.set_scheduler(soft_mark=1)
    channels = [NOISY, CLEAN, NOISY, NOISY, CLEAN, RANDOM_LLRS] + [CLEAN] * 8
    watch = LevelWatch(env)
    await env.cycles(50)
    task = cocotb.start_soon(watch.run())
    plan = env.burst(17, 0, code, burst_words(code, len(channels)), D64, window=4,
                     codeword_ebn0=channels)
    while env.mac.pending():
        await env.cycles(20)
    await env.drain()
    watch.stop()
    await task
    second = [d for d in decoded(env) if (d.burst, d.index) not in done]
    check_counts(env, lambda d: at_floor(d) if (d.burst, d.index) not in done else None,
                 failures, "soft mark 1")

    # The first codeword counts in the level from the tenth cycle after the
    # valid word that follows the lock word, and a read returns two cycles
    # after the cycle it samples.
    last_word = env.epoch.word_cycle[plan.last_word]
    first_counted = env.epoch.word_cycle[plan.lock // LANES + 1] + 10
    stuck = [d for d in second if not d.converges or d.converges > floor]
    assert len(stuck) >= 3, f"only {len(stuck)} codewords of the long burst fail to converge by the floor"
    late = [d for d in stuck if d.record.cycle >= last_word]
    if late:
        failures.append(f"undecided: {len(late)} codewords finished after the burst's last word "
                        f"(cycle {last_word}), first {late[0].describe()}")
    levels = watch.between(first_counted + 2, last_word)
    if not levels or min(levels) < 1:
        failures.append(f"ingest level read {min(levels, default=None)} while the burst was arriving")
    high = await env.fw.read(rm.SC_HIGH_MARK)
    if max(levels, default=high) >= high:
        failures.append(f"undecided: ingest level reached {max(levels)}, the high-water mark is {high}")
    env.log.info(f"ingest level during the long burst: {min(levels, default=-1)} to "
                 f"{max(levels, default=-1)} over {len(levels)} reads")
    await finish(env, failures)


@bounded(CYCLE_LIMITS)
async def test_sched_high_mark(dut):
    """SC_HIGH_MARK at 1 while a long burst arrives: codewords that do not converge stop below the floor."""
    code = codes.r81(min(32, ZMAX))
    env = await bring_up(dut, "test_sched_high_mark", code, rate=codeword_rate(code.n),
                         allow_forced_stop=True)
    await env.fw.set_scheduler(credit=AMPLE_CREDIT, pool_max=AMPLE_POOL, high_mark=1)
    floor = env.epoch.floor
    failures = []

    # A filling slot keeps the ingest level at 1 from the first codeword to
    # the last. A stop takes one iteration and a turnaround, so no slot lasts
    # to the floor while the level stays at the mark.
    channels = [NOISY, CLEAN, NOISY, RANDOM_LLRS, CLEAN, NOISY, CLEAN, NOISY] + [CLEAN] * 6
    plan = env.burst(23, 0, code, burst_words(code, len(channels)), D64, window=4,
                     codeword_ebn0=channels)
    while env.mac.pending():
        await env.cycles(20)
    await env.drain()
    last_word = env.epoch.word_cycle[plan.last_word]
    inside = [d for d in decoded(env) if d.record.cycle < last_word - 100]
    stuck = [d for d in inside if not d.converges or d.converges > floor]
    if len(stuck) < 4:
        failures.append(f"stimulus: {len(stuck)} codewords that do not converge finished inside the burst")
    for d in stuck:
        if d.record.iters >= floor:
            failures.append(f"high mark 1: reached the floor while the burst arrived: {d.describe()}")
    env.log.info("iterations inside the burst: "
                 + ", ".join(f"{d.record.iters}{'' if d.converges else '*'}" for d in inside))
    await finish(env, failures)


# Forced stops on a 64-column code. Per spacing, a burst of four codewords
# that never converge fills the decoder slots, and FILL_GAP idle words after
# it four one-codeword bursts follow with the spacing's idle words between
# them. The first spacing is the one listed, the others are drawn.
WIDE_FLOOR = 30
WIDE_SOFT_MARK = 15
WIDE_HIGH_MARK = 4
FILL_GAP = (40, 60)
LISTED_SPACING = (13, 58, 92)
DRAWN_SPACINGS = 7
SPACING_RANGE = (0, 100)
WIDE_LEAD_WORDS = 400
DEC_SLOTS = 4


class IngestLedger(Agent):
    """Load commands, ingest slot releases and the ingest level, from the nets between the units."""

    def __init__(self, env):
        super().__init__(env.engine)
        self.loads = []
        self.releases = []
        self.levels = []
        self.free = [(0, 0)]

    def sample(self):
        if self.engine.in_reset:
            return
        cycle = self.engine.cycle
        if self.read("sc_dc_load_valid"):
            self.loads.append((cycle, self.read("sc_dc_load_dslot"), self.read("sc_dc_load_islot")))
        if self.read("dc_ig_release_valid"):
            self.releases.append((cycle, self.read("dc_ig_release_slot")))
        level = self.read("ig_sc_level")
        if not self.levels or self.levels[-1][1] != level:
            self.levels.append((cycle, level))
        free = bin(self.read("dc_sc_slot_free")).count("1")
        if self.free[-1][1] != free:
            self.free.append((cycle, free))

    def free_at(self, cycle):
        return self.free[bisect.bisect_right(self.free, (cycle, DEC_SLOTS)) - 1][1]

    def peak(self, first, last):
        before = [level for cycle, level in self.levels if cycle < first][-1:]
        return max(before + [level for cycle, level in self.levels if first <= cycle <= last])


def codeword_starts_of(env, plans, code):
    """(cycle, onu, index) of the first payload word of every codeword of the planned bursts."""
    starts = []
    for plan in plans:
        if plan.lock < 0:
            continue
        layout = cut(code.n, code.k, 0, 0, plan.txn.words)
        for index in range(layout.count):
            word = (plan.lock + 1 + layout.start(index)) // LANES
            starts.append((env.epoch.word_cycle[word], plan.txn.onu, index))
    return sorted(starts)


def lifts(starts, ledger, since, mark):
    """Codeword starts that bring the ingest level, less the decoder slots on their way to free an ingest slot, to
    the mark or above.

    The level counts every codeword from its start until the decoder
    releases its ingest slot. A decoder slot is on its way while it is free
    or loading, and it is loading from its load command until the release of
    the ingest slot that the command named. Releases go first within a cycle
    and starts last. Returns (cycle, onu, index, level) per lift and the
    highest level reached.
    """
    events = [(cycle, 0, slot, None) for cycle, slot in ledger.releases if cycle >= since]
    events += [(cycle, 1, islot, None) for cycle, _, islot in ledger.loads if cycle >= since]
    events += [(cycle, 2, onu, index) for cycle, onu, index in starts]
    level, highest, loading, found = 0, 0, set(), []
    for cycle, kind, what, index in sorted(events, key=lambda event: event[:2]):
        if kind == 0:
            level -= 1
            loading.discard(what)
        elif kind == 1:
            loading.add(what)
        else:
            level += 1
            highest = max(highest, level)
            if level - len(loading) - ledger.free_at(cycle) >= mark:
                found.append((cycle, what, index, level))
    return found, highest


async def lift_round(env, code, ledger, name, first_onu, fill_gap, spacing):
    """One burst that fills the decoder slots, then single codewords after the given idle words.

    Returns the failures, the number of lifts and the number of codewords stopped below the floor.
    """
    failures = []
    since = env.engine.cycle
    records_before = len(env.epoch.records)
    plans = [env.burst(first_onu, 0, code, burst_words(code, 4), D32, window=2, lead_words=WIDE_LEAD_WORDS,
                       codeword_ebn0=[RANDOM_LLRS] * 4)]
    for number, idle in enumerate((fill_gap,) + tuple(spacing)):
        plans.append(env.burst(first_onu + 1 + number, 0, code, burst_words(code, 1), D32, window=2,
                               after=LANES * (plans[-1].last_word + 1 + idle), codeword_ebn0=[RANDOM_LLRS]))
    placed = tuple((later.lock - later.image.delim_end) // LANES - earlier.last_word - 1
                   for earlier, later in zip(plans, plans[1:]))
    if placed != (fill_gap,) + tuple(spacing):
        failures.append(f"stimulus: {name}: idle words {placed}, planned {(fill_gap,) + tuple(spacing)}")
    while env.mac.pending():
        await env.cycles(20)
    await env.drain()

    # lifts of the level, each with the four decoder slots still short of the floor
    iteration = 4 * code.m_b
    starts = codeword_starts_of(env, plans, code)
    if len(starts) != 8:
        failures.append(f"stimulus: {name}: {len(starts)} codewords started, 8 planned")
    lifted, highest = lifts(starts, ledger, since, WIDE_HIGH_MARK)
    for cycle, onu, index, level in lifted:
        ages = {}
        for load_cycle, dslot, _ in ledger.loads:
            if since <= load_cycle < cycle:
                ages[dslot] = cycle - load_cycle
        if len(ages) < 4 or max(ages.values()) >= (WIDE_FLOOR - 1) * iteration:
            failures.append(f"stimulus: {name}: ONU {onu} codeword {index} lifted the level to {level} in cycle "
                            f"{cycle} with decoder slots loaded {ages} cycles before, not four below the floor")
    seen = ledger.peak(since, env.engine.cycle)
    if seen != highest:
        failures.append(f"{name}: ingest level peaked at {seen}, {highest} from the codeword starts and releases")

    onus = {plan.txn.onu for plan in plans}
    mine = [rec for rec in env.epoch.records[records_before:] if rec.onu in onus and not rec.aborted]
    stopped = [rec for rec in mine if rec.failed and rec.iters < WIDE_FLOOR]
    text = (f"{name}: idle words {fill_gap} then {', '.join(map(str, spacing))}, lifted by "
            + (", ".join(f"ONU {onu} in cycle {cycle}" for cycle, onu, _, _ in lifted) or "none")
            + ", stopped below the floor: " + (", ".join(rec.brief() for rec in stopped) or "none"))
    env.log.info(text)
    if len(stopped) != len(lifted):
        failures.append(f"{text}: {len(stopped)} stopped, {len(lifted)} expected")
    if len(mine) != 8:
        failures.append(f"{name}: {len(mine)} decoded records of 8 codewords")
    return failures, len(lifted), len(stopped)


@bounded(CYCLE_LIMITS)
async def test_sched_stop_per_lift(dut):
    """A 64-column code at the high-water mark: one codeword stops below the floor per codeword that lifts the
    level to the mark."""
    code = wide_code(ZMAX)
    env = await start.bring_up(dut, "test_sched_stop_per_lift", [(0, code)], rate=1.0, ready_prob=1.0,
                               stall_prob=0.0, allow_forced_stop=True)
    env.pattern.jitter = 0.0
    await env.fw.set_profile(0, D32, max_err=3, window=2, code_slot=0)
    await env.fw.set_budget(floor=WIDE_FLOOR, cap=WIDE_FLOOR)
    await env.fw.set_scheduler(credit=0, soft_mark=WIDE_SOFT_MARK, high_mark=WIDE_HIGH_MARK)
    ledger = env.engine.add(IngestLedger(env))
    await env.cycles(20)

    failures = []
    spacings = [("listed spacing", LISTED_SPACING)]
    spacings += [(f"drawn spacing {n + 1}", tuple(env.random.randint(*SPACING_RANGE) for _ in range(3)))
                 for n in range(DRAWN_SPACINGS)]
    lifted = stopped = 0
    differ = []
    for number, (name, spacing) in enumerate(spacings):
        found, lifts_seen, stops_seen = await lift_round(env, code, ledger, name, 100 + 8 * number,
                                                         env.random.randint(*FILL_GAP), spacing)
        failures += found
        lifted += lifts_seen
        stopped += stops_seen
        if stops_seen != lifts_seen:
            differ.append(name)
    env.log.info(f"forced stops at Z = {code.z}, one per lift: {len(spacings)} spacings, {lifted} codewords lifted "
                 f"the level to SC_HIGH_MARK, {stopped} stopped below the floor, spacings that differ: "
                 f"{', '.join(differ) or 'none'}")
    overflows = await env.fw.read(rm.CNT_OVERFLOW)
    if overflows:
        failures.append(f"CNT_OVERFLOW reads {overflows}")
    await finish(env, failures)


async def contest(env, code, bursts, credit, quantum=1, refund_matters=False):
    """Two ONUs' codewords pass the floor together and share a limited pool.

    Returns the failures found: the iteration counts and the pool level left
    must be one of the outcomes the scheduler rules allow for some order of
    the boundaries, and the ONUs' grants must keep the fairness bound. A
    codeword that converges at exactly the floor holds a grant ahead that it
    never runs. With refund_matters, no outcome without the refund may be
    among those allowed.
    """
    failures = []
    floor, cap = env.epoch.floor, env.epoch.cap
    pool_max = await env.fw.read(rm.SC_POOL_MAX)
    start = await env.fw.read(rm.SC_POOL_LEVEL)
    await env.fw.set_scheduler(credit=credit, quantum=quantum)
    before = {(r.burst, r.index) for r in env.epoch.records}
    # The lead for grant acceptance grows with every queued grant, so the
    # first burst goes far enough ahead that the others follow it at once.
    for number, (onu, channels) in enumerate(bursts):
        plan = env.burst(onu, 0, code, burst_words(code, len(channels)), D64, window=4, gap_bits=0,
                         back_words=0, lead_words=0 if number else 48 * len(bursts),
                         codeword_ebn0=[None if isinstance(c, ConvergesAt) else c for c in channels])
        for index, channel in enumerate(channels):
            if isinstance(channel, ConvergesAt):
                at = channel.iteration or floor
                set_noise(env, plan, index, CONVERGING_EBN0, converge=(at, at))
    while env.mac.pending():
        await env.cycles(20)
    await env.drain()
    mine = sorted((d for d in decoded(env) if (d.burst, d.index) not in before),
                  key=lambda d: (d.burst, d.index))
    count = sum(len(channels) for _, channels in bursts)
    if len(mine) != count:
        return [f"contest: {len(mine)} of {count} codewords decoded"]

    # A codeword of Z = 16 loads in about four cycles and admissions come at
    # most every second cycle, so codewords that arrive within 32 cycles
    # reach the floor within one iteration of each other.
    span = mine[-1].last_word_cycle - mine[0].last_word_cycle
    if span > 32:
        failures.append(f"stimulus: contest codewords arrived over {span} cycles")
    planned = [channel for _, channels in bursts for channel in channels]
    for d, channel in zip(mine, planned):
        if isinstance(channel, ConvergesAt) and d.converges != (channel.iteration or floor):
            failures.append(f"stimulus: codeword meant to converge at {channel.iteration or floor}: "
                            f"{d.describe()}")

    contenders = [Contender(d.onu, d.converges) for d in mine]
    pool = min(pool_max, start + credit * count)
    budget = Budget(floor=floor, cap=cap, quantum=quantum, pool=pool, pool_max=pool_max)
    allowed = outcomes(contenders, budget, max_offset=0)
    got = tuple(d.record.iters for d in mine)
    left = await env.fw.read(rm.SC_POOL_LEVEL)
    text = ", ".join(f"onu {d.onu} {d.record.iters} (record at {d.record.cycle}, "
                     f"last word at {d.last_word_cycle})" for d in mine)
    env.log.info(f"contest for {pool // 16} pool iterations: {text}, SC_POOL_LEVEL {left}")
    if (got, left) not in allowed:
        failures.append(f"contest for {pool} in the pool: iterations {text} leaving {left} in the pool, "
                        f"the rules allow only {sorted(allowed)}")
    if refund_matters:
        kept = outcomes(contenders, budget, max_offset=0, refunds=False)
        if set(kept) & set(allowed):
            failures.append(f"stimulus: contest for {pool} in the pool ends as {sorted(set(kept) & set(allowed))} "
                            f"with or without the refund")

    # the pool holds the credits and returned floors less the iterations run past the floor
    returned = sum(16 * (floor - d.converges) for d in mine if d.converges and d.converges < floor)
    taken = sum(max(0, n - floor) for n in got)
    if left != pool + returned - 16 * taken:
        failures.append(f"contest: SC_POOL_LEVEL reads {left} after {taken} iterations past the floor from "
                        f"{pool}, expected {pool + returned - 16 * taken}")

    # Fairness bound on grants. A codeword that converged at or past the floor
    # may have held one grant that it gave back, so its ONU's grants lie in a
    # range, and some choice within the ranges must keep the bound.
    extras = onu_extras(contenders, got, floor)
    spare = {}
    per_onu = {}
    for c, n in zip(contenders, got):
        per_onu[c.onu] = per_onu.get(c.onu, 0) + 1
        held = c.converges != 0 and c.converges == n and n >= floor
        spare[c.onu] = spare.get(c.onu, 0) + int(held)
    for a, b in itertools.combinations(sorted(extras), 2):
        bound = quantum + max(per_onu[a], per_onu[b])
        gap = max(0, abs(extras[a] - extras[b]) - (spare[b] if extras[a] > extras[b] else spare[a]))
        if gap > bound:
            failures.append(f"contest: grants of ONUs {a} and {b} differ by at least {gap} "
                            f"(iterations past the floor {extras}), bound {bound}")
    return failures


@bounded(CYCLE_LIMITS)
async def test_sched_fairness(dut):
    """Two noisy ONUs share a limited pool within the deficit round robin's fairness bound."""
    code = codes.r81(16)

    # Short codewords at the full line rate reach the decoder a few cycles
    # apart, so their floor boundaries fall within one iteration.
    env = await bring_up(dut, "test_sched_fairness", code, rate=FULL_RATE)
    failures = []
    failures += await contest(env, code, [(30, [RANDOM_LLRS]), (31, [RANDOM_LLRS])], credit=88)
    failures += await contest(env, code, [(40, [RANDOM_LLRS, RANDOM_LLRS]), (41, [RANDOM_LLRS])],
                              credit=72)
    failures += await contest(env, code, [(50, [RANDOM_LLRS]), (51, [RANDOM_LLRS, RANDOM_LLRS])],
                              credit=100)
    failures += await contest(env, code, [(60, [RANDOM_LLRS, RANDOM_LLRS]),
                                          (61, [RANDOM_LLRS, RANDOM_LLRS])], credit=64)
    await finish(env, failures)


@bounded(CYCLE_LIMITS)
async def test_sched_fairness_quantum(dut):
    """The fairness bound with SC_QUANTUM at 2, for two noisy ONUs and an ample pool."""
    code = codes.r81(16)
    env = await bring_up(dut, "test_sched_fairness_quantum", code, rate=FULL_RATE)
    failures = []
    failures += await contest(env, code, [(70, [RANDOM_LLRS]), (71, [RANDOM_LLRS])], credit=400,
                              quantum=2)
    failures += await contest(env, code, [(72, [RANDOM_LLRS, RANDOM_LLRS]), (73, [RANDOM_LLRS])],
                              credit=100, quantum=2)
    await finish(env, failures)


@bounded(CYCLE_LIMITS)
async def test_sched_fairness_three_onus(dut):
    """The fairness bound between any two of three noisy ONUs, at the default quantum and an ample pool."""
    code = codes.r81(16)
    env = await bring_up(dut, "test_sched_fairness_three_onus", code, rate=FULL_RATE)
    failures = await contest(env, code, [(80, [RANDOM_LLRS]), (81, [RANDOM_LLRS]), (82, [RANDOM_LLRS])],
                             credit=400)
    await finish(env, failures)


@bounded(CYCLE_LIMITS)
async def test_sched_refund(dut):
    """A codeword that converges at the floor gives back the grant it held ahead, and a noisy ONU spends it."""
    code = codes.r81(16)
    env = await bring_up(dut, "test_sched_refund", code, rate=FULL_RATE)
    failures = []

    # The pool holds one grant for each codeword. Both ONUs are granted an
    # iteration at boundary 7, so the pool is empty until the converging
    # codeword gives its grant back at boundary 8.
    failures += await contest(env, code, [(90, [AT_FLOOR]), (91, [RANDOM_LLRS])], credit=16,
                              refund_matters=True)
    failures += await contest(env, code, [(92, [AT_FLOOR]), (93, [RANDOM_LLRS, RANDOM_LLRS])], credit=16,
                              refund_matters=True)
    failures += await contest(env, code, [(94, [AT_FLOOR, AT_FLOOR]), (95, [RANDOM_LLRS])], credit=16,
                              refund_matters=True)
    await finish(env, failures)


@bounded(CYCLE_LIMITS)
async def test_sched_late_floor_one(dut):
    """With SC_FLOOR at 1 every grant is decided late, at the boundary just before its iteration."""
    code = codes.r81(16)
    env = await bring_up(dut, "test_sched_late_floor_one", code, rate=FULL_RATE)
    await env.fw.set_budget(floor=1, cap=16)
    failures = []
    failures += await contest(env, code, [(96, [ConvergesAt(4)]), (97, [RANDOM_LLRS])], credit=40)
    failures += await contest(env, code, [(98, [ConvergesAt(3)]), (99, [RANDOM_LLRS, RANDOM_LLRS])], credit=32)
    await finish(env, failures)


@bounded(CYCLE_LIMITS)
async def test_sched_cap_below_floor(dut):
    """SC_CAP below SC_FLOOR is accepted and the floor wins: no codeword passes the floor, and no pool is spent."""
    code = codes.r81(min(32, ZMAX))
    env = await bring_up(dut, "test_sched_cap_below_floor", code, rate=codeword_rate(code.n))
    floor, cap, credit = 10, 4, 22
    await env.fw.set_scheduler(credit=credit, pool_max=AMPLE_POOL)
    await env.fw.set_budget(floor=floor, cap=cap)
    failures = []
    for name, addr, want in (("SC_FLOOR", rm.SC_FLOOR, floor), ("SC_CAP", rm.SC_CAP, cap)):
        got = await env.fw.read(addr)
        if got != want:
            failures.append(f"{name} reads {got} after a write of {want}")

    # Codewords that do not converge ask for more at the floor, with the pool
    # holding plenty, and must stop there.
    bursts = mixed_bursts([6, 10], [15, 24, 33])
    await send(env, code, bursts, in_flight=2)
    seen = check_counts(env, lambda d: d.converges if d.converges and d.converges <= floor else floor,
                        failures, "cap below the floor")
    expect_stuck(seen, bursts, failures)

    # The pool gains a credit per codeword and the unused floor of every early convergence, and loses nothing.
    want = credit * len(seen) + sum(16 * (floor - d.record.iters) for d in seen
                                    if not d.record.failed and d.record.iters < floor)
    level = await env.fw.read(rm.SC_POOL_LEVEL)
    if level != min(want, AMPLE_POOL):
        failures.append(f"SC_POOL_LEVEL reads {level} after {len(seen)} codewords, expected {want}")
    stopped = sum(1 for d in seen if d.record.failed and d.record.iters == floor)
    env.log.info(f"cap {cap} below floor {floor}: {stopped} of {len(seen)} codewords stopped at the floor, "
                 f"SC_POOL_LEVEL {level}")
    await finish(env, failures)


@bounded(CYCLE_LIMITS)
async def test_sched_soft_above_high(dut):
    """SC_SOFT_MARK above SC_HIGH_MARK: a codeword past the floor is stopped by the high-water mark.

    A lone codeword that never converges takes pool iterations past the
    floor, because the ingest level stays below the soft mark. A second burst
    then lifts the level to the high-water mark, and the lone codeword must
    stop at its next boundary although the soft mark, the pool and the cap
    would let it go on.
    """
    code = codes.r81(min(32, ZMAX))
    env = await bring_up(dut, "test_sched_soft_above_high", code, rate=codeword_rate(code.n),
                         ready_prob=1.0, stall_prob=0.0, allow_forced_stop=True)
    floor, cap = 8, 63
    await env.fw.set_scheduler(credit=AMPLE_CREDIT, pool_max=AMPLE_POOL, soft_mark=15, high_mark=1)
    await env.fw.set_budget(cap=cap)
    failures = []
    for name, addr, want in (("SC_SOFT_MARK", rm.SC_SOFT_MARK, 15), ("SC_HIGH_MARK", rm.SC_HIGH_MARK, 1)):
        got = await env.fw.read(addr)
        if got != want:
            failures.append(f"{name} reads {got} after a write of {want}")

    lone = env.burst(44, 0, code, burst_words(code, 1), D64, window=4, codeword_ebn0=[NOISY])
    while env.pma.next_word <= lone.last_word:
        await env.cycles(20)
    lone_end = env.epoch.word_cycle[lone.last_word]

    # About twelve iterations past the floor later, one clean codeword arrives.
    iteration = 4 * code.m_b
    while env.engine.cycle < lone_end + (floor + 12) * iteration - 200:
        await env.cycles(20)
    second = env.burst(45, 0, code, burst_words(code, 1), D64, window=4, codeword_ebn0=[CLEAN])
    while env.mac.pending():
        await env.cycles(20)
    await env.drain()

    first_payload = env.epoch.word_cycle[second.lock // LANES]
    recs = [d.record for d in decoded(env) if d.onu == 44]
    if len(recs) != 1:
        failures.append(f"{len(recs)} records of the lone codeword")
    else:
        rec = recs[0]
        env.log.info(f"lone codeword: {rec.brief()}, record at cycle {rec.cycle}, second burst's payload "
                     f"from cycle {first_payload}")
        if rec.cycle < first_payload:
            failures.append(f"stimulus: the lone codeword ended at cycle {rec.cycle}, before the second "
                            f"burst arrived at {first_payload}: {rec.brief()}")
        elif rec.iters <= floor:
            failures.append(f"the lone codeword got no iteration past the floor with the level below the "
                            f"soft mark: {rec.brief()}")
        # One boundary after the mark, then the drain, unload and 14 beats to a sink that is always ready.
        limit = first_payload + iteration + 250
        if rec.iters >= cap or rec.cycle > limit:
            failures.append(f"the lone codeword went on past the high-water mark: {rec.brief()}, record at "
                            f"cycle {rec.cycle}, expected by cycle {limit}")
    await finish(env, failures)
