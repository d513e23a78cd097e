"""Iteration scheduler rules of the design description, run over every order of iteration boundaries."""

import itertools
from dataclasses import dataclass

POOL_UNIT = 16


@dataclass
class Contender:
    """A codeword in a decoder slot: its ONU and the iteration at which the model converges (0 if never)."""

    onu: int
    converges: int = 0


@dataclass
class Budget:
    floor: int = 8
    cap: int = 16
    quantum: int = 1
    pool: int = 0
    pool_max: int = 1024


@dataclass
class Outcome:
    iters: tuple
    pool: int
    refused: tuple


def run_rules(contenders, budget, order, offsets):
    """Iteration counts when slot s reaches its floor in period offsets[s], at place order[s] in the period.

    Every slot of the 12-row code finishes an iteration every 48 cycles, so
    after the first floor boundary the requests come round in a fixed cyclic
    order. The tests keep the ingest level below both marks, so only the pool,
    the cap and the deficit round robin decide. A refused request stops its
    codeword at that boundary. We credit the unused floor of a codeword that
    converges early before any request, and a request refused for want of
    pool leaves the deficits alone.
    """
    floor, cap = budget.floor, budget.cap
    pool = budget.pool
    count = len(contenders)
    iters = [floor] * count
    running = [True] * count
    asked = [False] * count
    refused = [False] * count
    deficit = {}

    # codewords that converge by the floor never ask
    for s, c in enumerate(contenders):
        if c.converges and c.converges <= floor:
            iters[s] = c.converges
            running[s] = False
            pool = min(pool + POOL_UNIT * (floor - c.converges), budget.pool_max)

    def past_floor(onu):
        return any(running[s] and asked[s] and contenders[s].onu == onu for s in range(count))

    slots = sorted(range(count), key=lambda s: order[s])
    period = 0
    while any(running):
        for s in slots:
            if not running[s] or period < offsets[s]:
                continue
            c = contenders[s]
            asked[s] = True
            if c.converges and iters[s] == c.converges:
                running[s] = False
            elif iters[s] >= cap:
                running[s] = False
            else:
                granted = False
                if pool >= POOL_UNIT:
                    if c.onu not in deficit:
                        for u in deficit:
                            deficit[u] = budget.quantum
                        deficit[c.onu] = budget.quantum
                    if deficit[c.onu] > 0:
                        granted = True
                    elif not any(d > 0 for u, d in deficit.items() if u != c.onu):
                        for u in deficit:
                            deficit[u] += budget.quantum
                        granted = True
                if granted:
                    deficit[c.onu] -= 1
                    pool -= POOL_UNIT
                    iters[s] += 1
                else:
                    refused[s] = True
                    running[s] = False

            # a deficit is dropped once the ONU has no slot past the floor
            if not running[s] and c.onu in deficit and not past_floor(c.onu):
                del deficit[c.onu]
        period += 1
    return Outcome(tuple(iters), pool, tuple(refused))


def outcomes(contenders, budget, max_offset=1):
    """Every outcome the rules allow when the floor boundaries lie within max_offset periods of each other."""
    count = len(contenders)
    found = {}
    for order in itertools.permutations(range(count)):
        for offsets in itertools.product(range(max_offset + 1), repeat=count):
            if 0 not in offsets:
                continue
            result = run_rules(contenders, budget, order, offsets)
            found.setdefault(result.iters, result)
    return found


def onu_extras(contenders, iters, floor):
    """Iterations past the floor per ONU."""
    extras = {}
    for c, n in zip(contenders, iters):
        extras[c.onu] = extras.get(c.onu, 0) + max(0, n - floor)
    return extras


# results of a run, seen as the scheduler's rules see them
@dataclass
class Decoded:
    onu: int
    burst: int
    index: int
    record: object
    converges: int
    last_word_cycle: int

    def describe(self):
        model = f"model converges at {self.converges}" if self.converges else "model does not converge"
        return f"onu {self.onu} burst {self.burst} codeword {self.index} ({model}): {self.record.brief()}"


def decoded(env, cap=None):
    """Every normal record of the current epoch with the model's convergence iteration up to cap."""
    from .tlm import Tlm

    cap = env.epoch.limit if cap is None else cap
    records = {(r.burst, r.index): r for r in env.epoch.records if not r.aborted}
    out = []
    for p in Tlm(env.epoch).predict():
        if not p.accepted or p.lock < 0:
            continue
        for cwp in p.codewords:
            rec = records.get((p.burst, cwp.index)) if cwp is not None else None
            if rec is None:
                continue
            result = Tlm.decode(p.code, cwp, cap)
            out.append(Decoded(p.grant.onu, p.burst, cwp.index, rec,
                               result.iters if result.converged else 0,
                               env.epoch.word_cycle[cwp.end_word]))
    return out


def planned_codewords(env):
    return sum(len(plan.image.codewords) for plan in env.epoch.plans)


async def wait_in_flight(env, limit):
    """Wait until at most limit planned codewords have no record yet."""
    while planned_codewords(env) - len(env.epoch.records) > limit:
        await env.cycles(10)


class LevelWatch:
    """Reads STATUS without pause and keeps the ingest level of every read with its cycle."""

    def __init__(self, env):
        self.env = env
        self.samples = []
        self.running = False

    async def run(self):
        from . import regmap as rm

        self.running = True
        while self.running:
            status = await self.env.fw.read(rm.STATUS)
            self.samples.append((self.env.engine.cycle, (status >> 8) & 0xF))

    def stop(self):
        self.running = False

    def between(self, first, last):
        return [level for cycle, level in self.samples if first <= cycle <= last]
