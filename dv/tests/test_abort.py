"""Top-level tests of aborts in every stage of a codeword, of late grants and of reset under traffic."""

import os
from dataclasses import dataclass, field

import cocotb

from nh_model import codes, fixed
from nh_model.channel import decoder_input
from nh_model.cut import cut

from tb import regmap as rm
from tb.agents import Agent, read_int
from tb.defs import cwd_field
from tb.line import D64, FULL_RATE, LANES, QUARTER_RATE
from tb.regmap import Record
from tb.start import bring_up, settle_grants
from tb.tlm import Tlm
from tb.watchdog import bounded, size_scale

ZMAX = int(os.environ.get("NH_ZMAX", "64"))

# cycle watchdog, about three times each test's simulated time at seed 1, scaled with the sizes the test reads
SIZE = size_scale(ZMAX)
CYCLE_LIMITS = {
    "test_abort_stages": 80_000 * SIZE,
    "test_late_after_late": 22_000 * SIZE,
    "test_reset_midtraffic": 45_000 * SIZE,
    "test_reset_held_access": 30_000 * SIZE,
    "test_miss_then_min_guard": 17_000 * SIZE,
}

# latest first presentation of a normal record after the collision word
ABORT_RECORD_CYCLES = 16 + 3 * ZMAX // 16

READY = 0.8
FOLLOWER_WINDOW = 40
STAGE_LIMIT = 20000


def cwd_fields(cwd):
    return cwd_field(cwd, "tag"), cwd_field(cwd, "burst"), cwd_field(cwd, "idx")


def r81(z):
    return codes.r81(min(z, ZMAX))


# watching the units
@dataclass
class Life:
    """Cycles at which one codeword crossed the boundaries between units, None until it did."""

    tag: int = None
    head: int = None
    load: int = None
    islot: int = None
    dslot: int = None
    desc: int = None
    released: int = None
    stopped: int = None
    written: int = None
    done: int = None
    done_aborted: bool = False
    shown: int = None
    left: int = None
    ended: int = None
    record: Record = None
    stalls: list = field(default_factory=list)


@dataclass
class AbortSeen:
    cycle: int
    tag: int
    cause: int


class StageWatch(Agent):
    """Follows every codeword through the units on the nets that the design description names.

    Codewords are keyed by (burst number, index). A hook is called after
    every sample with the cycle and is dropped once it returns True.
    """

    def __init__(self, env):
        super().__init__(env.engine)
        self.env = env
        self.hooks = []
        self.release_at = None
        self.track_stages = False
        self.default_layout = None
        self.clear()

    def clear(self):
        self.lives = {}
        self.active = set()
        self.layouts = {}
        self.tag_burst = {}
        self.words = {}
        self.finished_tags = set()
        self.aborted_tags = set()
        self.opens = []
        self.islot = {}
        self.dslot = {}
        self.desc = {}
        self.head = None
        self.aborts = []
        self.releases = []
        self.loads = []
        self.boundaries = []
        self.packet = None
        self.stage_log = {}

    def reset_done(self):
        self.clear()

    def life(self, key):
        if key not in self.lives:
            self.lives[key] = Life()
        return self.lives[key]

    def from_cwd(self, cwd):
        tag, burst, index = cwd_fields(cwd)
        self.tag_burst[tag] = burst
        key = (burst, index)
        life = self.life(key)
        life.tag = tag
        self.active.add(key)
        return key, life

    def sample(self):
        if self.engine.in_reset:
            return
        dut = self.dut
        cycle = self.engine.cycle

        # line side
        if read_int(dut.gs_co_valid) and read_int(dut.gs_co_open):
            self.opens.append((cycle, read_int(dut.gs_co_tag)))
        if read_int(dut.co_ig_valid):
            tag = read_int(dut.co_ig_tag)
            if read_int(dut.co_ig_first):
                self.words[tag] = []
                self.finished_tags.discard(tag)
                self.aborted_tags.discard(tag)
            self.words.setdefault(tag, []).append(cycle)
            if read_int(dut.co_ig_last):
                self.finished_tags.add(tag)

        # ingest and scheduler
        self.head = None
        if read_int(dut.ig_sc_head_valid):
            key, life = self.from_cwd(read_int(dut.ig_sc_head_cwd))
            self.head = key
            if life.head is None:
                life.head = cycle
        if read_int(dut.sc_dc_load_valid):
            key, life = self.from_cwd(read_int(dut.sc_dc_load_cwd))
            life.load = cycle
            life.islot = read_int(dut.sc_dc_load_islot)
            life.dslot = read_int(dut.sc_dc_load_dslot)
            life.desc = read_int(dut.sc_dc_load_desc)
            self.islot[life.islot] = key
            self.dslot[life.dslot] = key
            self.desc[life.desc] = key
            self.loads.append((cycle, key))

        # decoder
        if read_int(dut.dc_ig_release_valid):
            key = self.islot.pop(read_int(dut.dc_ig_release_slot), None)
            if key is not None:
                self.lives[key].released = cycle
        if read_int(dut.dc_sc_bnd_valid):
            key = self.dslot.get(read_int(dut.dc_sc_bnd_dslot))
            self.boundaries.append((cycle, key, read_int(dut.dc_sc_bnd_iters), read_int(dut.dc_sc_bnd_clean)))
        if read_int(dut.sc_dc_dec_valid) and read_int(dut.sc_dc_dec_stop):
            key = self.dslot.get(read_int(dut.sc_dc_dec_dslot))
            if key is not None and self.lives[key].stopped is None:
                self.lives[key].stopped = cycle
        if read_int(dut.dc_ro_wr_valid):
            key = self.desc.get(read_int(dut.dc_ro_wr_desc))
            if key is not None and self.lives[key].written is None:
                self.lives[key].written = cycle
        if read_int(dut.dc_ro_done_valid):
            key = self.desc.get(read_int(dut.dc_ro_done_desc))
            if key is not None:
                self.lives[key].done = cycle
                self.lives[key].done_aborted = bool(read_int(dut.dc_ro_done_aborted))

        # output stream
        if read_int(dut.out_tvalid):
            ready = read_int(dut.out_tready)
            if read_int(dut.out_tuser):
                rec = Record.unpack(read_int(dut.out_tdata))
                key = (rec.burst, rec.index)
                life = self.life(key)
                self.active.add(key)
                if life.shown is None:
                    life.shown = cycle
                    life.record = rec
                if ready:
                    life.left = cycle
                    self.packet = key
            elif not ready and self.packet is not None:
                self.lives[self.packet].stalls.append(cycle)
            if ready and read_int(dut.out_tlast) and self.packet is not None:
                self.lives[self.packet].ended = cycle
                self.active.discard(self.packet)
                self.packet = None

        # burst table
        if read_int(dut.gs_abort_valid):
            tag = read_int(dut.gs_abort_tag)
            self.aborts.append(AbortSeen(cycle, tag, read_int(dut.gs_abort_cause)))
            self.aborted_tags.add(tag)
        if read_int(dut.ro_gs_release_valid):
            self.releases.append((cycle, read_int(dut.ro_gs_release_tag)))

        if self.track_stages:
            self.stage_log[cycle] = self.stages(cycle)
        self.hooks = [hook for hook in self.hooks if not hook(cycle)]
        if self.release_at is not None and cycle >= self.release_at - 1:
            # the held word is presented in the next cycle
            self.release_at = None
            self.env.pma.release()

    def tag_opened_after(self, cycle):
        return next((tag for c, tag in self.opens if c >= cycle), None)

    # stage of a codeword at a cycle
    def filling(self, tag, cycle):
        """Index of the codeword of tag that had only part of its bits in ingest at cycle, else None."""
        layout = self.layouts.get(tag, self.default_layout)
        words = sum(1 for c in self.words.get(tag, []) if c <= cycle)
        if layout is None or not words:
            return None
        index, offset = divmod(LANES * words, layout.n_tx)
        if index < layout.count and 0 < offset < layout.length(index):
            return index
        return None

    def complete_waiting(self, cycle):
        """Codewords whose last bit has gone to ingest by cycle and that have not been loaded."""
        count = 0
        for tag, cycles in self.words.items():
            layout = self.layouts.get(tag, self.default_layout)
            burst = self.tag_burst.get(tag)
            if layout is None or burst is None or tag in self.aborted_tags:
                continue
            bits = LANES * sum(1 for c in cycles if c <= cycle)
            for index in range(layout.count):
                if layout.start(index) + layout.length(index) > bits:
                    break
                life = self.lives.get((burst, index))
                if life is None or life.load is None or life.load > cycle:
                    count += 1
        return count

    def stage_of(self, key, cycle):
        life = self.lives.get(key)
        if life is None:
            return None

        def by(value):
            return value is not None and value <= cycle

        if by(life.ended):
            return "delivered"
        if by(life.left):
            return "output"
        if by(life.done):
            return "aborted" if life.done_aborted else "reorder"
        for stage, value in (("unloading", life.written), ("draining", life.stopped),
                             ("decoding", life.released), ("loading", life.load), ("waiting", life.head)):
            if by(value):
                return stage
        return None

    def stages(self, cycle):
        """Stages that hold a codeword at cycle, each with the latest cycle at which one entered it."""
        found = {}
        for key in self.active:
            stage = self.stage_of(key, cycle)
            if stage in (None, "delivered", "aborted"):
                continue
            if stage == "waiting" and self.head != key:
                continue
            life = self.lives[key]
            entered = {"waiting": life.head, "loading": life.load, "decoding": life.released,
                       "draining": life.stopped, "unloading": life.written, "reorder": life.done,
                       "output": life.left}[stage]
            found[stage] = max(found.get(stage, entered), entered)
        for tag in self.words:
            if tag not in self.finished_tags and tag not in self.aborted_tags and self.filling(tag, cycle) is not None:
                found["filling"] = cycle
        if "waiting" not in found and self.complete_waiting(cycle):
            found["waiting"] = cycle
        return found


def model_iters(plan, index, floor):
    """Iteration at which the model converges for codeword index of a placed burst, None if not within floor."""
    image = plan.image
    code = image.code
    layout = cut(code.n, code.k, image.puncture, image.shorten, image.words)
    start = image.preamble_bits + image.delim.length + layout.start(index)
    tx = image.llr[start:start + layout.length(index)]
    llr = decoder_input(tx, code.n, code.k, image.puncture, layout.shortening(index))
    result = fixed.decode(code, llr, floor)
    return result.iters if result.converged else None


async def read_back(env, expected, failures):
    for addr, want in expected.items():
        got = await env.fw.read(addr)
        if got != want:
            failures.append(f"register {addr:#06x} reads {got:#x}, expected {want:#x}")


# aborts in every stage
STAGES = {
    "filling": "filling in ingest",
    "waiting": "complete in ingest, waiting for a decoder slot",
    "loading": "loading into the decoder",
    "decoding": "decoding",
    "draining": "stopped, draining before unload",
    "unloading": "unloading into reorder",
    "reorder": "complete in reorder, behind a held record",
    "payload": "on the output with its payload beats held by the sink",
    "record": "record beat leaving in the cycle of the abort pulse",
    "record_next": "record beat leaving in the cycle after the abort pulse",
}


@dataclass
class AbortCase:
    stage: str
    victim: object
    follower: object
    next_burst: object
    collision_word: int
    burst: int
    tag: int = None
    target: tuple = None
    abort: AbortSeen = None
    landed: str = ""
    failures: list = field(default_factory=list)


class AbortRun:
    """Places a victim burst whose collision word is held back until a codeword reaches the stage."""

    def __init__(self, env, watch, code):
        self.env = env
        self.watch = watch
        self.code = code
        self.latency = None

    def trigger(self, case, iters):
        env, watch, sink = self.env, self.watch, self.env.sink
        stage, burst = case.stage, case.burst
        cycles_per_iteration = 4 * self.code.m_b

        def ours():
            return [key for key in watch.active if key[0] == burst]

        def release(cycle, key, land=None):
            # land is the cycle in which the abort pulse is wanted
            case.target = key
            land = cycle + 1 + self.latency if land is None else land
            at = land - self.latency
            if at <= cycle:
                case.failures.append(f"abort latency of {self.latency} cycles is too long to aim at cycle {land}")
                at = cycle + 1
            watch.release_at = at
            return at

        def waiting(cycle):
            key = watch.head
            if key is not None and key[0] == burst and not read_int(env.dut.dc_sc_slot_free):
                release(cycle, key)
                return True
            return False

        def entered(attribute):
            def hook(cycle):
                for key in ours():
                    if getattr(watch.lives[key], attribute) == cycle:
                        release(cycle, key)
                        return True
                return False
            return hook

        # a codeword with at least two iterations to go
        def decoding(cycle):
            for key in ours():
                if watch.lives[key].released == cycle and (iters[key[1]] or env.epoch.floor) >= 3:
                    release(cycle, key)
                    return True
            return False

        # The stop decision follows the clean boundary by one cycle, and that
        # boundary follows the slot's previous one by one iteration of rows.
        def stop_due(cycle):
            """Codeword of the burst whose boundary came in cycle and whose next one is clean."""
            if not watch.boundaries or watch.boundaries[-1][0] != cycle:
                return None
            _, key, count, clean = watch.boundaries[-1]
            if key is None or key[0] != burst or clean or not iters[key[1]] or count != iters[key[1]] - 1:
                return None
            return key

        def stops_before(cycle, key):
            """Whether another codeword of the burst stops before, or just after, the one of key."""
            due = cycle + cycles_per_iteration + 1
            for other in ours():
                life = watch.lives[other]
                if other == key or life.load is None or life.stopped is not None or not iters[other[1]]:
                    continue
                seen = [(c, count) for c, k, count, _ in watch.boundaries if k == other]
                if not seen:
                    continue
                last, count = seen[-1]
                if last + (iters[other[1]] - count) * cycles_per_iteration + 1 <= due + 4:
                    return True
            return False

        def draining(cycle):
            key = stop_due(cycle)
            if key is None:
                return False
            release(cycle, key, land=cycle + cycles_per_iteration + 1 + 2)
            return True

        # A waiting codeword is loaded two cycles after the stop decision of a slot.
        def loading(cycle):
            key, head = stop_due(cycle), watch.head
            if key is None or head is None or head[0] != burst or stops_before(cycle, key):
                return False
            release(cycle, head, land=cycle + cycles_per_iteration + 1 + 2 + 3)
            return True

        def reorder(cycle):
            held = any(watch.lives[key].shown is not None and watch.lives[key].left is None for key in watch.active)
            for key in ours():
                life = watch.lives[key]
                if life.done == cycle and not life.done_aborted and life.shown is None and held:
                    release(cycle, key)
                    return True
            return False

        def payload(cycle):
            for key in ours():
                life = watch.lives[key]
                if life.left == cycle and life.ended is None:
                    sink.stall = 1 << 30
                    release(cycle, key)
                    return True
            return False

        def record(offset):
            def hook(cycle):
                for key in ours():
                    life = watch.lives[key]
                    if life.shown == cycle and life.left is None:
                        at = release(cycle, key)
                        sink.forced[at + self.latency + offset] = 1
                        return True
                return False
            return hook

        return {"waiting": waiting, "loading": loading, "decoding": decoding, "draining": draining,
                "unloading": entered("written"), "reorder": reorder, "payload": payload,
                "record": record(0), "record_next": record(1)}.get(stage)

    async def run(self, number, stage):
        env, watch, code = self.env, self.watch, self.code
        sink, pma = env.sink, env.pma

        # Six full codewords, the first five at 4 dB so that they take a few
        # iterations, and the collision word in the middle of the sixth.
        words = (6 * code.n) // LANES + 1
        layout = cut(code.n, code.k, 0, 0, words)
        last = layout.count - 1
        victim = env.burst(100 + number, 0, code, words, D64, window=4,
                           codeword_ebn0=[4.0] * last + [None])
        collision_word = (victim.lock + 1 + layout.start(last) + layout.length(last) // 2) // LANES
        follower = env.burst(150 + number, 1, code, (2 * code.n) // LANES, D64, window=FOLLOWER_WINDOW,
                             collide=True, open_word=collision_word)
        next_burst = env.burst(200 + number, 0, code, (2 * code.n) // LANES, D64, window=4, ebn0_db=5.0)
        # every grant of this test is accepted, so the burst number is the grant's place
        burst = next(i for i, txn in enumerate(env.epoch.grants) if txn is victim.txn) % 65536
        case = AbortCase(stage, victim, follower, next_burst, collision_word, burst)
        iters = [model_iters(victim, j, env.epoch.floor) for j in range(last)]
        hook = self.trigger(case, iters)
        if stage != "filling":
            if self.latency is None:
                case.failures.append("abort latency not measured, the filling case runs first")
                return case
            pma.hold_word = collision_word

        # the victim at full line rate up to its abort
        while pma.next_word < victim.open_word:
            await env.cycles(1)
        env.pattern.rate = FULL_RATE
        if stage in ("reorder", "record", "record_next"):
            sink.stall = 1 << 30
        start = env.engine.cycle
        while case.tag is None and env.engine.cycle - start < 100:
            await env.cycles(1)
            case.tag = watch.tag_opened_after(start - 4)
        watch.layouts[case.tag] = layout
        if hook is not None:
            watch.hooks.append(hook)
        while True:
            seen = [a for a in watch.aborts if a.cycle >= start and a.tag == case.tag]
            if seen:
                case.abort = seen[0]
                break
            if env.engine.cycle - start > STAGE_LIMIT:
                case.failures.append(f"no codeword reached the stage within {STAGE_LIMIT} cycles")
                watch.hooks = []
                pma.release()
                break
            await env.cycles(1)
        env.pattern.rate = QUARTER_RATE
        await env.cycles(4)

        if case.abort is not None:
            latency = case.abort.cycle - env.epoch.word_cycle[collision_word]
            if self.latency is None:
                self.latency = latency
            elif latency != self.latency:
                case.failures.append(f"abort pulse {latency} cycles after the collision word, "
                                     f"{self.latency} in the first case")
            if stage == "filling":
                index = watch.filling(case.tag, case.abort.cycle)
                case.target = (case.burst, last)
                case.landed = "filling" if index == last else f"codeword {last} not filling (found {index})"
        await env.cycles(60)
        sink.stall = 0
        if stage == "payload":
            sink.ready_prob = 0.5
        if case.abort is not None and stage != "filling":
            case.landed = self.landed(case)
        await settle_grants(env)
        await env.drain()
        sink.ready_prob = READY
        return case

    def landed(self, case):
        """Where the target codeword was when the abort pulse came."""
        if case.target is None:
            return "no codeword was aimed at"
        cycle = case.abort.cycle
        life = self.watch.lives[case.target]
        stage = self.watch.stage_of(case.target, cycle)
        if case.stage == "reorder":
            return "reorder" if stage == "reorder" and (life.shown is None or life.shown > cycle) else stage
        if case.stage == "payload":
            held = cycle in life.stalls
            return "payload" if stage == "output" and life.left < cycle and held else f"{stage}, held {held}"
        if case.stage in ("record", "record_next"):
            offset = {"record": 0, "record_next": 1}[case.stage]
            gap = None if life.left is None else life.left - cycle
            return case.stage if gap == offset else f"record beat left {gap} cycles after the abort pulse"
        return stage


def timeline(watch, case):
    """Cycles of the target codeword's crossings, counted from the abort pulse."""
    life = watch.lives.get(case.target)
    if life is None or case.abort is None:
        return "no timeline"
    names = ("head", "load", "released", "stopped", "written", "done", "shown", "left", "ended")
    return " ".join(f"{name} {getattr(life, name) - case.abort.cycle:+d}" for name in names
                    if getattr(life, name) is not None)


def check_case(case, env, watch, preds):
    failures = list(case.failures)
    if case.abort is None:
        return failures
    cycle = case.abort.cycle
    where = case.stage
    if case.landed != case.stage:
        failures.append(f"{where}: the abort did not land in the stage: codeword {case.target} was "
                        f"{case.landed} at the abort pulse in cycle {cycle}")
    if case.abort.cause != rm.CAUSE_COLLISION:
        failures.append(f"{where}: abort pulse with cause {case.abort.cause}")
    released = next((c for c, tag in watch.releases if tag == case.tag and c > cycle), None)
    more = [a for a in watch.aborts if a.tag == case.tag and cycle < a.cycle and (released is None or a.cycle <= released)]
    if more:
        failures.append(f"{where}: {len(more)} more abort pulses for the burst")
    late_loads = [c for c, key in watch.loads if key[0] == case.burst and c > cycle + 1]
    if late_loads:
        failures.append(f"{where}: codeword of the aborted burst loaded at cycle {late_loads[0]}")

    victim = preds.get(id(case.victim.txn))
    if victim is None or not victim.accepted or victim.cause != rm.CAUSE_COLLISION \
            or victim.collision_word != case.collision_word:
        failures.append(f"{where}: stimulus: the model does not see the planned collision: "
                        f"{victim.describe() if victim else 'no prediction'}")
        return failures
    recs = [rec for rec in env.epoch.records if rec.burst == victim.burst]
    for rec in recs:
        life = watch.lives.get((rec.burst, rec.index))
        if life is None or life.shown is None:
            failures.append(f"{where}: record of codeword {rec.index} not seen on the output")
            continue
        if life.shown <= cycle and rec.aborted:
            failures.append(f"{where}: codeword {rec.index} was on the output before the abort as an aborted record")
        if not rec.aborted and life.ended is None:
            failures.append(f"{where}: packet of codeword {rec.index} never ended")
        decided = env.epoch.word_cycle[case.collision_word]
        if life.shown > decided + ABORT_RECORD_CYCLES and not rec.aborted:
            failures.append(f"{where}: codeword {rec.index} presented {life.shown - decided} cycles after "
                            f"the collision word as a normal record: {rec.brief()}")
    target = next((rec for rec in recs if (rec.burst, rec.index) == case.target), None)
    if case.stage in ("payload", "record", "record_next") and (target is None or target.aborted):
        failures.append(f"{where}: codeword {case.target} whose record beat left is not delivered: "
                        f"{target.brief() if target else 'no record'}")
    for plan in (case.follower, case.next_burst):
        p = preds.get(id(plan.txn))
        decoded = [rec for rec in env.epoch.records if p is not None and rec.burst == p.burst and not rec.aborted]
        if p is None or p.cause != rm.CAUSE_NONE or len(decoded) != p.count:
            failures.append(f"{where}: the next burst was not decoded in full: "
                            f"{p.describe() if p else 'no prediction'}, {len(decoded)} decoded records")
    return failures


@bounded(CYCLE_LIMITS)
async def test_abort_stages(dut):
    """A collision that lands while a codeword of the victim is in each stage from ingest to the output."""
    code = r81(64)
    env = await bring_up(dut, "test_abort_stages", [(0, code)], ready_prob=READY, stall_prob=0.0)
    watch = env.engine.add(StageWatch(env))
    fw = env.fw
    await fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await fw.set_profile(1, D64, max_err=8, window=FOLLOWER_WINDOW, code_slot=0)
    await fw.write(rm.IRQ_ENABLE, rm.IRQ_COLLISION)
    await env.cycles(60)

    runner = AbortRun(env, watch, code)
    cases = []
    counter_failures = []
    for number, stage in enumerate(STAGES):
        case = await runner.run(number, stage)
        cases.append(case)
        aborted = sum(1 for c in cases if c.abort is not None)
        count = await fw.read(rm.CNT_COLLISION)
        status = await fw.read(rm.IRQ_STATUS)
        pin = read_int(dut.irq)
        if count != aborted or status != rm.IRQ_COLLISION or not pin:
            counter_failures.append(f"{stage}: CNT_COLLISION {count} after {aborted} collisions, "
                                    f"IRQ_STATUS {status:#x}, irq {pin}")
        await fw.write(rm.IRQ_STATUS, rm.IRQ_COLLISION)
        await env.cycles(2)
        if read_int(dut.irq):
            counter_failures.append(f"{stage}: irq high after IRQ_STATUS was cleared")
        env.log.info(f"abort in stage {stage}: codeword {case.target} {case.landed or 'not reached'} at the "
                     f"pulse in cycle {case.abort.cycle if case.abort else None}, abort latency {runner.latency}; "
                     + timeline(watch, case))

    await env.check_statistics()
    errors = env.check()
    preds = {id(p.grant): p for p in env.predictions}
    for case in cases:
        errors += check_case(case, env, watch, preds)
        recs = [rec for rec in env.epoch.records if rec.onu == case.victim.txn.onu]
        env.log.info(f"{case.stage}: records " + " ".join(f"{r.index}{'A' if r.aborted else ''}" for r in recs))
    errors += counter_failures
    for name, addr in (("CNT_MISS", rm.CNT_MISS), ("CNT_LATE", rm.CNT_LATE), ("CNT_OVERFLOW", rm.CNT_OVERFLOW),
                       ("CNT_REJECT", rm.CNT_REJECT)):
        value = await fw.read(addr)
        if value:
            errors.append(f"{name} reads {value}")
    env.report(errors)


@bounded(CYCLE_LIMITS)
async def test_late_after_late(dut):
    """Two late grants in a row, the second starting no later than the first, then a burst that decodes."""
    code = r81(16)
    env = await bring_up(dut, "test_late_after_late", [(0, code)])
    fw = env.fw
    await fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await fw.write(rm.IRQ_ENABLE, rm.IRQ_LATE)
    env.burst(30, 0, code, 8, D64, window=4)
    await settle_grants(env)
    await env.drain()

    # The second grant waits until the first has been found late at the head
    # of the queue, which the specification bounds by the grant lead.
    env.frames.update()
    frame, word = env.frames.frame, env.frames.word
    start = max(word - 5, 0)
    first = await env.grant(31, start, 8, 0, frame=frame)
    await env.cycles(300)
    second = await env.grant(32, start, 8, 0, frame=frame)
    await env.cycles(300)
    env.burst(33, 0, code, 8, D64, window=4, ebn0_db=5.0)
    await settle_grants(env)
    await env.drain()
    await env.check_statistics()
    errors = env.check()

    preds = {id(p.grant): p for p in env.predictions}
    for txn in (first, second):
        p = preds[id(txn)]
        if not (p.accepted and p.late):
            errors.append(f"stimulus: the model does not see a late grant: {p.describe()}")
        recs = [rec for rec in env.epoch.records if rec.onu == txn.onu]
        if len(recs) != p.count or not all(rec.aborted and rec.cause == rm.CAUSE_LATE for rec in recs):
            errors.append(f"late grant of onu {txn.onu}: " + ("; ".join(rec.brief() for rec in recs) or "no record"))
    counts = {name: await fw.read(addr) for name, addr in
              (("late", rm.CNT_LATE), ("reject", rm.CNT_REJECT), ("miss", rm.CNT_MISS))}
    if counts != {"late": 2, "reject": 0, "miss": 0}:
        errors.append(f"counters {counts}, expected two late grants and nothing else")
    status = await fw.read(rm.IRQ_STATUS)
    if status != rm.IRQ_LATE or not read_int(dut.irq):
        errors.append(f"IRQ_STATUS {status:#x}, irq {read_int(dut.irq)} after two late grants")
    env.report(errors)


# reset under traffic
RESET_STAGES = ("filling", "waiting", "loading", "decoding", "draining", "unloading", "reorder", "output")

RESET_LIMIT = 40000


def register_defaults():
    zlog = ZMAX.bit_length() - 1
    values = {rm.ID: rm.ID_VALUE, rm.CONFIG: zlog | (0x80 << 8), rm.STATUS: 0, rm.FRAME_NEXT: 0,
              rm.IRQ_STATUS: 0, rm.CNT_REJECT: 0, rm.CNT_LATE: 0, rm.CNT_COLLISION: 0, rm.CNT_OVERFLOW: 0,
              rm.CNT_MISS: 0, rm.CNT_CT_REFUSED: 0, rm.SC_FLOOR: 8, rm.SC_CAP: 16, rm.SC_POOL_CREDIT: 22,
              rm.SC_POOL_MAX: 1024, rm.SC_SOFT_MARK: 3, rm.SC_HIGH_MARK: 4, rm.SC_QUANTUM: 1,
              rm.SC_POOL_LEVEL: 0, rm.CT_STATUS: 0, rm.ct_geom(0): 0, rm.ct_geom(1): 0}
    for column in range(64):
        values[rm.ct_row(column)] = 0
    for iters in range(64):
        values[rm.hist(iters)] = 0
    for n in range(rm.PROFILES):
        for addr in (rm.prf_delim_lo(n), rm.prf_delim_hi(n), rm.prf_search(n), rm.prf_cut(n), rm.prf_mode(n)):
            values[addr] = 0
    return values


@bounded(CYCLE_LIMITS)
async def test_reset_midtraffic(dut):
    """Reset with codewords in every stage, an access on every port in the first cycle after it, then traffic."""
    code = r81(64)
    onus_before = set(range(1, 100))

    # Noisy codewords at full line rate keep the decoder slots busy and
    # ingest full, so the high-water mark and overflows are legal before the
    # reset. Traffic after it runs at a quarter of the rate and must not overflow.
    env = await bring_up(dut, "test_reset_midtraffic", [(0, code)], rate=FULL_RATE, ready_prob=0.9,
                         stall_prob=0.02, allow_overflow=True, allow_forced_stop=onus_before)
    watch = env.engine.add(StageWatch(env))
    fw = env.fw
    failures = []

    # registers away from their defaults
    await fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await fw.set_profile(5, D64, max_err=6, window=6, shorten=100, code_slot=0)
    await fw.write(rm.IRQ_ENABLE, 0x3F)
    await fw.set_budget(cap=20)
    await fw.set_scheduler(credit=40, soft_mark=2, quantum=2)
    await env.cycles(60)
    env.post_grant(99, 100, 8, 7)
    await settle_grants(env)

    stop = []

    words = (4 * code.n) // LANES
    watch.default_layout = cut(code.n, code.k, 0, 0, words)

    async def feed():
        onu = 1
        while not stop:
            if env.mac.pending() < 3 and env.epoch.line.plan_end // LANES < env.pma.next_word + 400:
                env.burst(onu, 0, code, words, D64, window=4, ebn0_db=3.5)
                onu = onu % 98 + 1
            await env.cycles(10)

    chosen = {}

    # A transfer seen in one cycle completes at the rising edge that ends it,
    # so the stages logged for a cycle are those held in the next one, when
    # rst_n falls. We also want a record delivered before the reset and two
    # complete codewords in ingest, so that one still waits if the other is
    # admitted.
    def every_stage(cycle):
        found = watch.stage_log.get(cycle, {})
        if all(stage in found for stage in RESET_STAGES) and env.epoch.records and \
                watch.complete_waiting(cycle) >= 2:
            chosen["cycle"] = cycle
            return True
        return False

    cocotb.start_soon(feed())
    watch.track_stages = True
    watch.hooks.append(every_stage)
    start = env.engine.cycle
    while "cycle" not in chosen and env.engine.cycle - start < RESET_LIMIT:
        await env.cycles(1)
    if "cycle" not in chosen:
        seen = {}
        for stages in watch.stage_log.values():
            for stage in stages:
                seen[stage] = seen.get(stage, 0) + 1
        failures.append(f"no cycle with a codeword in every stage within {RESET_LIMIT} cycles; "
                        f"cycles per stage {seen}")
    old = env.epoch

    # reset, with an access queued on every port for the first cycle after it
    after = {}
    enable_after = rm.IRQ_LATE | rm.IRQ_REJECT

    def first_accesses():
        stop.append(True)
        after["cycle"] = env.engine.cycle
        # The reset cuts every transfer seen in this cycle, so the earlier cycle's log holds.
        after["stages"] = dict(watch.stage_log.get(env.engine.cycle - 1, {}))
        watch.track_stages = False
        env.pattern.rate = QUARTER_RATE
        env.pma.next_frame_start = 0
        env.pma.push = True
        env.pma.hold_word = 6
        # A frame start in every cycle of reset, the last one included, moves
        # the frame counter that FRAME_NOW shows if the block takes any of them.
        env.pma.frame_starts_in_reset = True
        env.sink.stall = 0
        env.sink.ready_prob = 1.0
        after["write"] = env.apb.submit(rm.IRQ_ENABLE, True, enable_after)
        after["read"] = env.apb.submit(rm.IRQ_ENABLE, False)
        after["grant"] = env.post_grant(3, 100, 16, 0, frame=7)

    await env.reset(during=first_accesses, now=True)
    ready = env.engine.ready_cycle
    env.pma.frame_starts_in_reset = False
    missing = [stage for stage in RESET_STAGES if stage not in after["stages"]]
    if "cycle" in chosen and missing:
        failures.append(f"stages {missing} were empty when rst_n fell in cycle {after['cycle']}")
    env.log.info(f"rst_n fell in cycle {after['cycle']} with codewords in "
                 + ", ".join(f"{stage} (since cycle {entered})" for stage, entered in sorted(after["stages"].items())))
    if not old.records:
        failures.append("no record left before the reset")

    # the first cycle after reset
    write, read, grant = after["write"], after["read"], after["grant"]
    await read.done.wait()
    if write.cycle != ready + 1:
        failures.append(f"APB write offered in cycle {ready} completed in cycle {write.cycle}")
    if read.rdata != enable_after:
        failures.append(f"IRQ_ENABLE reads {read.rdata:#x} after the write in the first cycle")
    if not env.epoch.word_cycle or env.epoch.word_cycle[0] != ready:
        failures.append(f"first soft word driven in cycle {env.epoch.word_cycle[:1]}, reset ended in cycle {ready}")
    while env.pma.next_word < 6:
        await env.cycles(1)
    await env.cycles(8)
    now = await fw.read(rm.FRAME_NOW)
    frame, word = Tlm(env.epoch).walk()[5]
    if now != frame | (word << 16):
        failures.append(f"FRAME_NOW reads {now:#x} after six words from the first cycle, the first a frame "
                        f"start; the model says frame {frame} word {word}")
    env.pma.release()

    # registers back at their defaults
    defaults = register_defaults()
    defaults[rm.IRQ_ENABLE] = enable_after
    for onu in sorted({rec.onu for rec in old.records}):
        defaults.update({rm.onu_corr(onu): 0, rm.onu_failed(onu): 0, rm.onu_miss(onu): 0})
    await read_back(env, defaults, failures)
    if env.epoch.records or env.sink.packet is not None or grant.cycle >= 0:
        failures.append("a record or a grant acceptance before the frame counter was loaded")

    # traffic after the reset
    await fw.load_code(0, code)
    await fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await env.sync(5)
    env.burst(3, 0, code, 16, D64, window=4, open_word=env.word_of(7, 100), txn=grant, back_words=0)
    for i in range(4):
        env.burst(200 + i, 0, code, (2 * code.n) // LANES, D64, window=4, ebn0_db=5.0)
    await settle_grants(env)
    await env.drain()
    await env.check_statistics()
    errors = env.check()
    for name, addr in (("CNT_OVERFLOW", rm.CNT_OVERFLOW), ("CNT_REJECT", rm.CNT_REJECT),
                       ("CNT_COLLISION", rm.CNT_COLLISION), ("CNT_MISS", rm.CNT_MISS), ("CNT_LATE", rm.CNT_LATE)):
        value = await fw.read(addr)
        if value:
            failures.append(f"{name} reads {value} after the reset")
    if grant.cycle < 0:
        failures.append("grant offered in the first cycle after reset was never accepted")
    decoded = [rec for rec in env.epoch.records if not rec.aborted]
    if len(decoded) != len(env.epoch.records) or not decoded:
        failures.append(f"{len(env.epoch.records) - len(decoded)} aborted records after the reset")
    errors += failures
    env.report(errors)


@bounded(CYCLE_LIMITS)
async def test_reset_held_access(dut):
    """An APB write and a grant offered while rst_n is low, held until the port takes them after reset."""
    code = r81(16)
    env = await bring_up(dut, "test_reset_held_access", [(0, code)], frame_words=256)
    fw = env.fw
    await fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    for onu in range(6):
        env.burst(onu, 0, code, 16, D64, window=4, ebn0_db=5.0)
    while not env.epoch.records:
        await env.cycles(10)
    await env.cycles(env.random.randint(0, 40))

    # The write's setup phase falls in reset, and it waits in its access
    # phase. The block takes the first cycle after internal reset as its
    # setup phase, so pready rises one cycle later, after one wait state.
    held = {}
    enable = rm.IRQ_LATE | rm.IRQ_REJECT

    def offer_in_reset():
        held["write"] = env.apb.set_up_now(rm.IRQ_ENABLE, True, enable, expect_err=False)
        held["grant"] = env.post_grant(3, 100, 16, 0, frame=7)

    await env.reset(during=offer_in_reset)
    ready = env.engine.ready_cycle
    write, grant = held["write"], held["grant"]
    await write.done.wait()
    failures = []
    if write.cut_by_reset or write.cycle != ready + 1 or write.waits != 1 or write.err:
        failures.append(f"APB write held through reset completed in cycle {write.cycle} after {write.waits} wait "
                        f"states, pslverr {write.err}; internal reset ended in cycle {ready}, so cycle {ready + 1} "
                        f"with one wait state was expected")
    got = await fw.read(rm.IRQ_ENABLE)
    if got != enable:
        failures.append(f"IRQ_ENABLE reads {got:#x} after the write held through reset, expected {enable:#x}")
    if grant.cycle >= 0:
        failures.append(f"grant held through reset accepted in cycle {grant.cycle}, before the frame counter loaded")

    # the held grant is taken once the frame counter is loaded
    await fw.load_code(0, code)
    await fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await env.sync(5)
    env.burst(3, 0, code, 16, D64, window=4, open_word=env.word_of(7, 100), txn=grant, back_words=0)
    await settle_grants(env)
    await env.drain()
    errors = env.check()
    if grant.cycle < 0:
        failures.append("grant held through reset was never accepted")
    elif grant.cycle <= env.epoch.sync_cycle:
        failures.append(f"grant held through reset accepted in cycle {grant.cycle}, the frame counter was loaded "
                        f"in cycle {env.epoch.sync_cycle}")
    decoded = [rec for rec in env.epoch.records if rec.onu == 3 and not rec.aborted]
    if not decoded:
        failures.append("no decoded record of the grant held through reset")
    env.report(errors + failures)


@bounded(CYCLE_LIMITS)
async def test_miss_then_min_guard(dut):
    """Missed delimiters whose windows are still open when the next burst opens at minimum guard."""
    code = r81(16)
    env = await bring_up(dut, "test_miss_then_min_guard", [(0, code)])
    fw = env.fw
    await fw.set_profile(0, D64, max_err=8, window=4, code_slot=0)
    await fw.set_profile(1, D64, max_err=8, window=16, code_slot=0)
    await fw.write(rm.IRQ_ENABLE, rm.IRQ_MISS)
    await env.cycles(60)

    # The missed burst's window of 16 words outlasts its 8 payload words, so
    # the next window, which opens at the word after the payload, closes it.
    # The next preamble follows the missed payload within less than a word,
    # as close as a delimiter ending in the next word allows. Each pair goes
    # ahead of the grant lead, so that the lead does not widen the gap.
    def placed(plan):
        return next(start for start, llr in env.epoch.line.segments if llr is plan.image.llr)

    pairs = []
    for number in range(4):
        missed = env.burst(60 + number, 1, code, 8, D64, window=16, corrupt=True, back_words=0, lead_words=40)
        following = env.burst(70 + number, 0, code, 8 + number, D64, window=4, ebn0_db=5.0, back_words=2)
        gap = placed(following) - placed(missed) - len(missed.image.llr)
        pairs.append((missed, following, gap))
        await settle_grants(env)
    env.log.info("bits between a missed burst and the next: " + " ".join(str(gap) for _, _, gap in pairs))
    await env.drain()
    await env.check_statistics()
    errors = env.check()

    preds = {id(p.grant): p for p in env.predictions}
    for missed, following, gap in pairs:
        miss, good = preds[id(missed.txn)], preds[id(following.txn)]
        if miss.cause != rm.CAUSE_MISS or miss.window is None or miss.window[1] != following.open_word:
            errors.append(f"stimulus: the next window does not close the missed one: {miss.describe()}")
        if not 0 <= gap < LANES or following.open_word != missed.last_word + 1:
            errors.append(f"stimulus: {gap} bits between the bursts, next window at word {following.open_word}, "
                          f"missed payload ending at word {missed.last_word}")
        recs = [rec for rec in env.epoch.records if rec.burst == good.burst]
        if good.cause != rm.CAUSE_NONE or len(recs) != good.count or any(rec.aborted for rec in recs):
            errors.append(f"burst after the miss not decoded in full: {good.describe()}")
    misses = await fw.read(rm.CNT_MISS)
    status = await fw.read(rm.IRQ_STATUS)
    if misses != len(pairs) or status != rm.IRQ_MISS or not read_int(dut.irq):
        errors.append(f"CNT_MISS {misses}, IRQ_STATUS {status:#x}, irq {read_int(dut.irq)} after {len(pairs)} misses")
    env.report(errors)
