"""Decoder array unit tests: every completion checked against the fixed-point model."""

import os
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path[:0] = [str(Path(__file__).resolve().parents[2] / "model"), str(Path(__file__).resolve().parents[2])]

from nh_model import channel, codes, fixed  # noqa: E402
from tb.agents import read_int  # noqa: E402
from tb.defs import CWD_FIELDS  # noqa: E402
from tb.watchdog import bounded, size_scale  # noqa: E402

SEED = int(os.environ.get("NH_SEED", "1"))
ZMAX = int(os.environ.get("NH_ZMAX", "64"))

# cycle watchdog, about three times each test's simulated time at seed 1, scaled with the sizes the test reads
SIZE = size_scale(ZMAX)
CYCLE_LIMITS = {
    "test_codes_and_sizes": 20_000 * SIZE,
    "test_slot_reuse": 12_000 * SIZE,
    "test_mixed_lifting_sizes": 14_000 * SIZE,
    "test_abort": 6_000 * SIZE,
    "test_reset_mid_traffic": 3_000 * SIZE,
    "test_aborted_pop_keeps_mark": 1_300 * SIZE,
    "test_abort_train_unload_queue": 1_900 * SIZE,
    "test_slot_turnaround": 15_000 * SIZE,
    "test_slot_turnaround_figure": 15_000 * SIZE,
    "test_slot_turnaround_decided": 16_000 * SIZE,
    "test_slot_turnaround_decided_figure": 16_000 * SIZE,
}

DEC_SLOTS = 4
ING_SLOTS = 8
ING_DEPTH = 16
WORD_POS = 4 * ZMAX
PAGE_BITS = 4 * ZMAX
NB_MAX = 64
SHIFT_W = 8
TAGS = 128
DESCS = 48
ITER_MAX = 63
IG_RD_LAT = 2

# Outputs may lag an abort by this many cycles before it must show.
ABORT_SLACK = 4

OUTPUTS = ["dc_sc_slot_free", "dc_sc_bnd_valid", "dc_ig_rd_valid", "dc_ig_release_valid", "dc_ct_rd_valid",
           "dc_ro_wr_valid", "dc_ro_done_valid"]


def seed_of(name):
    return [SEED] + list(name.encode())


def pack_cwd(**fields):
    word = 0
    for name, value in fields.items():
        lsb, width = CWD_FIELDS[name]
        assert 0 <= value < (1 << width), name
        word |= value << lsb
    return word


def pack_nibbles(values):
    """Little-endian 4-bit packing, value j in bits 4j+3:4j."""
    nib = (np.asarray(values, dtype=np.int16) & 0xF).astype(np.uint8)
    if len(nib) % 2:
        nib = np.append(nib, 0)
    return int.from_bytes((nib[0::2] | (nib[1::2] << 4)).tobytes(), "little")


def pack_bits(bits):
    return int.from_bytes(np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes(), "little")


# model results by code, iteration limit and decoder input
decoded = {}


def model_decode(code, llr, iters):
    """fixed.decode, kept for the next call with the same code, input and limit."""
    key = (id(code), iters, np.asarray(llr).tobytes())
    found = decoded.get(key)
    if found is None or found[0] is not code:
        found = decoded[key] = (code, fixed.decode(code, llr, iters))
    return found[1]


@dataclass
class Job:
    """One codeword: decoder input, its code slot and the scheduler's plan for it."""

    name: str
    cslot: int
    llr: np.ndarray
    p: int = 0
    s: int = 0
    tag: int = 0
    cap: int = 16
    dslot: int = None
    abort: tuple = None
    stop_rule: object = None
    admit_at: int = 0
    announce: bool = None
    announced: bool = False
    code: object = None
    desc: int = -1
    islot: int = -1
    dslot_used: int = -1
    load_cycle: int = -1
    abort_cycle: int = -1
    stop_cycle: int = -1
    done_cycle: int = -1
    offered_at_stop: bool = None
    expected: object = None
    first_clean: int = None
    clean_known: int = 0
    corr_bits: int = 0
    pages: dict = field(default_factory=dict)
    boundaries: list = field(default_factory=list)
    words_read: set = field(default_factory=set)
    released: int = 0
    words: list = field(default_factory=list)
    aborted_seen: bool = False

    @property
    def iterations(self):
        """Iterations run: the boundaries reported, and an announced last iteration reports none."""
        return len(self.boundaries) + int(self.announced)

    @property
    def info_bits(self):
        return self.code.k - self.s

    @property
    def page_count(self):
        return -(-self.info_bits // PAGE_BITS)

    def expected_page(self, u):
        bits = np.zeros(PAGE_BITS, dtype=np.uint8)
        lo = u * PAGE_BITS
        hi = min(self.info_bits, lo + PAGE_BITS)
        bits[:hi - lo] = self.expected.bits[lo:hi]
        return pack_bits(bits)


class Harness:
    """Plays scheduler, ingest, code table and reorder around nh_dc, one cycle at a time."""

    def __init__(self, dut, name):
        self.dut = dut
        self.log = dut._log
        self.rng = np.random.default_rng(seed_of(name))
        self.announce_rng = np.random.default_rng(seed_of(name + "/announce"))
        self.announce_share = 0.5
        self.cycle = 0
        self.errors = []
        self.codes = [None, None]
        self.rows = [None, None]
        self.queue = deque()
        self.jobs = {}
        self.finished = []
        self.free_desc = list(range(DESCS))
        self.free_islot = list(range(ING_SLOTS))
        self.islot_job = {}
        self.slot_job = [None] * DEC_SLOTS
        self.slot_free = 0
        self.pending_free = {}
        self.last_load = -10
        self.loads = 0
        self.load_gap = 2
        self.load_gaps = [2, 2, 3, 5, 17]
        self.admit_delay = 1
        self.free_since = [0] * DEC_SLOTS
        self.aborted = 0
        self.ig_pipe = deque([None] * IG_RD_LAT)
        self.ct_next = None
        self.dec_next = None
        self.load_next = None
        self.drive_cache = {}
        self.handles = {}
        self.in_reset = False
        self.stats = {"converged": 0, "failed": 0, "aborted": 0, "reuse": [0] * DEC_SLOTS, "iters": []}
        self.mb_history = [[] for _ in range(DEC_SLOTS)]
        self.max_open = 0
        self.running = True

    # drive helpers
    def drive(self, name, value):
        if self.drive_cache.get(name) != value:
            getattr(self.dut, name).value = value
            self.drive_cache[name] = value

    def read(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, name)
        return read_int(handle)

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        if len(self.errors) < 50:
            self.log.error(message)
        self.errors.append(message)

    # code table
    def set_code(self, cslot, code):
        busy = [j.name for j in self.jobs.values() if j.cslot == cslot]
        busy += [j.name for j in self.queue if j.cslot == cslot]
        assert not busy, f"code slot {cslot} reloaded while in use by {busy}"
        assert code.n_b <= NB_MAX and code.z <= ZMAX and 4 <= code.m_b <= 12
        self.codes[cslot] = code
        self.rows[cslot] = []
        for r in range(code.m_b):
            en = sum(1 << int(c) for c in code.columns[r])
            shift = sum(int(code.shift[r, c]) << (SHIFT_W * int(c)) for c in code.columns[r])
            self.rows[cslot].append((en, shift))
        zlog = nb = mb = 0
        for slot, c in enumerate(self.codes):
            if c is not None:
                zlog |= int(np.log2(c.z)) << (4 * slot)
                mb |= c.m_b << (4 * slot)
                nb |= c.n_b << (7 * slot)
        self.drive("ct_slot_zlog", zlog)
        self.drive("ct_slot_mb", mb)
        self.drive("ct_slot_nb", nb)

    # jobs
    def submit(self, job):
        code = self.codes[job.cslot]
        assert code is not None and len(job.llr) == code.n
        job.code = code
        # Decoding stops at the first clean iteration, so the decode to the cap
        # tells which of the iterations up to the cap is clean. A boundary past
        # them asks for the decode to ITER_MAX.
        job.expected = model_decode(code, job.llr, job.cap)
        job.first_clean = job.expected.iters if job.expected.converged else None
        job.clean_known = ITER_MAX if job.expected.converged else job.cap
        job.corr_bits = fixed.corrected_bits(code, job.llr, job.expected.bits, job.p, job.s)
        pad = self.rng.integers(-8, 8, size=ING_DEPTH * WORD_POS - code.n)
        image = np.concatenate([job.llr.astype(np.int16), pad])
        job.words = [pack_nibbles(image[w * WORD_POS:(w + 1) * WORD_POS]) for w in range(ING_DEPTH)]
        if job.announce is None:
            job.announce = bool(self.announce_rng.random() < self.announce_share)
        self.queue.append(job)

    async def wait_idle(self, limit):
        await self.wait_until(lambda: not self.queue and not self.jobs, limit)

    async def wait_unused(self, cslot, limit):
        """Until no codeword of code slot cslot is queued or in flight, so it can be reloaded."""
        await self.wait_until(lambda: not any(j.cslot == cslot for j in list(self.jobs.values()) + list(self.queue)),
                              limit)

    async def wait_until(self, condition, limit):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                names = [j.name for j in list(self.jobs.values()) + list(self.queue)]
                self.error(f"watchdog: {len(names)} codewords unfinished after {limit} cycles: {names[:8]}")
                for job in list(self.jobs.values()):
                    self.retire(job)
                self.queue.clear()
                return
            await RisingEdge(self.dut.clk)

    def retire(self, job):
        del self.jobs[job.desc]
        self.finished.append(job)
        self.free_desc.append(job.desc)
        if job.dslot_used >= 0 and self.slot_job[job.dslot_used] is job:
            self.slot_job[job.dslot_used] = None
        if job.abort_cycle >= 0:
            self.aborted &= ~(1 << job.tag)

    # per-cycle loop
    async def run(self):
        while self.running:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.in_reset:
                continue
            self.apply()
            await ReadOnly()
            self.sample()

    def apply(self):
        # scheduler load
        if self.load_next is not None:
            self.drive_load(self.load_next)
            self.load_next = None
        else:
            self.drive("sc_dc_load_valid", 0)

        # scheduler decision
        if self.dec_next is not None:
            dslot, stop, last = self.dec_next
            self.drive("sc_dc_dec_valid", 1)
            self.drive("sc_dc_dec_dslot", dslot)
            self.drive("sc_dc_dec_stop", stop)
            self.drive("sc_dc_dec_last", last)
            self.dec_next = None
        else:
            self.drive("sc_dc_dec_valid", 0)
            self.drive("sc_dc_dec_last", 0)

        # ingest read data
        reply = self.ig_pipe.popleft()
        if reply is not None:
            self.drive("ig_dc_rd_valid", 1)
            self.drive("ig_dc_rd_data", reply)
        else:
            self.drive("ig_dc_rd_valid", 0)

        # code table row
        if self.ct_next is not None:
            en, shift = self.ct_next
            self.drive("ct_dc_row_en", en)
            self.drive("ct_dc_row_shift", shift)
            self.ct_next = None

        # aborts due now
        for job in self.jobs.values():
            if job.abort and job.abort_cycle < 0 and job.abort[0] == "after" and job.load_cycle >= 0 \
                    and self.cycle - job.load_cycle >= job.abort[1]:
                self.set_abort(job)
        self.drive("gs_tag_aborted", self.aborted)

    def drive_load(self, job):
        self.drive("sc_dc_load_valid", 1)
        self.drive("sc_dc_load_dslot", job.dslot_used)
        self.drive("sc_dc_load_islot", job.islot)
        self.drive("sc_dc_load_cwd", pack_cwd(tag=job.tag, idx=self.loads % 65536, onu=job.tag, burst=job.tag,
                                              cslot=job.cslot, last=0, p=job.p, s=job.s,
                                              k=job.code.k, n=job.code.n))
        self.drive("sc_dc_load_desc", job.desc)
        job.load_cycle = self.cycle
        self.loads += 1
        if job.abort and job.abort[0] == "admit":
            self.set_abort(job)

    def assign(self, job, dslot, load_cycle):
        job.dslot_used = dslot
        job.desc = self.free_desc.pop(int(self.rng.integers(len(self.free_desc))))
        job.islot = self.free_islot.pop(int(self.rng.integers(len(self.free_islot))))
        self.islot_job[job.islot] = job
        self.slot_job[dslot] = job
        self.jobs[job.desc] = job
        self.mb_history[dslot].append(job.code.m_b)
        self.pending_free[dslot] = load_cycle
        self.last_load = load_cycle

    def load_now(self, job, dslot):
        """Drive a load at once, for the first cycle after reset."""
        self.queue.remove(job)
        self.assign(job, dslot, self.cycle)
        self.drive_load(job)

    def set_abort(self, job):
        job.abort_cycle = self.cycle
        self.aborted |= 1 << job.tag

    def sample(self):
        value = {name: self.read(name) for name in OUTPUTS}

        # slot free after load
        self.slot_free = value["dc_sc_slot_free"]
        loaded = sum(1 for job in self.jobs.values() if 0 <= job.load_cycle <= self.cycle)
        self.max_open = max(self.max_open, loaded)
        for job in self.jobs.values():
            if job.stop_cycle == self.cycle and job.dslot_used >= 0:
                job.offered_at_stop = bool((self.slot_free >> job.dslot_used) & 1)
        for dslot in range(DEC_SLOTS):
            if not (self.slot_free >> dslot) & 1:
                self.free_since[dslot] = None
            elif self.free_since[dslot] is None:
                self.free_since[dslot] = self.cycle
        for dslot, since in list(self.pending_free.items()):
            if not (self.slot_free >> dslot) & 1:
                del self.pending_free[dslot]
            elif self.cycle - since >= 1:
                self.error(f"dc_sc_slot_free[{dslot}] still high the cycle after a load")
                del self.pending_free[dslot]

        if value["dc_ct_rd_valid"]:
            self.sample_ct()
        else:
            self.ct_next = None
        self.ig_pipe.append(self.sample_ig() if value["dc_ig_rd_valid"] else None)
        if value["dc_ig_release_valid"]:
            self.sample_release()
        if value["dc_sc_bnd_valid"]:
            self.sample_boundary()
        if value["dc_ro_wr_valid"]:
            self.sample_page()
        if value["dc_ro_done_valid"]:
            self.sample_done()
        self.plan_load()

    def sample_ct(self):
        cslot = int(self.dut.dc_ct_rd_slot.value)
        row = int(self.dut.dc_ct_rd_row.value)
        code = self.codes[cslot] if cslot < 2 else None
        if code is None or row >= code.m_b:
            self.error(f"code table read of slot {cslot} row {row} outside the loaded code")
            self.ct_next = (0, 0)
            return
        self.ct_next = self.rows[cslot][row]

    def sample_ig(self):
        islot = int(self.dut.dc_ig_rd_slot.value)
        word = int(self.dut.dc_ig_rd_word.value)
        job = self.islot_job.get(islot)
        if job is None or job.released:
            self.error(f"ingest read of slot {islot} word {word}, which holds no loaded codeword")
            return 0
        job.words_read.add(word)
        return job.words[word]

    def sample_release(self):
        islot = int(self.dut.dc_ig_release_slot.value)
        job = self.islot_job.get(islot)
        if job is None or job.released:
            self.error(f"release of ingest slot {islot}, which holds no loaded codeword")
            return
        job.released += 1
        needed = set(range(-(-job.code.n // WORD_POS)))
        if job.abort_cycle < 0 and not needed <= job.words_read:
            self.error(f"{job.name}: ingest slot released before words {sorted(needed - job.words_read)} were read")
        del self.islot_job[islot]
        self.free_islot.append(islot)

    def sample_boundary(self):
        dslot = int(self.dut.dc_sc_bnd_dslot.value)
        iters = int(self.dut.dc_sc_bnd_iters.value)
        clean = int(self.dut.dc_sc_bnd_clean.value)
        job = self.slot_job[dslot]
        if job is None:
            self.error(f"boundary of decoder slot {dslot}, which holds no codeword")
            self.dec_next = (dslot, 1, 0)
            return
        if job.announced:
            self.error(f"{job.name}: boundary reported after its last iteration was announced")
        if iters != len(job.boundaries) + 1:
            self.error(f"{job.name}: boundary reports {iters} iterations after {len(job.boundaries)} boundaries")
        if job.boundaries and not job.abort:
            period = self.cycle - job.boundaries[-1][0]
            if period != 4 * job.code.m_b:
                self.error(f"{job.name}: iteration {iters} took {period} cycles, expected {4 * job.code.m_b}")
        job.boundaries.append((self.cycle, iters, clean))
        if job.abort_cycle < 0 and iters > job.clean_known:
            longest = model_decode(job.code, job.llr, ITER_MAX)
            job.first_clean = longest.iters if longest.converged else None
            job.clean_known = ITER_MAX
        if job.abort_cycle < 0 and clean != int(iters == job.first_clean):
            self.error(f"{job.name}: iteration {iters} reported clean={clean}, model's first clean iteration "
                       f"is {job.first_clean}")
        stop = int(bool(clean) or iters >= job.cap or job.abort_cycle >= 0)
        if not stop and job.stop_rule is not None and job.stop_rule(self, job, iters):
            # The scheduler may end a codeword at any boundary, and the model
            # then gives the result for the count it ran.
            stop = 1
            job.expected = model_decode(job.code, job.llr, iters)
            job.corr_bits = fixed.corrected_bits(job.code, job.llr, job.expected.bits, job.p, job.s)
        if stop:
            job.stop_cycle = self.cycle + 1
        # A scheduler whose cap is reached at the next boundary may announce
        # that iteration as the last one.
        last = int(not stop and job.abort_cycle < 0 and iters + 1 >= job.cap and job.announce)
        job.announced = bool(last)
        if job.abort and job.abort[0] == "boundary" and iters == job.abort[1] and job.abort_cycle < 0:
            self.set_abort(job)
        self.dec_next = (dslot, stop, last)

    def sample_page(self):
        desc = int(self.dut.dc_ro_wr_desc.value)
        page = int(self.dut.dc_ro_wr_page.value)
        job = self.jobs.get(desc)
        if job is None:
            self.error(f"page write for descriptor {desc}, which is not in flight")
            return
        data = int(self.dut.dc_ro_wr_data.value)
        if job.abort and job.abort[0] == "unload" and job.abort_cycle < 0:
            self.set_abort(job)
        since_abort = self.cycle - job.abort_cycle if job.abort_cycle >= 0 else -1
        if since_abort > ABORT_SLACK:
            self.error(f"{job.name}: page {page} written {since_abort} cycles after its abort")
        if page >= job.page_count:
            self.error(f"{job.name}: page {page} written, codeword has {job.page_count} pages")
            return
        if page in job.pages:
            self.error(f"{job.name}: page {page} written twice")
        job.pages[page] = data

        # A page that overlaps an abort can hold a decode cut short, so only
        # pages of a finished decode are compared.
        finished = since_abort < 0 or job.abort[0] == "unload"
        if finished and data != job.expected_page(page):
            differ = bin(data ^ job.expected_page(page)).count("1")
            self.error(f"{job.name}: page {page} differs from the model in {differ} bits")

    def sample_done(self):
        dut = self.dut
        desc = int(dut.dc_ro_done_desc.value)
        job = self.jobs.get(desc)
        if job is None:
            self.error(f"completion for descriptor {desc}, which is not in flight")
            return
        iters = int(dut.dc_ro_done_iters.value)
        failed = int(dut.dc_ro_done_failed.value)
        aborted = int(dut.dc_ro_done_aborted.value)
        corr = int(dut.dc_ro_done_corr_bits.value)
        exp = job.expected
        late = job.abort_cycle >= 0 and self.cycle - job.abort_cycle <= ABORT_SLACK
        if job.abort_cycle >= 0 and not aborted and not late:
            self.error(f"{job.name}: aborted {self.cycle - job.abort_cycle} cycles ago but completed normally")
        if aborted and job.abort_cycle < 0:
            self.error(f"{job.name}: completed as aborted without an abort")
        if aborted:
            job.aborted_seen = True
            self.stats["aborted"] += 1
        else:
            seen = (iters, failed, corr, len(job.pages))
            want = (exp.iters, int(not exp.converged), job.corr_bits, job.page_count)
            if seen != want:
                self.error(f"{job.name}: completion (iters, failed, corr_bits, pages) = {seen}, model {want}")
            self.stats["converged" if exp.converged else "failed"] += 1
            self.stats["iters"].append(iters)
        if job.dslot_used >= 0:
            self.stats["reuse"][job.dslot_used] += 1
        job.done_cycle = self.cycle
        self.retire(job)

    def plan_load(self):
        if not self.queue or self.cycle + 1 - self.last_load < self.load_gap:
            return
        if not self.free_desc or not self.free_islot:
            return
        job = self.queue[0]
        if self.cycle + 1 < job.admit_at:
            return
        candidates = [d for d in range(DEC_SLOTS) if (self.slot_free >> d) & 1 and d not in self.pending_free
                      and self.cycle + 1 - self.free_since[d] >= self.admit_delay]
        if job.dslot is not None:
            candidates = [d for d in candidates if d == job.dslot]
        if not candidates:
            return
        self.queue.popleft()
        self.assign(job, int(self.rng.choice(candidates)), self.cycle + 1)
        self.load_gap = int(self.rng.choice(self.load_gaps))
        self.load_next = job

    def forget(self):
        """Drop every codeword and quiet the inputs, as a reset of the block does."""
        self.queue.clear()
        self.jobs.clear()
        self.islot_job.clear()
        self.free_desc = list(range(DESCS))
        self.free_islot = list(range(ING_SLOTS))
        self.slot_job = [None] * DEC_SLOTS
        self.pending_free.clear()
        self.free_since = [0] * DEC_SLOTS
        self.ig_pipe = deque([None] * IG_RD_LAT)
        self.dec_next = self.ct_next = self.load_next = None
        self.aborted = 0
        for port in ("gs_tag_aborted", "sc_dc_load_valid", "sc_dc_dec_valid", "sc_dc_dec_last", "ig_dc_rd_valid"):
            self.drive(port, 0)

    def check_end(self):
        for job in self.finished:
            if job.released != 1 and job.load_cycle >= 0:
                self.error(f"{job.name}: ingest slot released {job.released} times")


async def start(dut, name):
    h = Harness(dut, name)
    for port in ("sc_dc_load_valid", "sc_dc_load_dslot", "sc_dc_load_islot", "sc_dc_load_cwd", "sc_dc_load_desc",
                 "sc_dc_dec_valid", "sc_dc_dec_dslot", "sc_dc_dec_stop", "sc_dc_dec_last", "gs_tag_aborted",
                 "ig_dc_rd_valid",
                 "ig_dc_rd_data", "ct_slot_zlog", "ct_slot_mb", "ct_slot_nb", "ct_dc_row_en", "ct_dc_row_shift"):
        h.drive(port, 0)

    # rst_n falls before the first rising edge, so every asynchronous reset sees an edge
    dut.rst_n.value = 1
    Clock(dut.clk, 2778, unit="ps").start(start_high=False)
    await Timer(2778 // 4, unit="ps")
    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    cocotb.start_soon(h.run())
    return h


def finish(h):
    h.check_end()
    s = h.stats
    iters = np.array(s["iters"]) if s["iters"] else np.zeros(1)
    h.log.info(f"{len(h.finished)} codewords: {s['converged']} converged, {s['failed']} failed, "
               f"{s['aborted']} aborted; iterations {iters.min()} to {iters.max()}; "
               f"loads per decoder slot {s['reuse']}; {h.cycle} cycles")
    h.running = False
    assert not h.errors, f"{len(h.errors)} errors, first: {h.errors[0]}"


# stimulus
def noisy_job(rng, h, name, cslot, ebn0_db, p=0, s=0, cap=16, **extra):
    code = h.codes[cslot]
    cw = code.encode(channel.random_info(rng, code, s=s))
    llr = channel.noisy_input(rng, code, cw, ebn0_db, p=p, s=s, scale=channel.SCALE)
    return Job(name, cslot, llr, p=p, s=s, cap=cap, **extra)


def random_llr_job(rng, h, name, cslot, cap, **extra):
    code = h.codes[cslot]
    return Job(name, cslot, rng.integers(-8, 8, size=code.n).astype(np.int8), cap=cap, **extra)


def random_small_code(rng, name, m_b=None, z=None):
    m_b = m_b or int(rng.integers(4, 13))
    z = z or int(rng.choice([z for z in (16, 32, 64) if z <= ZMAX]))
    n_b = int(rng.integers(m_b + 2, min(NB_MAX, 8 * m_b) + 1))
    return codes.random_code(rng, m_b, n_b, z, name=name)


def pick_cap(rng):
    return int(rng.choice([1, 2, 3, 8, 8, 16, 16, 20, int(rng.integers(1, 31)), ITER_MAX]))


def pick_ebn0(rng, code):
    # Rate-dependent window that gives a mix of early, late and failed codewords.
    rate = code.k / code.n
    return float(rng.uniform(1.5, 4.5) + 4.0 * (rate - 0.5))


@bounded(CYCLE_LIMITS)
async def test_codes_and_sizes(dut):
    """Random codes, Z 16 to 64, M_b 4 to 12, with r81 and r50, puncturing and shortening."""
    h = await start(dut, "codes-and-sizes")
    rng = np.random.default_rng(seed_of("codes-and-sizes-stimulus"))
    phases = [("r81", codes.r81(ZMAX)), ("r50", codes.r50(min(32, ZMAX)))]
    rows = [4, 12] + [int(m) for m in rng.integers(4, 13, size=4)]
    sizes = [z for z in (16, 32, 64) if z <= ZMAX]
    phases += [(f"random-{i}", random_small_code(rng, f"random-{i}", m_b, sizes[i % len(sizes)]))
               for i, m_b in enumerate(rows)]
    tag = 0
    for phase, (name, code) in enumerate(phases):
        cslot = phase % 2
        await h.wait_unused(cslot, 200000)
        h.set_code(cslot, code)
        for i in range(10):
            p = s = 0
            if name == "r50" or rng.random() < 0.3:
                p = int(rng.choice([x for x in (0, code.z, 2 * code.z) if x + 2 * code.z <= code.k]))
                s = int(rng.integers(0, code.k - p - code.z))
            if i == 9:
                s = code.k - p - int(rng.integers(1, code.z))
            job = noisy_job(rng, h, f"{name}/{i}", cslot, pick_ebn0(rng, code), p=p, s=s, cap=pick_cap(rng))
            job.tag = tag % TAGS
            tag += 1
            h.submit(job)
        h.submit(random_llr_job(rng, h, f"{name}/noise", cslot, cap=int(rng.integers(1, 10))))
    await h.wait_idle(400000)

    run_sizes = {job.code.z for job in h.finished}
    planned = {code.z for _, code in phases}
    assert run_sizes == planned, f"lifting sizes run: {sorted(run_sizes)}, planned: {sorted(planned)}"
    assert h.stats["converged"] and h.stats["failed"], "need both converged and failed codewords"
    assert any(job.p and job.s for job in h.finished), "no punctured and shortened codeword"
    finish(h)


@bounded(CYCLE_LIMITS)
async def test_slot_reuse(dut):
    """More than four codewords of one burst per slot, then an M_b 4 code after an M_b 12 code."""
    h = await start(dut, "slot-reuse")
    rng = np.random.default_rng(seed_of("slot-reuse-stimulus"))
    h.set_code(0, codes.r81(ZMAX))

    # one burst tag, six codewords in a row through decoder slot 0
    for i in range(6):
        h.submit(noisy_job(rng, h, f"same-slot/{i}", 0, 3.4 + 0.3 * rng.random(), cap=16, tag=5, dslot=0))
    await h.wait_idle(100000)

    # twelve codewords of the same burst over all slots
    for i in range(12):
        h.submit(noisy_job(rng, h, f"same-burst/{i}", 0, 3.2 + 0.6 * rng.random(), cap=pick_cap(rng), tag=6,
                           dslot=i if i < DEC_SLOTS else None))
    await h.wait_idle(200000)

    # an M_b 4 code right after the 12-row code, in the same decoder slots
    small = codes.random_code(rng, 4, 12, min(ZMAX, 32), name="mb4")
    h.set_code(0, small)
    for i in range(8):
        h.submit(noisy_job(rng, h, f"mb4/{i}", 0, 2.0 + 2.0 * rng.random(), cap=pick_cap(rng), tag=6,
                           dslot=i % DEC_SLOTS))
    await h.wait_idle(100000)

    # code slot 0 reloaded while code slot 1 decodes
    h.set_code(1, codes.r81(ZMAX))
    for i in range(4):
        h.submit(noisy_job(rng, h, f"other-slot/{i}", 1, 3.3, cap=20, tag=7))
    await h.wait_until(lambda: h.jobs, 20000)
    h.set_code(0, codes.random_code(rng, 12, 40, min(ZMAX, 16), name="mb12"))
    for i in range(4):
        h.submit(noisy_job(rng, h, f"reloaded/{i}", 0, 2.5 + rng.random(), cap=pick_cap(rng), tag=8))
    await h.wait_idle(200000)

    for slot, history in enumerate(h.mb_history):
        assert 12 in history and 4 in history[history.index(12):], f"slot {slot} never ran M_b 4 after 12"
    assert h.stats["reuse"][0] >= 6
    finish(h)


@bounded(CYCLE_LIMITS)
async def test_mixed_lifting_sizes(dut):
    """An r81 codeword at Z = ZMAX decodes while codewords of a 12 x 40 code at Z = 16 load beside it."""
    h = await start(dut, "mixed-lifting")
    rng = np.random.default_rng(seed_of("mixed-lifting-stimulus"))
    h.set_code(1, codes.r81(ZMAX))

    # six rounds, each with the small code loaded while a large codeword decodes
    h.set_code(0, codes.random_code(rng, 12, 40, 16, name="small-12x40"))
    for round_number in range(6):
        h.submit(noisy_job(rng, h, f"beside-small/{round_number}", 1, 3.8, cap=16, tag=41))
        await h.wait_until(lambda: h.jobs, 20000)
        for _ in range(int(rng.integers(0, 60))):
            await RisingEdge(dut.clk)
        for i in range(4):
            h.submit(noisy_job(rng, h, f"small/{round_number}.{i}", 0, 3.0, cap=16, tag=42))
        h.submit(noisy_job(rng, h, f"large-after/{round_number}", 1, 3.8, cap=16, tag=43))
        await h.wait_idle(20000)
    finish(h)


@bounded(CYCLE_LIMITS)
async def test_abort(dut):
    """Aborts at admission, during load, mid-iteration, at a boundary and during unload."""
    h = await start(dut, "abort")
    rng = np.random.default_rng(seed_of("abort-stimulus"))
    h.set_code(0, codes.r81(ZMAX))
    h.set_code(1, codes.r50(ZMAX))
    plans = [("admit",), ("after", 3), ("after", 9), ("after", 150), ("boundary", 2), ("boundary", 5),
             ("unload",), ("after", 60)]
    tag = 20
    for round_number in range(3):
        for i, plan in enumerate(plans):
            cslot = i % 2
            code = h.codes[cslot]
            h.submit(noisy_job(rng, h, f"abort-{plan[0]}/{round_number}.{i}", cslot,
                               pick_ebn0(rng, code) - 0.5, cap=16, tag=tag, abort=plan))
            h.submit(noisy_job(rng, h, f"bystander/{round_number}.{i}", cslot, pick_ebn0(rng, code), cap=16,
                               tag=tag + 1))
            tag += 2
    await h.wait_idle(300000)
    for job in h.finished:
        if job.abort and not job.aborted_seen and job.abort_cycle >= 0:
            h.log.info(f"{job.name}: abort came too late to show, completed normally")
    assert h.stats["aborted"] >= len(plans), f"only {h.stats['aborted']} aborted completions"
    finish(h)


@bounded(CYCLE_LIMITS)
async def test_reset_mid_traffic(dut):
    """Reset while all slots decode, then a load in the first cycle after reset ends."""
    h = await start(dut, "reset")
    rng = np.random.default_rng(seed_of("reset-stimulus"))
    h.set_code(0, codes.r81(ZMAX))
    for i in range(6):
        h.submit(noisy_job(rng, h, f"before/{i}", 0, 2.8, cap=30, tag=30))
    await h.wait_until(lambda: len(h.jobs) >= DEC_SLOTS, 20000)
    for _ in range(int(rng.integers(50, 400))):
        await RisingEdge(dut.clk)

    # reset, then check that every output is quiet while it is held
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    h.in_reset = True
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        busy = [name for name in OUTPUTS[1:] if int(getattr(dut, name).value)]
        if busy:
            h.error(f"{busy} asserted during reset")
    await FallingEdge(dut.clk)

    h.forget()

    dut.rst_n.value = 1
    await Timer(1, unit="ps")
    first_free = int(dut.dc_sc_slot_free.value)
    job = noisy_job(rng, h, "after/first-cycle", 0, 3.5, cap=16, tag=31)
    h.submit(job)
    if first_free & 1:
        h.load_now(job, 0)
    else:
        h.error(f"dc_sc_slot_free is {first_free:#x} in the first cycle after reset")
    h.in_reset = False
    for i in range(6):
        h.submit(noisy_job(rng, h, f"after/{i}", 0, 2.8 + rng.random(), cap=pick_cap(rng), tag=32))
    await h.wait_idle(200000)
    finish(h)


# unload queue after aborts (review rows D1 and D2)
def stubborn_job(rng, h, name, cslot, **extra):
    """A codeword that does not converge within ITER_MAX iterations, so only the scheduler ends it."""
    while True:
        job = noisy_job(rng, h, name, cslot, 0.5, cap=ITER_MAX, **extra)
        if not model_decode(h.codes[cslot], job.llr, ITER_MAX).converged:
            return job


async def wait_loaded(h, job, limit=2000):
    await h.wait_until(lambda: job.load_cycle >= 0, limit)


@bounded(CYCLE_LIMITS)
async def test_aborted_pop_keeps_mark(dut):
    """An aborted unload entry pops while a later codeword of its slot is queued: the next load waits."""
    h = await start(dut, "aborted-pop")
    h.announce_share = 0.0
    rng = np.random.default_rng(seed_of("aborted-pop-stimulus"))
    large = codes.r81(ZMAX)
    small = codes.random_code(rng, 4, 8, 16, name="small-4x8")
    h.set_code(0, large)
    h.set_code(1, small)
    h.admit_delay = 1
    h.load_gaps = [2]
    period = 4 * large.m_b
    seen = {}

    # Two long unloads queue up first. Then the codeword in decoder slot 3 is
    # aborted, a third long codeword stops behind its entry, and slot 3's next
    # codeword runs one short iteration and stops while the aborted entry
    # still waits, so the codeword after it is admitted to a slot whose
    # unload is queued twice.
    def first_stop(h, job, iters):
        if "go" not in seen:
            return False
        seen["first"] = h.cycle
        return True

    def second_stop(h, job, iters):
        if "first" not in seen:
            return False
        seen["second"] = h.cycle
        h.set_abort(aborted)
        return True

    def third_stop(h, job, iters):
        # the aborted codeword reaches the unload queue within a slot cycle
        if "second" not in seen or h.cycle < seen["second"] + DEC_SLOTS + 2:
            return False
        seen["third"] = h.cycle
        return True

    def reloaded_stop(h, job, iters):
        return "third" in seen

    first = stubborn_job(rng, h, "long/0", 0, dslot=0, stop_rule=first_stop, tag=70)
    second = stubborn_job(rng, h, "long/1", 0, dslot=1, stop_rule=second_stop, tag=71)
    third = stubborn_job(rng, h, "long/2", 0, dslot=2, stop_rule=third_stop, tag=72)
    aborted = stubborn_job(rng, h, "aborted", 1, dslot=3, tag=73)
    reloaded = stubborn_job(rng, h, "reloaded", 1, dslot=3, stop_rule=reloaded_stop, tag=74)
    after = noisy_job(rng, h, "after", 1, 3.0, cap=8, dslot=3, tag=75)

    # Admissions a whole number of iterations apart give the first two long
    # codewords boundaries in neighbouring cycles, and the third one half an
    # iteration later.
    h.submit(first)
    await wait_loaded(h, first)
    second.admit_at = first.load_cycle + 2 * period
    third.admit_at = first.load_cycle + 3 * period + period // 2
    aborted.admit_at = third.admit_at + period
    for job in (second, third, aborted, reloaded, after):
        h.submit(job)
    await h.wait_until(lambda: aborted.boundaries and third.boundaries, 4000)
    seen["go"] = h.cycle
    await h.wait_idle(20000)

    order = sorted((first, second, aborted, third, reloaded, after), key=lambda job: job.done_cycle)
    names = [job.name for job in order]
    if names != ["long/0", "long/1", "aborted", "long/2", "reloaded", "after"]:
        h.error(f"completion order {names}")
    if not aborted.aborted_seen:
        h.error("the aborted codeword completed normally")

    # The reloaded codeword must be queued before the aborted entry pops,
    # which is two cycles before its completion.
    if not 0 <= reloaded.stop_cycle < aborted.done_cycle - 2:
        h.error(f"reloaded codeword stopped in cycle {reloaded.stop_cycle}, aborted entry popped in cycle "
                f"{aborted.done_cycle - 2}: the sequence was not reached")
    if not 0 <= after.load_cycle < third.done_cycle:
        h.error(f"the next codeword was loaded in cycle {after.load_cycle}, after the third long unload ended")
    finish(h)


@bounded(CYCLE_LIMITS)
async def test_abort_train_unload_queue(dut):
    """Codewords aborted at admission, one after another in every slot, while two long unloads run."""
    h = await start(dut, "abort-train")
    h.announce_share = 0.0
    rng = np.random.default_rng(seed_of("abort-train-stimulus"))
    large = codes.r81(ZMAX)
    small = codes.random_code(rng, 4, 8, 16, name="small-4x8")
    h.set_code(0, large)
    h.set_code(1, small)
    h.admit_delay = 1
    h.load_gaps = [2]
    period = 4 * large.m_b

    # two long codewords that stop in neighbouring cycles
    first = stubborn_job(rng, h, "long/0", 0, dslot=0, tag=80)
    second = stubborn_job(rng, h, "long/1", 0, dslot=1, tag=81)
    first.cap = 3
    second.cap = 2
    h.submit(first)
    await wait_loaded(h, first)
    second.admit_at = first.load_cycle + period
    h.submit(second)

    # Each aborted codeword frees its slot within about ten cycles and leaves
    # one unload entry, so behind the long unloads the entries pile up. Every
    # third codeword instead runs one iteration and stops, and a stop decision
    # that finds its slot not offered shows that four entries were waiting.
    await h.wait_until(lambda: first.stop_cycle >= 0, 4000)
    train = []
    for i in range(24):
        if i % 3 == 2:
            job = noisy_job(rng, h, f"one-iteration/{i}", 1, 3.0, cap=1, tag=82 + i)
        else:
            job = noisy_job(rng, h, f"aborted/{i}", 1, 3.0, cap=8, tag=82 + i, abort=("admit",))
        train.append(job)
        h.submit(job)
    behind = [noisy_job(rng, h, f"behind/{i}", i % 2, 3.5, cap=8, tag=110 + i) for i in range(4)]
    for job in behind:
        h.submit(job)
    await h.wait_idle(20000)

    # A stop whose slot is not offered in its decision cycle found four
    # entries waiting and added a fifth, which a queue of four dropped.
    crowded = [job.name for job in train if job.offered_at_stop is False]
    if not crowded:
        h.error(f"no stop met a crowded unload queue (at most {h.max_open} codewords open)")
    h.log.info(f"stops that met a crowded unload queue: {crowded}")
    missing = [job.name for job in train if job.abort and not job.aborted_seen]
    if missing:
        h.error(f"aborted codewords without an aborted completion: {missing}")
    finish(h)


# slot turnaround
FLOOR = 8
FLOOR_EBN0_DB = 2.0
FLOOR_CODEWORDS = 48
TURNAROUND_MAX = 20
CYCLES_PER_CODEWORD_MAX = 101


async def run_floor_codewords(dut, name, announce):
    """Four slots busy with r81 codewords that stop at an 8-iteration floor.

    Every completion is checked against the model as in the other tests.
    Returns the harness, the turnarounds measured in steady state and the
    cycles per codeword.
    """
    h = await start(dut, name)
    rng = np.random.default_rng(seed_of("turnaround-stimulus"))
    code = codes.r81(ZMAX)
    h.set_code(0, code)

    # The scheduler issues a load two cycles after it first sees a slot free and
    # at most every other cycle, and ingest always holds a complete codeword.
    h.admit_delay = 2
    h.load_gaps = [2]
    h.announce_share = float(announce)
    for i in range(FLOOR_CODEWORDS):
        while True:
            job = noisy_job(rng, h, f"floor/{i}", 0, FLOOR_EBN0_DB, cap=FLOOR, tag=60 + i % 8)
            if not model_decode(code, job.llr, FLOOR).converged:
                break
        h.submit(job)
    await h.wait_idle(FLOOR_CODEWORDS * 4 * code.m_b * FLOOR)

    done = [job for job in h.finished if job.iterations == FLOOR and job.announced == announce]
    if len(done) != FLOOR_CODEWORDS:
        h.error(f"{FLOOR_CODEWORDS - len(done)} codewords did not run exactly {FLOOR} iterations as planned")

    # Turnaround: the slot time lost between a codeword's last boundary and the
    # next codeword's first one, beyond one iteration. An announced last
    # iteration reports no boundary, and its end is taken one iteration after
    # the last one reported, because every row of it issues at the slot's turn.
    # The first two codewords of each slot cover the start, when the loads
    # queue behind each other.
    slot_time = 4 * code.m_b

    def end_of(job):
        return job.boundaries[-1][0] + (slot_time if job.announced else 0)

    lost = {d: [] for d in range(DEC_SLOTS)}
    for dslot in range(DEC_SLOTS):
        jobs = sorted((job for job in done if job.dslot_used == dslot), key=lambda job: job.load_cycle)
        for old, new in zip(jobs[2:], jobs[3:]):
            lost[dslot].append(new.boundaries[0][0] - end_of(old) - slot_time)
    steady = [t for values in lost.values() for t in values]
    for dslot, values in lost.items():
        shown = f"{min(values)} to {max(values)}, mean {np.mean(values):.1f}" if values else "none measured"
        h.log.info(f"decoder slot {dslot}: turnaround {shown} cycles over {len(values)} codewords")

    # cycles per codeword over whole rounds of four, after the first two rounds
    ends = sorted(end_of(job) for job in done)
    first = 2 * DEC_SLOTS
    rounds = (len(ends) - 1 - first) // DEC_SLOTS
    per_codeword = (ends[first + rounds * DEC_SLOTS] - ends[first]) / (rounds * DEC_SLOTS) if rounds > 0 else None
    h.log.info(f"steady state: {per_codeword} cycles per floor codeword at {DEC_SLOTS} slots "
               f"({FLOOR} iterations of {slot_time} cycles), plan {CYCLES_PER_CODEWORD_MAX}")

    if not all(len(values) >= 6 for values in lost.values()):
        h.error(f"too few turnarounds measured: {lost}")
    if per_codeword is None or rounds < 6:
        h.error(f"too few rounds measured: {rounds}")
    return h, steady, per_codeword


def check_figures(steady, per_codeword):
    """Fail with one message that names every figure above the plan."""
    missed = []
    if max(steady) > TURNAROUND_MAX:
        missed.append(f"turnaround up to {max(steady)} cycles, plan {TURNAROUND_MAX}")
    if per_codeword > CYCLES_PER_CODEWORD_MAX:
        missed.append(f"{per_codeword:.2f} cycles per floor codeword, plan {CYCLES_PER_CODEWORD_MAX}")
    if missed:
        raise AssertionError("; ".join(missed))


# The decode of the floor codewords and the turnaround figures are separate
# tests over the same run, so that a figure above the plan leaves the decode
# check standing on its own.
@bounded(CYCLE_LIMITS)
async def test_slot_turnaround(dut):
    """Floor codewords whose last iteration the scheduler announces at the boundary before it."""
    h, _, _ = await run_floor_codewords(dut, "turnaround", True)
    finish(h)


@bounded(CYCLE_LIMITS)
async def test_slot_turnaround_figure(dut):
    """Turnaround and cycles per codeword of the run of test_slot_turnaround, against the plan."""
    h, steady, per_codeword = await run_floor_codewords(dut, "turnaround", True)
    finish(h)
    check_figures(steady, per_codeword)


@bounded(CYCLE_LIMITS)
async def test_slot_turnaround_decided(dut):
    """Floor codewords stopped by the decision at their last boundary."""
    h, _, _ = await run_floor_codewords(dut, "turnaround-decided", False)
    finish(h)


@bounded(CYCLE_LIMITS)
async def test_slot_turnaround_decided_figure(dut):
    """Turnaround and cycles per codeword of the run of test_slot_turnaround_decided, against the plan."""
    h, steady, per_codeword = await run_floor_codewords(dut, "turnaround-decided", False)
    finish(h)
    check_figures(steady, per_codeword)
