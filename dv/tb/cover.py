"""Cover points of the test plan, sampled from the model's view of each burst."""

from cocotb_coverage.coverage import CoverPoint, coverage_db

from .regmap import CAUSE_COLLISION, CAUSE_LATE, CAUSE_MISS, CAUSE_OVERFLOW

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
