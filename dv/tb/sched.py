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
    grants: tuple


class Rules:
    """Pool and deficit round robin of the scheduler, one request at a time.

    A request refused for want of pool or for the cap leaves the deficits
    alone. Credit that comes back from a boundary is added to the pool a cycle
    later, so the next slot's boundary may or may not see it. Each return
    takes a lag of 0 or 1 boundaries from lags, in the order the returns
    happen.
    """

    def __init__(self, budget, lags):
        self.budget = budget
        self.pool = budget.pool
        self.deficit = {}
        self.lags = list(lags)
        self.due = []

    def give(self, amount):
        lag = self.lags.pop(0) if self.lags else 0
        self.due.append([lag, amount])

    def tick(self):
        """Called before every boundary: returns whose lag has run out reach the pool."""
        kept = []
        for item in self.due:
            if item[0] == 0:
                self.pool = min(self.pool + item[1], self.budget.pool_max)
            else:
                item[0] -= 1
                kept.append(item)
        self.due = kept

    def settle(self):
        for _, amount in self.due:
            self.pool = min(self.pool + amount, self.budget.pool_max)
        self.due = []

    def request(self, onu, under_cap):
        if self.pool < POOL_UNIT or not under_cap:
            return False
        deficit, quantum = self.deficit, self.budget.quantum
        if onu not in deficit:
            for other in deficit:
                deficit[other] = quantum
            deficit[onu] = quantum
        if deficit[onu] <= 0:
            if any(d > 0 for other, d in deficit.items() if other != onu):
                return False
            for other in deficit:
                deficit[other] += quantum
        deficit[onu] -= 1
        self.pool -= POOL_UNIT
        return True

    def drop(self, onu):
        self.deficit.pop(onu, None)


def run_rules(contenders, budget, order, offsets, lags=(), refunds=True):
    """Iteration counts when slot s reaches boundary floor - 1 in period offsets[s], at place order[s].

    Every slot of the 12-row code finishes an iteration every 48 cycles, so
    the boundaries come round in a fixed cyclic order. The tests keep the
    ingest level below both marks, so only the pool, the cap and the deficit
    round robin decide. At boundary i with i + 1 at or above the floor, the
    iteration after next is granted ahead, and a refusal announces iteration
    i + 1 as the last. A boundary whose next iteration was neither within the
    floor nor granted is decided late, which with a floor of 1 is every one.
    """
    floor, cap = budget.floor, budget.cap
    count = len(contenders)
    rules = Rules(budget, lags)
    iters = [0] * count
    done = [False] * count
    asking = [False] * count
    ahead = [False] * count
    refused = [False] * count
    grants = [0] * count
    first = max(floor - 1, 1)

    def still_asking(onu):
        return any(asking[s] and contenders[s].onu == onu for s in range(count))

    slots = sorted(range(count), key=lambda s: order[s])
    period = min(offsets) - first + 1
    while not all(done):
        for s in slots:
            i = first + period - offsets[s]
            if done[s] or i < 1:
                continue
            rules.tick()
            c = contenders[s]
            iters[s] = i
            if c.converges == i:
                done[s] = True
                gain = POOL_UNIT * max(0, floor - i) + (POOL_UNIT if ahead[s] and refunds else 0)
                if gain:
                    rules.give(gain)
            elif i + 1 < floor:
                continue
            elif i + 1 == floor or ahead[s]:
                # the next iteration is certain, so decide the one after it
                asking[s] = True
                ahead[s] = rules.request(c.onu, i + 1 < cap)
                if ahead[s]:
                    grants[s] += 1
                else:
                    refused[s] = True
                    done[s] = True
                    iters[s] = i + 1
            else:
                asking[s] = True
                if rules.request(c.onu, i < cap):
                    grants[s] += 1
                else:
                    refused[s] = True
                    done[s] = True
            if done[s]:
                asking[s] = False
                if not still_asking(c.onu):
                    rules.drop(c.onu)
        period += 1
    rules.settle()
    return Outcome(tuple(iters), rules.pool, tuple(refused), tuple(grants))


def outcomes(contenders, budget, max_offset=1, refunds=True):
    """Every outcome the rules allow when the floor boundaries lie within max_offset periods of each other.

    Outcomes are keyed by iteration counts and pool level, with the runs that
    give them. With refunds off, an unused grant stays spent, which tells
    whether a contest depends on the refund at all.
    """
    count = len(contenders)
    returns = sum(1 for c in contenders if c.converges)
    found = {}
    for order in itertools.permutations(range(count)):
        for offsets in itertools.product(range(max_offset + 1), repeat=count):
            if 0 not in offsets:
                continue
            for lags in itertools.product((0, 1), repeat=returns):
                result = run_rules(contenders, budget, order, offsets, lags, refunds)
                found.setdefault((result.iters, result.pool), []).append(result)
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
