"""Iteration scheduler unit tests: behavioural ingest, decoder and reorder around nh_sc, every decision checked by rule."""

import os
import random
import sys
from collections import deque
from dataclasses import dataclass, replace
from pathlib import Path
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from sc_rules import Rules, pack_cwd, pages_needed

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.agents import read_int  # noqa: E402
from tb.watchdog import bounded  # noqa: E402

SEED = int(os.environ.get("NH_SEED", "1"))
TRACE = bool(os.environ.get("NH_SC_TRACE"))
TRACE_ALL = os.environ.get("NH_SC_TRACE") == "all"
ZMAX = int(os.environ.get("NH_ZMAX", "64"))

# cycle watchdog, about three times each test's simulated time at seed 1
CYCLE_LIMITS = {
    "test_admission": 4_500,
    "test_admission_meets_abort": 300,
    "test_floor_and_cap": 10_000,
    "test_pool_accounting": 2_900,
    "test_soft_mark": 3_000,
    "test_high_mark": 7_000,
    "test_high_mark_after_refusals": 2_300,
    "test_high_mark_long_load": 28_000,
    "test_high_mark_aborted_load": 18_000,
    "test_fairness": 2_900,
    "test_fairness_quantum": 2_600,
    "test_deficit_reset": 5_400,
    "test_announce_cap": 1_200,
    "test_announce_pool_empty": 600,
    "test_announce_soft_mark": 500,
    "test_announce_round_robin": 1_100,
    "test_announce_refund": 3_100,
    "test_reset_mid_traffic": 3_100,
    "test_random_busy_line": 42_000,
    "test_random_tight_pool": 38_000,
    "test_random_many_onus": 39_000,
}

PAGE_BITS = 4 * ZMAX
DEC_SLOTS = 4
ING_SLOTS = 8
TAGS = 128
DESCS = 48
PAGES = 144
ITER_MAX = 63

INPUTS = ["rst_n", "ig_sc_head_valid", "ig_sc_head_slot", "ig_sc_head_cwd", "ig_sc_level", "gs_tag_aborted",
          "dc_sc_slot_free", "dc_ig_release_valid", "dc_ig_release_slot", "dc_sc_bnd_valid", "dc_sc_bnd_dslot",
          "dc_sc_bnd_iters", "dc_sc_bnd_clean",
          "ro_sc_desc_avail", "ro_sc_next_desc", "ro_sc_pages_free", "rg_sc_floor", "rg_sc_cap", "rg_sc_pool_credit",
          "rg_sc_pool_max", "rg_sc_soft_mark", "rg_sc_high_mark", "rg_sc_quantum"]

# decoder timing: a load releases its ingest slot after its own load time,
# in order of load commands, and the first row follows the release
LOAD_TIME = 19
FIRST_ROW = 24
ROW_AFTER_RELEASE = FIRST_ROW - LOAD_TIME

# An aborted load stops reading and releases its ingest slot once the reads
# in flight have landed, at most five cycles after the abort. A load that has
# not started by then releases three cycles after the load before it.
ABORT_RELEASE = 5
QUEUED_ABORT_RELEASE = 3

# An announced last iteration frees its slot this many cycles before the
# boundary it does not report.
LAST_OFFER = 3


@dataclass
class Budget:
    floor: int = 8
    cap: int = 16
    credit: int = 22
    pool_max: int = 1024
    soft: int = 3
    high: int = 4
    quantum: int = 1


@dataclass(eq=False)
class Codeword:
    onu: int
    converges: int = 0
    iter_time: int = 48
    k: int = 3328
    s: int = 0
    fill: int = 24
    load_time: int = LOAD_TIME
    tag: int = 0
    burst: int = 0
    index: int = 0
    last: bool = True
    islot: int = -1
    dslot: int = -1
    desc: int = -1
    admit_cycle: int = -1
    release_cycle: int = -1
    stop_cycle: int = -1
    iters: int = 0
    outcome: str = ""
    announced: bool = False
    done: bool = False

    @property
    def key(self):
        return (self.burst, self.index)

    @property
    def cwd(self):
        return pack_cwd(tag=self.tag, idx=self.index, onu=self.onu, burst=self.burst, last=int(self.last),
                        s=self.s, k=self.k, n=self.k + 768)

    @property
    def pages(self):
        return pages_needed(self.cwd, PAGE_BITS)


class Ingest:
    """Eight slots filled one codeword at a time from a queue, oldest complete codeword at the head."""

    def __init__(self, bench):
        self.bench = bench
        self.reset()

    def reset(self):
        self.slots = [None] * ING_SLOTS
        self.state = ["free"] * ING_SLOTS
        self.ready_at = [0] * ING_SLOTS
        self.waiting = deque()
        self.arrivals = deque()
        self.held = 0
        self.drop_delay = 0
        self.abort_seen = {}
        self.overflows = 0

    def hold(self, count):
        """Keep count extra slots filling, so that the level can be set."""
        self.held = count

    def offer(self, codeword, at=None):
        self.arrivals.append((self.bench.cycle if at is None else at, codeword))

    def level(self):
        return sum(state != "free" for state in self.state)

    def observe(self, s, cycle):
        if s.admit and self.waiting and self.waiting[0] == s.head_slot:
            slot = self.waiting.popleft()
            self.state[slot] = "admitted"
            codeword = self.slots[slot]
            codeword.admit_cycle = cycle
            codeword.islot = slot
        if s.release_valid and self.state[s.release_slot] == "admitted":
            self.free(s.release_slot)

    def free(self, slot):
        self.state[slot] = "free"
        self.slots[slot] = None
        if slot in self.waiting:
            self.waiting.remove(slot)

    def plan(self, cycle):
        # an aborted codeword leaves drop_delay cycles after its tag shows aborted
        aborted = self.bench.aborted_next
        for slot in range(ING_SLOTS):
            codeword = self.slots[slot]
            if self.state[slot] in ("filling", "waiting") and codeword and (aborted >> codeword.tag) & 1:
                seen = self.abort_seen.setdefault(codeword.tag, cycle)
                if cycle - seen >= self.drop_delay:
                    codeword.outcome = "dropped in ingest"
                    codeword.done = True
                    self.free(slot)
        self.abort_seen = {tag: seen for tag, seen in self.abort_seen.items() if (aborted >> tag) & 1}

        for slot in range(ING_SLOTS):
            if self.state[slot] == "filling" and self.slots[slot] and self.ready_at[slot] <= cycle:
                self.state[slot] = "waiting"
                self.waiting.append(slot)

        held = [slot for slot in range(ING_SLOTS) if self.state[slot] == "held"]
        for slot in held[self.held:]:
            self.state[slot] = "free"
        for slot in range(ING_SLOTS):
            if len(held) >= self.held:
                break
            if self.state[slot] == "free":
                self.state[slot] = "held"
                held.append(slot)

        filling = any(self.state[slot] == "filling" and self.slots[slot] for slot in range(ING_SLOTS))
        if self.arrivals and self.arrivals[0][0] <= cycle and not filling:
            _, codeword = self.arrivals.popleft()
            free = [slot for slot in range(ING_SLOTS) if self.state[slot] == "free"]
            if free:
                slot = free[0]
                self.slots[slot] = codeword
                self.state[slot] = "filling" if codeword.fill else "waiting"
                self.ready_at[slot] = cycle + codeword.fill
                if not codeword.fill:
                    self.waiting.append(slot)
            else:
                self.overflows += 1
                codeword.outcome = "overflow"
                codeword.done = True

        b = self.bench
        if self.waiting:
            head = self.slots[self.waiting[0]]
            b.drive("ig_sc_head_valid", 1)
            b.drive("ig_sc_head_slot", self.waiting[0])
            b.drive("ig_sc_head_cwd", head.cwd)
        else:
            b.drive("ig_sc_head_valid", 0)
        b.drive("ig_sc_level", self.level())


@dataclass
class DecoderSlot:
    codeword: Codeword = None
    state: str = "idle"
    count: int = 0
    next_bnd: int = 0
    free_at: int = 0
    final: bool = False


class Decoder:
    """Four slots, each owning every fourth cycle, reporting a boundary after every iteration but an announced last one."""

    def __init__(self, bench):
        self.bench = bench
        self.reset()

    def reset(self):
        self.slots = [DecoderSlot() for _ in range(DEC_SLOTS)]
        self.asked = {}
        self.unload_stall = 0
        self.releases = {}
        self.last_release = 0
        self.released = 0

    def observe(self, s, cycle):
        b = self.bench
        if s.load_valid:
            slot = self.slots[s.load_dslot]
            codeword = b.by_key.get((s.load_cwd >> 31 & 0xFFFF, s.load_cwd >> 7 & 0xFFFF))
            if codeword is None:
                b.rules.fail(cycle, f"load of an unknown codeword {s.load_cwd:#x}")
            else:
                codeword.dslot = s.load_dslot
                release = max(cycle + codeword.load_time, self.last_release + 1)
                self.last_release = release
                self.releases[release] = s.load_islot
                codeword.release_cycle = release
                start = release + ROW_AFTER_RELEASE + codeword.iter_time
                start += (s.load_dslot - start) % 4
                self.slots[s.load_dslot] = DecoderSlot(codeword, "run", 0, start)
                b.reorder.take(codeword, s.next_desc)
        dslot = self.asked.pop(cycle - 1, None)
        if dslot is not None:
            slot = self.slots[dslot]
            if s.dec_valid and s.dec_dslot == dslot and not s.dec_stop and slot.count < ITER_MAX:
                slot.next_bnd = cycle - 1 + slot.codeword.iter_time
                slot.final = bool(s.dec_last)
                slot.codeword.announced = slot.final
            else:
                self.end(slot, cycle, cycle + 1)
        aborted = [slot for dslot, slot in enumerate(self.slots)
                   if slot.state == "run" and (s.aborted >> slot.codeword.tag) & 1 and dslot not in self.asked.values()]
        # loads in the order they release
        for slot in sorted(aborted, key=lambda slot: slot.codeword.release_cycle):
            slot.codeword.outcome = "aborted in decoder"
            slot.codeword.iters = slot.count
            self.abort_load(slot.codeword, cycle)
            self.finish(slot, max(cycle + 6, slot.codeword.release_cycle + 1))

    def abort_load(self, codeword, cycle):
        """Bring the release of an aborted load forward to the latest cycle in which the decoder gives it."""
        planned = codeword.release_cycle
        if planned <= cycle:
            return
        before = max((when for when in self.releases if when < planned), default=self.released)
        release = min(planned, max(cycle + ABORT_RELEASE, before + QUEUED_ABORT_RELEASE))
        if release < planned:
            self.releases[release] = self.releases.pop(planned)
            codeword.release_cycle = release
            if self.last_release == planned:
                self.last_release = release

    def end(self, slot, cycle, free_at):
        codeword = slot.codeword
        codeword.iters = slot.count
        codeword.stop_cycle = cycle
        codeword.outcome = "converged" if slot.count == codeword.converges else "stopped"
        stall = self.bench.rng.randrange(self.unload_stall + 1) if self.unload_stall else 0
        self.finish(slot, free_at + stall)

    def finish(self, slot, free_at):
        slot.state = "unload"
        slot.free_at = free_at
        self.bench.reorder.complete(slot.codeword)

    def plan(self, cycle):
        b = self.bench
        if cycle in self.releases:
            b.drive("dc_ig_release_valid", 1)
            b.drive("dc_ig_release_slot", self.releases.pop(cycle))
            self.released = cycle
        else:
            b.drive("dc_ig_release_valid", 0)
        for slot in self.slots:
            if slot.state == "run" and slot.final and cycle >= slot.next_bnd - LAST_OFFER:
                slot.count += 1
                self.end(slot, cycle, cycle)
        free = 0
        for dslot, slot in enumerate(self.slots):
            if slot.state == "unload" and cycle >= slot.free_at:
                slot.state = "idle"
            if slot.state == "idle":
                free |= 1 << dslot
        b.drive("dc_sc_slot_free", free)

        for dslot, slot in enumerate(self.slots):
            if slot.state == "run" and slot.next_bnd == cycle:
                slot.count += 1
                b.drive("dc_sc_bnd_valid", 1)
                b.drive("dc_sc_bnd_dslot", dslot)
                b.drive("dc_sc_bnd_iters", slot.count)
                b.drive("dc_sc_bnd_clean", int(slot.count == slot.codeword.converges))
                self.asked[cycle] = dslot
                return
        b.drive("dc_sc_bnd_valid", 0)


class Reorder:
    """Descriptor pool and page count, freed some time after each codeword's decoder completion."""

    def __init__(self, bench):
        self.bench = bench
        self.reset()

    def reset(self):
        self.descs = deque(range(DESCS))
        self.pages = PAGES
        self.frees = []
        self.hold_desc = False
        self.held_desc = False
        self.page_hold = 0
        self.held_pages = 0
        self.stall = False
        self.delay = (10, 60)

    def take(self, codeword, desc):
        if desc in self.descs:
            self.descs.remove(desc)
        codeword.desc = desc
        self.pages -= codeword.pages

    def complete(self, codeword):
        self.frees.append((self.bench.cycle + self.bench.rng.randint(*self.delay), codeword))

    def plan(self, cycle):
        b = self.bench
        if not self.stall:
            for entry in [entry for entry in self.frees if entry[0] <= cycle]:
                self.frees.remove(entry)
                codeword = entry[1]
                if codeword.desc >= 0:
                    self.descs.append(codeword.desc)
                    self.pages += codeword.pages
                codeword.done = True
        # Reorder gives up descriptors and pages only by allocation, so a
        # withheld resource is taken away only while no head is waiting.
        quiet = not b.ingest.waiting and not b.driven.get("ig_sc_head_valid")
        if quiet or not self.hold_desc:
            self.held_desc = self.hold_desc
        if quiet or self.page_hold < self.held_pages:
            self.held_pages = self.page_hold
        b.drive("ro_sc_desc_avail", int(bool(self.descs) and not self.held_desc))
        b.drive("ro_sc_next_desc", self.descs[0] if self.descs else 0)
        b.drive("ro_sc_pages_free", max(0, self.pages - self.held_pages))


class Bench:
    def __init__(self, dut, name, budget):
        self.dut = dut
        self.name = name
        self.log = dut._log
        self.rng = random.Random(f"{name}/{SEED}")
        self.cycle = 0
        self.budget = budget
        self.driven = {}
        self.handles = {}
        self.rst_n = 0
        self.aborted_next = 0
        self.codewords = []
        self.by_key = {}
        self.next_burst = 0
        self.next_tag = 0
        self.rules = Rules(self.log, PAGE_BITS)
        self.ingest = Ingest(self)
        self.decoder = Decoder(self)
        self.reorder = Reorder(self)
        self.on_cycle = []
        self.running = True

    def drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def read(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, name)
        return read_int(handle)

    # traffic
    def burst(self, onu, count=1, at=None, **shape):
        """Queue a burst of codewords on a fresh tag; shape gives the Codeword fields of every codeword."""
        tag = self.free_tag()
        number = self.next_burst
        self.next_burst = (self.next_burst + 1) % 65536
        made = []
        for index in range(count):
            codeword = Codeword(onu=onu, tag=tag, burst=number, index=index, last=index == count - 1, **shape)
            self.codewords.append(codeword)
            self.by_key[codeword.key] = codeword
            self.ingest.offer(codeword, at)
            made.append(codeword)
        return made

    def free_tag(self):
        busy = {c.tag for c in self.codewords if not c.done} | {t for t in range(TAGS) if (self.aborted_next >> t) & 1}
        for _ in range(TAGS):
            tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % TAGS
            if tag not in busy:
                return tag
        raise RuntimeError("no free burst tag")

    def abort(self, tag):
        self.aborted_next |= 1 << tag

    def set_budget(self, **changes):
        self.budget = replace(self.budget, **changes)

    # per-cycle loop
    async def run(self):
        while self.running:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.apply()
            await ReadOnly()
            sample = self.sample()
            self.rules.step(self.cycle, sample)
            if TRACE and sample.aborted != getattr(self, "traced_aborted", 0):
                self.traced_aborted = sample.aborted
                self.log.info(f"{self.cycle}: aborted {sample.aborted:#x} slots "
                              f"{[(d.state, d.codeword.tag if d.codeword else None) for d in self.decoder.slots]}")
            if TRACE and (sample.admit or sample.dec_valid or sample.bnd_valid or sample.release_valid or TRACE_ALL):
                self.log.info(f"{self.cycle}: head {sample.head_valid}/{sample.head_slot} level {sample.level} "
                              f"free {sample.slot_free:04b} admit {sample.admit}->{sample.load_dslot} "
                              f"release {sample.release_valid}/{sample.release_slot} "
                              f"bnd {sample.bnd_valid}/{sample.bnd_dslot}/{sample.bnd_iters}/{sample.bnd_clean} "
                              f"dec {sample.dec_valid}/{sample.dec_dslot}/{sample.dec_stop}/{sample.dec_last} "
                              f"pool {sample.pool} "
                              f"desc {sample.desc_avail} pages {sample.pages_free}")
            if sample.rst_n:
                self.ingest.observe(sample, self.cycle)
                self.decoder.observe(sample, self.cycle)
            for hook in list(self.on_cycle):
                hook(sample)
            self.plan()

    def apply(self):
        for name, value in self.pending_drive.items():
            self.drive(name, value)

    def plan(self):
        """Compute every input of the next cycle."""
        nxt = self.cycle + 1
        drives = {}
        self.pending_drive = drives
        budget = self.budget
        for port, value in (("rg_sc_floor", budget.floor), ("rg_sc_cap", budget.cap),
                            ("rg_sc_pool_credit", budget.credit), ("rg_sc_pool_max", budget.pool_max),
                            ("rg_sc_soft_mark", budget.soft), ("rg_sc_high_mark", budget.high),
                            ("rg_sc_quantum", budget.quantum)):
            drives[port] = value
        drives["rst_n"] = self.rst_n

        # aborted tags leave the vector once nothing of the burst is left
        if self.aborted_next:
            live = {c.tag for c in self.codewords if not c.done}
            for tag in range(TAGS):
                if (self.aborted_next >> tag) & 1 and tag not in live:
                    self.aborted_next &= ~(1 << tag)
        drives["gs_tag_aborted"] = self.aborted_next

        # the models drive through self.drive, so they are staged the same way
        staged = {}
        real_drive = self.drive
        self.drive = lambda name, value: staged.__setitem__(name, value)
        try:
            if self.rst_n:
                self.reorder.plan(nxt)
                self.ingest.plan(nxt)
                self.decoder.plan(nxt)
            else:
                self.decoder_idle()
        finally:
            self.drive = real_drive
        drives.update(staged)

    def decoder_idle(self):
        self.drive("dc_sc_bnd_valid", 0)
        self.drive("dc_ig_release_valid", 0)

    def sample(self):
        d = self.driven
        s = SimpleNamespace(
            rst_n=d.get("rst_n", 0), head_valid=d.get("ig_sc_head_valid", 0), head_slot=d.get("ig_sc_head_slot", 0),
            head_cwd=d.get("ig_sc_head_cwd", 0), level=d.get("ig_sc_level", 0), aborted=d.get("gs_tag_aborted", 0),
            slot_free=d.get("dc_sc_slot_free", 0), release_valid=d.get("dc_ig_release_valid", 0),
            release_slot=d.get("dc_ig_release_slot", 0), bnd_valid=d.get("dc_sc_bnd_valid", 0),
            bnd_dslot=d.get("dc_sc_bnd_dslot", 0), bnd_iters=d.get("dc_sc_bnd_iters", 0),
            bnd_clean=d.get("dc_sc_bnd_clean", 0), desc_avail=d.get("ro_sc_desc_avail", 0),
            next_desc=d.get("ro_sc_next_desc", 0), pages_free=d.get("ro_sc_pages_free", 0),
            floor=d.get("rg_sc_floor", 0), cap=d.get("rg_sc_cap", 0), credit=d.get("rg_sc_pool_credit", 0),
            pool_max=d.get("rg_sc_pool_max", 0), soft=d.get("rg_sc_soft_mark", 0),
            high=d.get("rg_sc_high_mark", 0), quantum=d.get("rg_sc_quantum", 0))
        s.admit = self.read("sc_ig_admit")
        s.load_valid = self.read("sc_dc_load_valid")
        s.alloc_valid = self.read("sc_ro_alloc_valid")
        s.dec_valid = self.read("sc_dc_dec_valid")
        s.pool = self.read("sc_rg_pool_level")
        s.dec_last = self.read("sc_dc_dec_last")
        s.load_dslot = s.load_islot = s.load_cwd = s.load_desc = s.alloc_cwd = s.alloc_pages = 0
        s.dec_dslot = s.dec_stop = 0
        if s.load_valid or s.admit or s.alloc_valid:
            s.load_dslot = self.read("sc_dc_load_dslot")
            s.load_islot = self.read("sc_dc_load_islot")
            s.load_cwd = self.read("sc_dc_load_cwd")
            s.load_desc = self.read("sc_dc_load_desc")
            s.alloc_cwd = self.read("sc_ro_alloc_cwd")
            s.alloc_pages = self.read("sc_ro_alloc_pages")
        if s.dec_valid:
            s.dec_dslot = self.read("sc_dc_dec_dslot")
            s.dec_stop = self.read("sc_dc_dec_stop")
        return s

    # waiting
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                self.rules.fail(self.cycle, f"watchdog: {what} not reached within {limit} cycles")
                return False
            await RisingEdge(self.dut.clk)
        return True

    async def drain(self, limit=20000):
        await self.wait_until(lambda: all(c.done for c in self.codewords) and not self.ingest.arrivals,
                              limit, "every codeword finished")

    async def reset(self, cycles=4, then=None):
        """Reset in mid-traffic: every model forgets its state, as the block does; then() runs before it ends."""
        self.rst_n = 0
        await self.cycles(1)
        for codeword in self.codewords:
            if not codeword.done:
                codeword.done = True
                codeword.outcome = codeword.outcome or "lost in reset"
        self.aborted_next = 0
        self.ingest.reset()
        self.decoder.reset()
        self.reorder.reset()
        await self.cycles(cycles)
        if then is not None:
            then()
        self.rst_n = 1

    def finish(self):
        self.running = False
        r = self.rules
        self.log.info(f"{len(r.admissions)} admissions, {len(r.decisions)} decisions, grants per ONU {r.grants}, "
                      f"refusals {r.refusals}, {len(r.forced)} forced stops, {self.ingest.overflows} overflows")
        assert not r.errors, f"{len(r.errors)} rule violations, first: {r.errors[0]}"


async def start(dut, name, budget=None):
    bench = Bench(dut, name, budget or Budget())

    # rst_n falls before the first rising edge, so every asynchronous reset sees an edge
    for port in INPUTS:
        bench.drive(port, int(port == "rst_n"))
    Clock(dut.clk, 2778, unit="ps").start(start_high=False)
    await Timer(2778 // 4, unit="ps")
    bench.pending_drive = {}
    bench.plan()
    bench.apply()
    cocotb.start_soon(bench.run())
    await bench.cycles(4)
    bench.rst_n = 1
    await bench.cycles(2)
    return bench


def expect(bench, condition, text):
    if not condition:
        bench.rules.fail(bench.cycle, text)


def final_iters(codewords):
    return [c.iters for c in codewords]


# directed tests
@bounded(CYCLE_LIMITS)
async def test_admission(dut):
    """Each admission condition alone holds the head back, and its release lets it in."""
    bench = await start(dut, "admission", Budget(floor=4, cap=4))
    rules = bench.rules

    # pages: one short holds the head, exactly enough admits it
    codeword = bench.burst(onu=1, k=3328, s=300, iter_time=16)[0]
    bench.reorder.page_hold = PAGES - codeword.pages + 1
    await bench.cycles(80)
    expect(bench, codeword.admit_cycle < 0, "admitted with one page short")
    bench.reorder.page_hold = PAGES - codeword.pages
    released = bench.cycle
    await bench.wait_until(lambda: codeword.admit_cycle > 0, 10, "admission once the pages are there")
    expect(bench, codeword.admit_cycle - released <= 4, f"admission {codeword.admit_cycle - released} cycles late")
    bench.reorder.page_hold = 0

    # descriptor
    bench.reorder.hold_desc = True
    codeword = bench.burst(onu=2, iter_time=16)[0]
    await bench.cycles(80)
    expect(bench, codeword.admit_cycle < 0, "admitted without a descriptor")
    bench.reorder.hold_desc = False
    await bench.wait_until(lambda: codeword.admit_cycle > 0, 10, "admission once a descriptor is free")

    # decoder slots: four long codewords take them all, the fifth waits for the first stop
    await bench.drain()
    bench.set_budget(floor=30, cap=30)
    long_ones = [bench.burst(onu=3, iter_time=16 + 4 * n, fill=0)[0] for n in range(4)]
    fifth = bench.burst(onu=4, iter_time=16, fill=0)[0]
    await bench.wait_until(lambda: fifth.admit_cycle > 0, 2000, "fifth codeword admitted")
    first_stop = min(c.stop_cycle for c in long_ones if c.stop_cycle > 0)
    expect(bench, fifth.admit_cycle > first_stop, "fifth codeword admitted before any decoder slot was free")
    expect(bench, fifth.admit_cycle - first_stop <= 6, f"fifth codeword admitted {fifth.admit_cycle - first_stop} "
                                                       "cycles after the first stop")
    await bench.drain()

    # four waiting codewords and four free slots: admissions back to back
    bench.set_budget(floor=2, cap=2)
    group = [bench.burst(onu=5 + n, fill=0, iter_time=16)[0] for n in range(4)]
    await bench.wait_until(lambda: all(c.admit_cycle > 0 for c in group), 40, "four admissions")
    cycles = sorted(c.admit_cycle for c in group)
    expect(bench, all(b - a >= 2 for a, b in zip(cycles, cycles[1:])), f"admissions closer than two cycles: {cycles}")
    expect(bench, cycles[-1] - cycles[0] <= 12, f"four admissions took {cycles[-1] - cycles[0]} cycles")
    expect(bench, sorted(c.dslot for c in group) == [0, 1, 2, 3], "four admissions did not fill four decoder slots")
    await bench.drain()

    # an aborted head that stays at the head is never admitted
    bench.ingest.drop_delay = 12
    bench.reorder.hold_desc = True
    victim = bench.burst(onu=9, fill=0)[0]
    await bench.cycles(4)
    bench.abort(victim.tag)
    await bench.cycles(2)
    bench.reorder.hold_desc = False
    await bench.cycles(16)
    expect(bench, victim.admit_cycle < 0, "head of an aborted burst admitted")
    await bench.drain()
    expect(bench, len(rules.admissions) == 11, f"{len(rules.admissions)} admissions, 11 expected")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_admission_meets_abort(dut):
    """A head that changes between decision and pulse is not admitted; an abort alone does not stop the pulse."""
    bench = await start(dut, "admission_meets_abort", Budget(floor=2, cap=2))

    for drop_delay in (0, 1, 8):
        bench.reorder.hold_desc = True
        first, second = bench.burst(onu=1, count=2, fill=0, iter_time=16)
        await bench.wait_until(lambda: bench.driven.get("ig_sc_head_valid"), 20, "head")
        bench.ingest.drop_delay = drop_delay
        marks = {}

        # The descriptor shows in cycle t, so the decision falls in t and the
        # pulse in t + 1, the cycle in which the tag shows aborted.
        def strike(sample):
            if not marks:
                marks["decision"] = bench.cycle + 1
                bench.reorder.hold_desc = False
            elif bench.cycle == marks["decision"]:
                bench.abort(first.tag)

        bench.on_cycle.append(strike)
        await bench.cycles(4)
        bench.on_cycle.remove(strike)
        await bench.drain()
        pulse = marks["decision"] + 1
        if drop_delay == 0:
            expect(bench, first.admit_cycle < 0, f"head admitted in cycle {first.admit_cycle} although it left "
                                                 f"ingest in the pulse cycle {pulse}")
        else:
            expect(bench, first.admit_cycle == pulse, f"head admitted in cycle {first.admit_cycle}, expected "
                                                      f"{pulse}, the cycle its tag showed aborted")
            expect(bench, first.outcome == "aborted in decoder", f"codeword ended as {first.outcome}")
        expect(bench, second.admit_cycle < 0, f"second codeword of the aborted burst admitted in cycle "
                                              f"{second.admit_cycle}")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_floor_and_cap(dut):
    """With a full pool and a quiet line every codeword runs to convergence or to the cap, never less, never more."""
    bench = await start(dut, "floor_and_cap", Budget(floor=8, cap=16, credit=4095, pool_max=65535))
    shapes = [(3, 3), (8, 8), (12, 12), (0, 16), (20, 16), (1, 1), (16, 16), (17, 16)]
    made = [bench.burst(onu=1, converges=c, iter_time=16 + 8 * (n % 3), at=bench.cycle + 150 * n)[0]
            for n, (c, _) in enumerate(shapes)]
    await bench.drain()
    expect(bench, final_iters(made) == [e for _, e in shapes], f"iterations {final_iters(made)}, expected "
                                                              f"{[e for _, e in shapes]}")

    bench.set_budget(floor=4, cap=4)
    await bench.cycles(4)
    made = [bench.burst(onu=1, converges=c, iter_time=16, at=bench.cycle + 120 * n)[0]
            for n, c in enumerate((0, 2, 4, 5))]
    await bench.drain()
    expect(bench, final_iters(made) == [4, 2, 4, 4], f"iterations {final_iters(made)} at floor and cap 4")

    bench.set_budget(floor=1, cap=63)
    await bench.cycles(4)
    made = bench.burst(onu=2, count=2, iter_time=16) + bench.burst(onu=2, converges=40, iter_time=16)
    await bench.drain()
    expect(bench, final_iters(made) == [63, 63, 40], f"iterations {final_iters(made)} at floor 1 and cap 63")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_pool_accounting(dut):
    """Credit per admission, refund of the unused floor, saturation at the maximum, and nothing granted past zero."""
    bench = await start(dut, "pool_accounting", Budget(floor=4, cap=40, credit=40, pool_max=160))
    rules = bench.rules

    early = [bench.burst(onu=1, converges=2, iter_time=16, at=bench.cycle + 40 * n)[0] for n in range(6)]
    await bench.drain()
    expect(bench, final_iters(early) == [2] * 6, f"early convergers ran {final_iters(early)}")
    pool = bench.read("sc_rg_pool_level")
    expect(bench, pool == 160, f"pool {pool} after six codewords of 40 + 32, expected the maximum 160")

    pair = bench.burst(onu=2, count=2, iter_time=16, fill=0)
    await bench.drain()
    extras = sum(c.iters - 4 for c in pair)
    expect(bench, extras == 10, f"two codewords got {extras} iterations past the floor from a pool of 160, "
                                "expected 10")
    pool = bench.read("sc_rg_pool_level")
    expect(bench, pool == 0, f"pool {pool} once spent, expected 0")
    expect(bench, rules.refusals.get("pool", 0) >= 2, f"refusals {rules.refusals}, expected two for want of pool")

    last = bench.burst(onu=3, converges=1, iter_time=16)
    await bench.drain()
    pool = bench.read("sc_rg_pool_level")
    expect(bench, final_iters(last) == [1] and pool == 40 + 48, f"pool {pool} after a codeword converging at 1, "
                                                                f"expected 88")

    # a credit that ends one above the maximum
    bench.set_budget(credit=13, pool_max=100)
    await bench.cycles(4)
    bench.burst(onu=3, converges=4, iter_time=16)
    await bench.drain()
    pool = bench.read("sc_rg_pool_level")
    expect(bench, pool == 100, f"pool {pool} after 88 + 13, expected the maximum 100")

    # credits alone saturate at a maximum below one credit
    bench.set_budget(credit=4095, pool_max=100)
    await bench.cycles(4)
    bench.burst(onu=4, converges=3, iter_time=16)
    await bench.drain()
    pool = bench.read("sc_rg_pool_level")
    expect(bench, pool == 100, f"pool {pool}, expected the maximum 100")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_soft_mark(dut):
    """Extra iterations stop at the first boundary with the ingest level at the soft mark."""
    budget = Budget(floor=4, cap=20, credit=4095, pool_max=65535, soft=3, high=6)
    bench = await start(dut, "soft_mark", budget)

    bench.ingest.hold(2)
    under = bench.burst(onu=1, iter_time=16)
    await bench.drain()
    expect(bench, final_iters(under) == [20], f"level under the soft mark: {final_iters(under)}, expected the cap")

    bench.ingest.hold(3)
    at = bench.burst(onu=1, iter_time=16)
    await bench.drain()
    expect(bench, final_iters(at) == [4], f"level at the soft mark: {final_iters(at)}, expected the floor")

    bench.ingest.hold(2)
    switched = bench.burst(onu=1, iter_time=32)[0]
    await bench.wait_until(lambda: switched.admit_cycle > 0, 100, "admission")
    switch = switched.admit_cycle + FIRST_ROW + 32 * 9 + 10
    await bench.wait_until(lambda: bench.cycle >= switch, 400, "switch point")
    bench.ingest.hold(3)
    await bench.drain()
    # iteration 11 was granted at boundary 9, before the level rose
    expect(bench, switched.iters == 11, f"level raised during iteration 10: stopped after {switched.iters}, "
                                        "expected 11")
    expect(bench, switched.announced, "last iteration of the codeword not announced")
    expect(bench, bench.rules.refusals.get("soft", 0) == 2, f"refusals {bench.rules.refusals}, expected 2 at the "
                                                            "soft mark")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_high_mark(dut):
    """At the high-water mark the slot with the most iterations stops, one at a time, and never under the mark."""
    budget = Budget(floor=16, cap=16, credit=4095, pool_max=65535, soft=3, high=4)
    bench = await start(dut, "high_mark", budget)
    rules = bench.rules

    # one under the mark once all four run: everything reaches the floor
    quiet = [bench.burst(onu=n, iter_time=48, at=bench.cycle + 40 * n)[0] for n in range(4)]
    await bench.wait_until(lambda: all(c.admit_cycle > 0 for c in quiet), 400, "four admissions")
    await bench.wait_until(lambda: not bench.decoder.releases, 100, "four loads released")
    await bench.cycles(4)
    bench.ingest.hold(3)
    await bench.drain()
    expect(bench, final_iters(quiet) == [16] * 4, f"level under the high-water mark: {final_iters(quiet)}")
    expect(bench, not rules.forced, f"forced stops under the high-water mark: {rules.forced}")

    # four slots at different ages, then two waiting codewords lift the level to the mark
    bench.ingest.hold(0)
    await bench.cycles(8)
    staggered = [bench.burst(onu=n, iter_time=48, at=bench.cycle + 40 * n)[0] for n in range(4)]
    await bench.wait_until(lambda: all(c.admit_cycle > 0 for c in staggered), 400, "four admissions")
    await bench.cycles(FIRST_ROW + 48 * 2)
    bench.ingest.hold(2)
    waiting = bench.burst(onu=7, count=2, iter_time=48, fill=0)
    await bench.wait_until(lambda: len(rules.forced) >= 1, 200, "first forced stop")
    await bench.cycles(200)
    expect(bench, len(rules.forced) == 1, f"forced stops {rules.forced}, expected one while the level was 4")
    bench.ingest.hold(3)
    await bench.wait_until(lambda: len(rules.forced) >= 2, 200, "second forced stop")
    await bench.drain()
    order = [key for _, _, _, key in rules.forced]
    expect(bench, order == [staggered[0].key, staggered[1].key],
           f"forced stops of {order}, expected the two oldest codewords {[staggered[0].key, staggered[1].key]}")
    expect(bench, all(c.iters == 16 for c in staggered[2:] + waiting),
           f"codewords not forced ran {final_iters(staggered[2:] + waiting)}, expected the floor")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_high_mark_after_refusals(dut):
    """Codewords loaded after a round of soft-mark refusals must still be stopped while the level stays at the mark."""
    budget = Budget(floor=8, cap=16, credit=4095, pool_max=65535, soft=3, high=4)
    bench = await start(dut, "high_mark_after_refusals", budget)
    rules = bench.rules

    staggered = [bench.burst(onu=n, iter_time=16, at=bench.cycle + 40 * n)[0] for n in range(4)]
    await bench.wait_until(lambda: all(c.admit_cycle > 0 for c in staggered), 400, "four admissions")
    await bench.cycles(FIRST_ROW + 48 * 2)

    # The four are past the floor, so the raised level refuses their extra
    # iterations. The next four are loaded with the level held at the mark.
    bench.ingest.hold(2)
    following = [bench.burst(onu=8, iter_time=16, fill=0)[0] for _ in range(6)]
    await bench.drain()
    expect(bench, any(c.iters < 8 for c in following[:4]),
           f"codewords loaded at the high-water mark ran {final_iters(following[:4])}, expected a forced stop below "
           "the floor")
    expect(bench, rules.forced, "no forced stop")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_high_mark_long_load(dut):
    """Loads that outlast 20 cycles: the level reaches the mark once per round, and exactly one codeword stops."""
    budget = Budget(floor=30, cap=30, credit=0, soft=15, high=4)
    bench = await start(dut, "high_mark_long_load", budget)
    rules = bench.rules

    # Four codewords that never converge fill the decoder slots, and four
    # more lift the level to the mark while the first four are far from the
    # floor. The load into the slot that the forced stop frees takes longer
    # than 20 cycles to release its ingest slot.
    for load_time in (45, 32, 60):
        running = [bench.burst(onu=n, iter_time=48, at=bench.cycle + 30 * n)[0] for n in range(4)]
        await bench.wait_until(lambda: all(c.admit_cycle > 0 for c in running), 400, "four admissions")
        await bench.cycles(48 * 4)
        waiting = [bench.burst(onu=4 + n, iter_time=48, load_time=load_time, at=bench.cycle + 40 * n)[0]
                   for n in range(4)]
        before = len(rules.forced)
        await bench.drain()
        forced = rules.forced[before:]
        stopped = [c for c in running + waiting if c.iters < budget.floor]
        expect(bench, len(forced) == 1 and len(stopped) == 1,
               f"loads of {load_time} cycles: forced stops {forced}, codewords below the floor "
               f"{[(c.key, c.iters) for c in stopped]}, expected one")
        first = min(waiting, key=lambda c: c.admit_cycle)
        expect(bench, first.release_cycle - first.admit_cycle > 20,
               f"stimulus: the load after the forced stop released its ingest slot "
               f"{first.release_cycle - first.admit_cycle} cycles after its command")
        bench.log.info(f"loads of {load_time} cycles: iterations {final_iters(running + waiting)}")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_high_mark_aborted_load(dut):
    """An aborted slot whose load is still in flight counts twice against the high-water mark."""
    budget = Budget(floor=30, cap=30, credit=0, soft=15, high=3)
    bench = await start(dut, "high_mark_aborted_load", budget)
    rules = bench.rules

    # Four codewords are loaded one after another and the second one's burst
    # is aborted while the first load still holds the queue. Its load frees
    # one ingest slot and its decoder slot another, so the net level is the
    # number of waiting codewords less one. Three waiting stay under the
    # mark, and a fourth lifts the level to it, which forces exactly one stop.
    for waiting_count, expected in ((3, 0), (4, 1)):
        first = bench.burst(onu=1, iter_time=48, fill=0)[0]
        victim = bench.burst(onu=2, iter_time=48, fill=0)[0]
        others = [bench.burst(onu=3 + n, iter_time=48, fill=0)[0] for n in range(2)]
        await bench.wait_until(lambda: victim.admit_cycle > 0, 100, "admission of the codeword to abort")
        bench.abort(victim.tag)
        waiting = [bench.burst(onu=5 + n, iter_time=48, fill=0)[0] for n in range(waiting_count)]

        # stimulus: the ingest level while the aborted load is in flight
        levels = []

        def watch(sample):
            aborted = (sample.aborted >> victim.tag) & 1
            if aborted and victim.release_cycle >= bench.cycle:
                levels.append(sample.level)

        bench.on_cycle.append(watch)
        before = len(rules.forced)
        await bench.drain()
        bench.on_cycle.remove(watch)

        forced = rules.forced[before:]
        ran = [first] + others + waiting
        stopped = [c for c in ran if c.iters < budget.floor]
        expect(bench, victim.outcome == "aborted in decoder", f"aborted codeword ended as {victim.outcome}")
        expect(bench, max(levels, default=0) == 4 + waiting_count,
               f"stimulus: ingest level at most {max(levels, default=0)} while the aborted load was in flight, "
               f"expected {4 + waiting_count}")
        expect(bench, len(forced) == expected and len(stopped) == expected,
               f"{waiting_count} waiting codewords: forced stops {forced}, codewords below the floor "
               f"{[(c.key, c.iters) for c in stopped]}, expected {expected}")
        if expected:
            expect(bench, stopped == [first], f"forced stop of {[c.key for c in stopped]}, expected the first "
                                              f"codeword {first.key}, which has the lowest slot")
        bench.log.info(f"{waiting_count} waiting: iterations {final_iters(ran)}, levels in flight "
                       f"{sorted(set(levels))}")
    bench.finish()


async def fairness_round(bench, onus, extra_pool, iter_time=16):
    """Codewords of several ONUs reach the floor together and share a pool of extra_pool iterations."""
    before = dict(bench.rules.grants)
    count = sum(onus.values())
    bench.set_budget(credit=-(-extra_pool * 16 // count))
    await bench.cycles(4)
    made = []
    for onu, codewords in onus.items():
        for _ in range(codewords):
            made += bench.burst(onu=onu, iter_time=iter_time, fill=0)
    await bench.drain()
    granted = {onu: bench.rules.grants.get(onu, 0) - before.get(onu, 0) for onu in onus}
    admitted = [c.admit_cycle for c in made]
    return granted, max(admitted) - min(admitted)


@bounded(CYCLE_LIMITS)
async def test_fairness(dut):
    """Two ONUs that reach the floor together share the pool within the specification's bound."""
    bench = await start(dut, "fairness", Budget(floor=4, cap=63, pool_max=65535, quantum=1))
    for onus in ({1: 3, 2: 1}, {3: 2, 4: 2}, {5: 1, 6: 3}):
        granted, spread = await fairness_round(bench, onus, 24)
        larger = max(onus.values())
        first, second = granted.values()
        bench.log.info(f"ONUs {onus}: extra iterations {granted}, admissions within {spread} cycles")
        expect(bench, spread < 16, f"admissions spread over {spread} cycles, more than one iteration")
        expect(bench, abs(first - second) <= 1 + larger,
               f"extra iterations {granted} differ by more than 1 + {larger}")
        expect(bench, first + second >= 23, f"only {first + second} of 24 pooled iterations granted")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_fairness_quantum(dut):
    """Round robin with a quantum of 3 and three ONUs, each request checked against the deficit rules."""
    bench = await start(dut, "fairness_quantum", Budget(floor=4, cap=63, pool_max=65535, quantum=3))
    for onus in ({1: 2, 2: 1, 3: 1}, {4: 3, 5: 1}):
        granted, _ = await fairness_round(bench, onus, 30)
        bench.log.info(f"ONUs {onus}: extra iterations {granted}")
        expect(bench, sum(granted.values()) >= 29, f"only {sum(granted.values())} of 30 pooled iterations granted")
    expect(bench, bench.rules.refusals.get("round robin", 0) > 0,
           f"refusals {bench.rules.refusals}: no request lost the round robin")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_deficit_reset(dut):
    """An ONU that had nothing past the floor comes back as a newcomer, whatever its old deficit was."""
    bench = await start(dut, "deficit_reset", Budget(floor=4, cap=63, credit=4095, pool_max=65535, quantum=2))
    steady = bench.burst(onu=1, iter_time=16, fill=0)[0]
    await bench.wait_until(lambda: steady.admit_cycle > 0, 20, "admission")
    for n in range(8):
        # ONU 1 can lose the round robin to a visitor and stop, so it is kept busy
        if steady.stop_cycle > 0 or steady.done:
            steady = bench.burst(onu=1, iter_time=16, fill=0)[0]
        visitor = bench.burst(onu=2, converges=7, iter_time=16 + 4 * (n % 3), fill=0)[0]
        await bench.wait_until(lambda: visitor.done, 400, "visitor codeword")
        await bench.cycles(bench.rng.randrange(1, 24))
    await bench.drain()
    expect(bench, bench.rules.reset_exercised > 0,
           "no request of a returning ONU met another ONU with deficit left, so the reset was not exercised")
    bench.log.info(f"returning-ONU requests against a live deficit: {bench.rules.reset_exercised}")
    bench.finish()


# announced last iterations
def decisions_of(bench, codeword):
    return [d for d in bench.rules.decisions if d.key == codeword.key]


def expect_announced(bench, codeword, iters, reason):
    """The codeword ran iters iterations, the last one announced at the boundary before it for reason."""
    decisions = decisions_of(bench, codeword)
    final = decisions[-1] if decisions else None
    expect(bench, codeword.iters == iters, f"{codeword.key} ran {codeword.iters} iterations, expected {iters}")
    expect(bench, codeword.announced, f"{codeword.key}: last iteration not announced")
    expect(bench, final is not None and final.last and not final.stop and final.iters == iters - 1,
           f"{codeword.key}: last decision {final}, expected an announcement at boundary {iters - 1}")
    expect(bench, final is not None and final.reason == reason,
           f"{codeword.key}: announced for {final.reason if final else None}, expected {reason}")
    expect(bench, sum(d.last for d in decisions) == 1, f"{codeword.key}: {sum(d.last for d in decisions)} "
                                                       "announcements")


@bounded(CYCLE_LIMITS)
async def test_announce_cap(dut):
    """The boundary before the cap announces the last iteration, whether or not the codeword converges in it."""
    bench = await start(dut, "announce_cap", Budget(floor=4, cap=6, credit=4095, pool_max=65535))
    never, at_cap = [bench.burst(onu=1, converges=c, iter_time=16, at=bench.cycle + 200 * n)[0]
                     for n, c in enumerate((0, 6))]
    await bench.drain()
    expect_announced(bench, never, 6, "cap")
    expect_announced(bench, at_cap, 6, "cap")
    expect(bench, at_cap.outcome == "converged", f"codeword converging at the cap ended {at_cap.outcome}")
    grants = [d.iters for d in decisions_of(bench, never) if d.reason == "granted"]
    expect(bench, grants == [3, 4], f"iterations 5 and 6 granted at boundaries {grants}, expected 3 and 4")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_announce_pool_empty(dut):
    """Two iterations of credit are granted ahead, and the request that finds the pool empty is announced."""
    bench = await start(dut, "announce_pool_empty", Budget(floor=4, cap=40, credit=32, pool_max=65535))
    codeword = bench.burst(onu=1, iter_time=16)[0]
    await bench.drain()
    expect_announced(bench, codeword, 6, "pool")
    pool = bench.read("sc_rg_pool_level")
    expect(bench, pool == 0, f"pool {pool} after two granted iterations of a credit of 32")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_announce_soft_mark(dut):
    """With the ingest level at the soft mark the floor's last iteration is announced at the boundary before it."""
    bench = await start(dut, "announce_soft_mark", Budget(floor=4, cap=20, credit=4095, pool_max=65535, soft=3,
                                                          high=6))
    bench.ingest.hold(3)
    codeword = bench.burst(onu=1, iter_time=16)[0]
    await bench.drain()
    expect_announced(bench, codeword, 4, "soft")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_announce_round_robin(dut):
    """A request that loses the round robin announces its codeword's last iteration."""
    bench = await start(dut, "announce_round_robin", Budget(floor=4, cap=63, pool_max=65535, quantum=3))
    granted, _ = await fairness_round(bench, {1: 2, 2: 1, 3: 1}, 30)
    losers = [d for d in bench.rules.decisions if d.reason == "round robin"]
    expect(bench, losers, f"refusals {bench.rules.refusals}: no request lost the round robin")
    for d in losers:
        codeword = next(c for c in bench.codewords if c.key == d.key)
        expect(bench, d.last and not d.stop, f"{d.key} lost the round robin at boundary {d.iters} without an "
                                             "announcement")
        expect(bench, codeword.iters == d.iters + 1 and codeword.announced,
                      f"{d.key} lost at boundary {d.iters} and ran {codeword.iters} iterations")
    bench.log.info(f"extra iterations {granted}, round robin refusals at {[(d.key, d.iters) for d in losers]}")
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_announce_refund(dut):
    """An iteration granted ahead goes back to the pool when its codeword converges, is aborted, is forced or
    meets a lowered cap."""
    bench = await start(dut, "announce_refund", Budget(floor=4, cap=20, credit=64, pool_max=65535))
    # converges at 6 holding a grant of iteration 7: only 5 and 6 are charged
    converging = bench.burst(onu=1, converges=6, iter_time=16)[0]
    levels = []
    bench.on_cycle.append(lambda sample: levels.append(sample.pool) if 0 < converging.admit_cycle < bench.cycle
                          else None)
    await bench.drain()
    pool = bench.read("sc_rg_pool_level")
    expect(bench, converging.iters == 6 and not converging.announced, f"converging codeword ran "
                                                                      f"{converging.iters}, announced "
                                                                      f"{converging.announced}")
    expect(bench, pool == 64 - 32, f"pool {pool} after a codeword converged at 6, expected {64 - 32}")
    expect(bench, min(levels, default=None) == 64 - 48, f"pool fell to {min(levels)}, expected {64 - 48} while iteration 7 "
                                          "was granted")

    # aborted while it holds a grant
    start_pool = bench.read("sc_rg_pool_level")
    aborted = bench.burst(onu=2, iter_time=16)[0]
    await bench.wait_until(lambda: any(d.key == aborted.key and d.iters == 5 for d in bench.rules.decisions),
                           400, "boundary 5 of the codeword to abort")
    await bench.cycles(4)
    bench.abort(aborted.tag)
    await bench.drain()
    await bench.cycles(4)
    pool = bench.read("sc_rg_pool_level")
    expected = start_pool + 64 - 16 * (6 - 4)
    expect(bench, aborted.outcome == "aborted in decoder", f"codeword ended as {aborted.outcome}")
    expect(bench, pool == expected, f"pool {pool} after an abort during iteration 6, expected {expected}: the "
                                    "grant of iteration 7 given back")

    # forced by the high-water mark while it holds a grant
    bench.set_budget(high=2, soft=4)
    start_pool = bench.read("sc_rg_pool_level")
    forced = bench.burst(onu=3, iter_time=48, fill=0)[0]
    await bench.wait_until(lambda: any(d.key == forced.key and d.iters == 5 for d in bench.rules.decisions),
                           800, "boundary 5 of the codeword to force")
    bench.ingest.hold(2)
    await bench.drain()
    bench.ingest.hold(0)
    await bench.cycles(4)
    final = decisions_of(bench, forced)[-1]
    pool = bench.read("sc_rg_pool_level")
    expected = start_pool + 64 - 16 * (forced.iters - 4)
    expect(bench, final.stop and final.reason == "forced" and final.iters == forced.iters,
           f"codeword at the high-water mark ended with {final}")
    expect(bench, forced.iters > 4, f"forced codeword ran {forced.iters}, expected past the floor")
    expect(bench, pool == expected, f"pool {pool} after a forced stop at {forced.iters}, expected {expected}")

    # SC_CAP lowered to 6 after iteration 7 was granted at boundary 5
    bench.set_budget(high=4, soft=3)
    start_pool = bench.read("sc_rg_pool_level")
    capped = bench.burst(onu=4, iter_time=32, fill=0)[0]
    await bench.wait_until(lambda: any(d.key == capped.key and d.iters == 5 for d in bench.rules.decisions),
                           800, "boundary 5 of the codeword to cap")
    bench.set_budget(cap=6)
    await bench.drain()
    await bench.cycles(4)
    final = decisions_of(bench, capped)[-1]
    pool = bench.read("sc_rg_pool_level")
    expected = start_pool + 64 - 16 * 2
    expect(bench, capped.iters == 6 and final.stop and final.reason == "cap",
           f"codeword under a lowered cap ran {capped.iters}, last decision {final}")
    expect(bench, pool == expected, f"pool {pool} after a stop at the lowered cap, expected {expected}")
    bench.finish()


# random traffic
@dataclass
class Traffic:
    onus: int = 4
    gap: tuple = (20, 120)
    burst: tuple = (1, 3)
    iter_times: tuple = (16, 32, 48)
    abort_rate: float = 0.1
    stalls: bool = True
    long_loads: float = 0.2


async def random_traffic(bench, traffic, cycles):
    rng = bench.rng
    end = bench.cycle + cycles
    next_stall = bench.cycle + rng.randrange(200, 600)
    budget = bench.budget
    while bench.cycle < end:
        onu = rng.randrange(traffic.onus)
        count = rng.randint(*traffic.burst)
        iter_time = rng.choice(traffic.iter_times)
        k = rng.randrange(1024, 3329)
        s = rng.randrange(0, k - 256)
        load_time = rng.randint(23, 60) if rng.random() < traffic.long_loads else rng.randint(12, 22)
        for codeword in bench.burst(onu=onu, count=count, iter_time=iter_time, k=k, s=s, fill=rng.randrange(8, 40),
                                    load_time=load_time):
            roll = rng.random()
            if roll < 0.3:
                codeword.converges = rng.randint(1, budget.floor)
            elif roll < 0.6:
                codeword.converges = rng.randint(budget.floor + 1, min(ITER_MAX, budget.cap + 2))
        if rng.random() < traffic.abort_rate:
            live = [c for c in bench.codewords if not c.done and c.outcome == ""]
            if live:
                bench.abort(rng.choice(live).tag)
        if traffic.stalls and bench.cycle >= next_stall:
            next_stall = bench.cycle + rng.randrange(200, 600)
            bench.reorder.hold_desc = rng.random() < 0.3
            bench.reorder.page_hold = rng.choice((0, 0, 100, 138))
            bench.reorder.stall = rng.random() < 0.2
            bench.decoder.unload_stall = rng.choice((0, 0, 20, 60))
            bench.ingest.hold(rng.choice((0, 0, 1, 2, 3)))
        await bench.cycles(rng.randint(*traffic.gap))
    bench.reorder.hold_desc = False
    bench.reorder.page_hold = 0
    bench.reorder.stall = False
    bench.decoder.unload_stall = 0
    bench.ingest.hold(0)


async def random_test(dut, name, budget, traffic, cycles=6000):
    bench = await start(dut, name, budget)
    await random_traffic(bench, traffic, cycles)
    await bench.cycles(bench.rng.randrange(1, 40))
    await bench.reset(bench.rng.randrange(1, 6))
    await random_traffic(bench, traffic, cycles)
    await bench.drain(40000)
    r = bench.rules
    expect(bench, len(r.admissions) > 20, f"only {len(r.admissions)} admissions")
    expect(bench, sum(r.grants.values()) > 0, "no extra iteration granted")
    expect(bench, sum(r.refusals.values()) > 0, "no extra iteration refused")
    bench.finish()
    return bench


@bounded(CYCLE_LIMITS)
async def test_reset_mid_traffic(dut):
    """Reset with every slot busy: outputs quiet in reset, pool back to 0, a head admitted in the first cycle after."""
    bench = await start(dut, "reset_mid_traffic", Budget(floor=4, cap=12, credit=64, pool_max=512))
    for n in range(3):
        for onu in range(6):
            bench.burst(onu=onu, iter_time=16 + 8 * (onu % 3), converges=(0, 3, 6)[onu % 3], fill=10)
        await bench.wait_until(lambda: sum(c.admit_cycle > 0 and not c.done for c in bench.codewords) >= 4, 400,
                               "four codewords decoding")
        await bench.cycles(bench.rng.randrange(40, 160))
        expect(bench, bench.read("sc_rg_pool_level") > 0 or n == 0, "pool empty before the reset")
        heads = []
        await bench.reset(n + 1, then=lambda: heads.extend(bench.burst(onu=7, fill=0, iter_time=16)))
        first = heads[0]
        seen = {}

        def first_cycle(sample):
            if sample.rst_n and not seen:
                seen["cycle"] = bench.cycle
                seen["head"] = sample.head_valid
                seen["pool"] = sample.pool

        bench.on_cycle.append(first_cycle)
        await bench.wait_until(lambda: first.admit_cycle > 0, 10, "admission after reset")
        bench.on_cycle.remove(first_cycle)
        expect(bench, seen.get("head") == 1, "no head in the first cycle after reset")
        expect(bench, seen.get("pool") == 0, "pool not cleared by the reset")
        expect(bench, first.admit_cycle == seen.get("cycle", 0) + 1,
               f"head shown in cycle {seen.get('cycle')} after reset was admitted in cycle {first.admit_cycle}")
        await bench.drain()
    bench.finish()


@bounded(CYCLE_LIMITS)
async def test_random_busy_line(dut):
    """Short gaps fill ingest past both marks, with stalls on every neighbour and a reset."""
    await random_test(dut, "busy_line", Budget(), Traffic(onus=4, gap=(10, 60)))


@bounded(CYCLE_LIMITS)
async def test_random_tight_pool(dut):
    """A small credit and pool, so most requests meet an empty pool or lose the round robin."""
    await random_test(dut, "tight_pool", Budget(floor=4, cap=24, credit=8, pool_max=96, soft=4, high=6, quantum=2),
                      Traffic(onus=3, gap=(30, 90), iter_times=(16, 24)))


@bounded(CYCLE_LIMITS)
async def test_random_many_onus(dut):
    """Eight ONUs with aborts, a quantum of 2 and marks that move the level around the soft mark."""
    await random_test(dut, "many_onus", Budget(floor=6, cap=20, credit=40, pool_max=2048, soft=2, high=5, quantum=2),
                      Traffic(onus=8, gap=(20, 100), abort_rate=0.3))
