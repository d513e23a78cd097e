"""Cover points of the test plan, sampled from the model's view of each burst."""

from cocotb_coverage.coverage import CoverPoint, coverage_db

from .agents import Agent, read_int
from .regmap import CAUSE_COLLISION, CAUSE_LATE, CAUSE_MISS, CAUSE_OVERFLOW, SC_FLOOR, SC_HIGH_MARK

LANES = 144
NEAR = 144

LANE_BINS = list(range(LANES))
CAUSE_BINS = [CAUSE_MISS, CAUSE_COLLISION, CAUSE_LATE, CAUSE_OVERFLOW]


@CoverPoint("top.burst.delim_lane", xf=lambda lock, length: lock % LANES, bins=LANE_BINS)
@CoverPoint("top.burst.straddle", xf=lambda lock, length: lock % LANES < length - 1, bins=[True, False])
def sample_lock(lock, length):
    pass


@CoverPoint("top.burst.short", xf=lambda layout: layout.full == 0 and layout.count == 1, bins=[True])
@CoverPoint("top.burst.remainder",
            xf=lambda layout: ("above" if 0 < layout.remainder - (layout.n - layout.k) <= NEAR else
                               "below" if 0 <= (layout.n - layout.k) - layout.remainder < NEAR else "other"),
            bins=["above", "below"])
@CoverPoint("top.burst.long", xf=lambda layout: layout.count > 4, bins=[True])
def sample_layout(layout):
    pass


@CoverPoint("top.burst.code_slot", bins=[0, 1])
def sample_slot(slot):
    pass


@CoverPoint("top.record.cause", bins=CAUSE_BINS)
def sample_cause(cause):
    pass


@CoverPoint("top.line.boundary_lane", bins=LANE_BINS)
def sample_boundary(lane):
    pass


@CoverPoint("top.burst.miss_then_next", bins=["cut", "expired"])
def sample_miss(window_end):
    pass


@CoverPoint("top.code.reload_under_traffic", bins=[True])
def sample_reload(payload_on_line):
    pass


@CoverPoint("top.sched.high_water_noisy", bins=["held", "forced_stop"])
def sample_high_water(event):
    pass


DECODER_SLOTS = 4
NOISY_ITERATIONS = 2
HIGH_MARK_RESET = 4
FLOOR_RESET = 8


class HighWaterWatch(Agent):
    """Ingest at the high-water mark while every decoder slot holds a codeword that has not converged.

    A slot counts as noisy once its codeword has reported NOISY_ITERATIONS
    boundaries without a clean one. The bin forced_stop is a stop below the
    floor of such a slot while the condition holds. The mark and the floor
    follow the APB writes that complete without an error.
    """

    NETS = ("ig_sc_level", "dc_sc_slot_free", "sc_dc_load_valid", "sc_dc_load_dslot", "dc_sc_bnd_valid",
            "dc_sc_bnd_dslot", "dc_sc_bnd_iters", "dc_sc_bnd_clean", "sc_dc_dec_valid", "sc_dc_dec_dslot",
            "sc_dc_dec_stop")

    def __init__(self, engine, log=None):
        super().__init__(engine)
        self.visible = all(hasattr(self.dut, name) for name in self.NETS)
        if not self.visible and log:
            log("cover: the scheduler's inter-unit nets are not visible, top.sched.high_water_noisy is not sampled")
        self.reset_done()

    def reset_done(self):
        self.high_mark = HIGH_MARK_RESET
        self.floor = FLOOR_RESET
        self.slots = {}
        self.held = False

    def sample(self):
        if self.engine.in_reset or not self.visible:
            return
        dut = self.dut
        if read_int(dut.psel) and read_int(dut.penable) and read_int(dut.pready) and read_int(dut.pwrite) \
                and not read_int(dut.pslverr):
            addr = read_int(dut.paddr) & ~3
            if addr == SC_HIGH_MARK:
                self.high_mark = read_int(dut.pwdata) & 0xF
            elif addr == SC_FLOOR:
                self.floor = read_int(dut.pwdata) & 0x3F

        # slot contents
        if read_int(dut.sc_dc_load_valid):
            self.slots[read_int(dut.sc_dc_load_dslot)] = [0, False]
        if read_int(dut.dc_sc_bnd_valid):
            slot = self.slots.get(read_int(dut.dc_sc_bnd_dslot))
            if slot is not None:
                slot[0] = read_int(dut.dc_sc_bnd_iters)
                slot[1] = bool(read_int(dut.dc_sc_bnd_clean))
        held = (read_int(dut.ig_sc_level) >= self.high_mark and not read_int(dut.dc_sc_slot_free)
                and len(self.slots) == DECODER_SLOTS
                and all(iters >= NOISY_ITERATIONS and not clean for iters, clean in self.slots.values()))
        if held and not self.held:
            sample_high_water("held")
        if read_int(dut.sc_dc_dec_valid) and read_int(dut.sc_dc_dec_stop):
            slot = self.slots.pop(read_int(dut.sc_dc_dec_dslot), None)
            if self.held and slot is not None and not slot[1] and slot[0] < self.floor:
                sample_high_water("forced_stop")
        self.held = held


def sample_epoch(epoch, preds):
    """A miss and the burst after it, and code commits against the payload on the line."""
    opened = [p for p in preds if p.accepted and p.opened]
    for p, following in zip(opened, opened[1:]):
        if p.lock < 0 and p.window is not None:
            sample_miss("cut" if p.window[1] == following.start < p.start + p.profile.window else "expired")

    # cycles from the delimiter's word to the last payload word of every lock
    cycles = epoch.word_cycle
    spans = [(cycles[p.lock // LANES], cycles[min(len(cycles) - 1, (p.lock + LANES * p.grant.words) // LANES)])
             for p in preds if p.accepted and p.lock >= 0 and p.lock // LANES < len(cycles)]
    for cycle, _, code in epoch.code_log:
        if code is not None:
            sample_reload(any(first <= cycle <= last for first, last in spans))


def sample_prediction(p):
    if not p.accepted:
        return
    sample_slot(p.profile.code_slot)
    sample_layout(p.layout)
    if p.lock >= 0:
        sample_lock(p.lock, p.profile.length)
        for j in range(1, p.layout.count):
            sample_boundary(p.layout.start(j) % LANES)


def hits(name):
    item = coverage_db[name]
    return {b: n for b, n in item.detailed_coverage.items()}


def missing(name):
    return [b for b, n in hits(name).items() if n == 0]


def report(logger):
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if name.count(".") == 2:
            logger(f"cover {name}: {item.coverage} of {item.size} bins")
