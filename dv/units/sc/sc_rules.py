"""Rule checker for the iteration scheduler, fed with the unit's ports once per cycle."""

from dataclasses import dataclass, field
from itertools import permutations

ONE_ITER = 16
DEC_SLOTS = 4

# A slot counts as loading from its load command until the decoder releases
# the ingest slot that the command named. The checker takes the start as
# uncertain for a few cycles and the end as uncertain for a few cycles after
# the release, and takes a slot as certainly stopping for a few cycles after
# its stop decision.
LOADING_SLACK = 3
STOPPING = 4

# A state set larger than this means the checker has lost track.
MAX_BRANCHES = 256

# codeword descriptor layout, read from the RTL include file
import sys  # noqa: E402
from pathlib import Path  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from tb.defs import CWD_FIELDS  # noqa: E402


def cwd_field(word, name):
    lsb, width = CWD_FIELDS[name]
    return (word >> lsb) & ((1 << width) - 1)


def pack_cwd(**fields):
    word = 0
    for name, value in fields.items():
        lsb, width = CWD_FIELDS[name]
        assert 0 <= value < (1 << width), name
        word |= value << lsb
    return word


def pages_needed(cwd, page_bits):
    info = cwd_field(cwd, "k") - cwd_field(cwd, "s")
    return -(-info // page_bits)


def drr_evaluate(deficits, onu, quantum):
    """Whether a request of onu wins the round robin, and the deficits after the evaluation (before the grant)."""
    deficits = dict(deficits)
    if onu not in deficits:
        for other in deficits:
            deficits[other] = quantum
        deficits[onu] = quantum
        return True, deficits
    if deficits[onu] > 0:
        return True, deficits
    if not any(value > 0 for other, value in deficits.items() if other != onu):
        for other in deficits:
            deficits[other] += quantum
        return True, deficits
    return False, deficits


def frozen(deficits):
    return frozenset(deficits.items())


@dataclass
class RuleSlot:
    state: str = "idle"
    onu: int = 0
    tag: int = 0
    key: tuple = ()
    count: int = 0
    islot: int = -1
    load_cycle: int = -1000
    release_cycle: int = None
    stop_cycle: int = -1000
    last_bnd: int = -1000
    asking: bool = False
    ahead: bool = False
    history: list = field(default_factory=list)

    def count_at(self, cycle):
        """Iterations completed at cycle, or None when the slot did not hold this codeword then."""
        if self.load_cycle > cycle:
            return None
        count = 0
        for when, value in self.history:
            if when <= cycle:
                count = value
        return count


@dataclass
class Decision:
    cycle: int
    slot: int
    onu: int
    key: tuple
    iters: int
    clean: bool
    stop: bool
    reason: str
    last: bool = False


class Rules:
    """Checks every admission, iteration decision and pool change against the scheduler's rules.

    Where the documents leave a cycle or an order open, the checker keeps
    every reading that they allow and fails only when none of them fits:
    the ingest level may be that of either of the two cycles before the
    answer, the pool may change up to three cycles after its event, and the
    round robin state is a set of candidate states.

    Past the floor an iteration is granted one boundary ahead. At boundary i
    with i + 1 >= floor, iteration i + 1 runs if it is in the floor or was
    granted, and the answer grants i + 2 or announces i + 1 as the last one.
    A granted iteration that does not run goes back to the pool. A boundary
    whose next iteration is neither in the floor nor granted is decided late,
    for i + 1 alone, and announces nothing.
    """

    def __init__(self, log, page_bits):
        self.log = log
        self.page_bits = page_bits
        self.errors = []
        self.decisions = []
        self.admissions = []
        self.forced = []
        self.refusals = {}
        self.grants = {}
        self.reset_exercised = 0
        self.samples = []
        self.reset()

    def reset(self):
        self.slots = [RuleSlot() for _ in range(DEC_SLOTS)]
        self.pool = 0
        self.pendings = {()}
        self.drr = {frozenset()}
        self.had_entry = set()
        self.window = None
        self.last_high = -1000
        self.must_stop = {}
        self.nets = []
        self.marks = 0

    def fail(self, cycle, text):
        message = f"cycle {cycle}: {text}"
        self.log.error(message)
        if len(self.errors) < 50:
            self.errors.append(message)

    # per cycle
    def step(self, cycle, sample):
        self.samples.append(sample)
        if len(self.samples) > 5:
            self.samples.pop(0)
        if not sample.rst_n:
            for name in ("admit", "load_valid", "alloc_valid", "dec_valid", "dec_last"):
                if getattr(sample, name):
                    self.fail(cycle, f"{name} asserted during reset")
            if sample.pool:
                self.fail(cycle, f"pool level {sample.pool} during reset")
            self.reset()
            return
        previous = self.samples[-2] if len(self.samples) > 1 else None
        if previous is not None and not previous.rst_n:
            previous = None

        self.releases(cycle, sample)
        self.admission(cycle, sample, previous)
        self.answers(cycle, sample, previous)
        self.aborts(cycle, sample)
        self.match_pool(cycle, sample)
        self.watch_high(cycle, sample)

    def releases(self, cycle, s):
        if not s.release_valid:
            return
        for slot in self.slots:
            if slot.islot == s.release_slot and slot.release_cycle is None and slot.load_cycle < cycle:
                slot.release_cycle = cycle
                return
        self.fail(cycle, f"testbench: release of ingest slot {s.release_slot}, which no load named")

    # admission
    def ready(self, sample):
        return (sample.rst_n and sample.head_valid and not (sample.aborted >> cwd_field(sample.head_cwd, "tag")) & 1
                and sample.slot_free and sample.desc_avail
                and sample.pages_free >= pages_needed(sample.head_cwd, self.page_bits))

    @staticmethod
    def same_head(first, second):
        return (first.head_valid and second.head_valid and first.head_slot == second.head_slot
                and first.head_cwd == second.head_cwd)

    def admission(self, cycle, s, previous):
        pulses = (s.admit, s.load_valid, s.alloc_valid)
        if any(pulses) and not all(pulses):
            self.fail(cycle, f"admit, load and alloc pulses differ: {pulses}")
        if s.admit:
            dslot = s.load_dslot
            if previous is None:
                self.fail(cycle, "admission in the first cycle after reset, with no decision cycle before it")
            else:
                d = previous
                need = pages_needed(d.head_cwd, self.page_bits)
                if not d.head_valid:
                    self.fail(cycle, "admission without a head in the decision cycle")
                elif (d.aborted >> cwd_field(d.head_cwd, "tag")) & 1:
                    self.fail(cycle, f"admitted a head whose tag {cwd_field(d.head_cwd, 'tag')} was aborted")
                if not d.desc_avail:
                    self.fail(cycle, "admission without a free descriptor")
                if d.pages_free < need:
                    self.fail(cycle, f"admission with {d.pages_free} free pages, {need} needed")
                if not (d.slot_free >> dslot) & 1 or not (s.slot_free >> dslot) & 1:
                    self.fail(cycle, f"load into decoder slot {dslot}, which was not free")
                if not self.same_head(d, s):
                    self.fail(cycle, "admission pulse although the ingest head changed after the decision")
                if d.admit:
                    self.fail(cycle, "admissions in two consecutive cycles")
            if self.slots[dslot].state == "run":
                self.fail(cycle, f"load into decoder slot {dslot}, which still runs a codeword")
            checks = (("load_islot", s.load_islot, s.head_slot), ("load_cwd", s.load_cwd, s.head_cwd),
                      ("load_desc", s.load_desc, s.next_desc), ("alloc_cwd", s.alloc_cwd, s.head_cwd),
                      ("alloc_pages", s.alloc_pages, pages_needed(s.head_cwd, self.page_bits)))
            for name, seen, expected in checks:
                if seen != expected:
                    self.fail(cycle, f"{name} is {seen:#x}, expected {expected:#x}")
            slot = self.slots[dslot]
            self.linger_slot(slot)
            self.slots[dslot] = RuleSlot(state="run", onu=cwd_field(s.load_cwd, "onu"),
                                         tag=cwd_field(s.load_cwd, "tag"),
                                         key=(cwd_field(s.load_cwd, "burst"), cwd_field(s.load_cwd, "idx")),
                                         islot=s.load_islot, load_cycle=cycle, last_bnd=cycle)
            self.pool_event((cycle, "gain", s.credit))
            self.admissions.append((cycle, dslot, self.slots[dslot].key))

        if len(self.samples) >= 3:
            first, second, third = self.samples[-3:]
            if (self.ready(first) and self.ready(second) and self.same_head(first, second)
                    and self.same_head(second, third) and not (first.admit or second.admit or third.admit)):
                self.fail(cycle, "head not admitted although a decoder slot, a descriptor and the pages were free "
                                 "for two cycles")

    # iteration decisions
    def answers(self, cycle, s, previous):
        boundary = previous if previous is not None and previous.bnd_valid else None
        if s.dec_last and not s.dec_valid:
            self.fail(cycle, "last iteration announced without a decision")
        if s.dec_valid and boundary is None:
            self.fail(cycle, f"decision for slot {s.dec_dslot} without a boundary in the cycle before")
            return
        if boundary is not None and not s.dec_valid:
            self.fail(cycle, f"no decision one cycle after the boundary of slot {boundary.bnd_dslot}")
            return
        if boundary is None:
            return
        if s.dec_dslot != boundary.bnd_dslot:
            self.fail(cycle, f"decision for slot {s.dec_dslot}, boundary was slot {boundary.bnd_dslot}")
            return
        self.decide(cycle, boundary, s)

    def levels(self):
        """Ingest levels of the boundary cycle and the one before it."""
        return [sample.level for sample in self.samples[-3:-1] if sample.rst_n] or [self.samples[-1].level]

    def corrections(self, cycle):
        """Fewest and most decoder slots that the high-water rule can take off this cycle's ingest level.

        The level of a cycle still holds an ingest slot that is released in
        that cycle, so its load still counts there.
        """
        least = most = 0
        for slot in self.slots:
            # An aborted slot whose load is still in flight counts for the
            # load and again for its stop, because each frees an ingest slot.
            if slot.state in ("run", "aborted"):
                age = cycle - slot.load_cycle
                released = slot.release_cycle
                if age >= LOADING_SLACK - 1 and (released is None or cycle <= released):
                    least += 1
                if age >= -1 and (released is None or cycle <= released + LOADING_SLACK):
                    most += 1
            if slot.state != "run":
                most += 1
                if slot.state in ("stopped", "announced") and 0 <= cycle - slot.stop_cycle <= STOPPING:
                    least += 1
        return least, most

    def effective(self):
        """Lowest and highest net level that a decision of this cycle can read.

        Each level is taken with the slots that counted in its own cycle, one
        or two cycles back.
        """
        nets = self.nets[-3:-1] or self.nets[-1:]
        return min(level - most for level, _, most in nets), max(level - least for level, least, _ in nets)

    def mark_possible(self, slot):
        """Whether a mark can have been set on the slot since its last boundary.

        A mark is set in a cycle with the level at or above the high-water
        mark and stays until the slot's next boundary, so the level at the
        boundary itself need not be high any more.
        """
        return self.last_high >= slot.last_bnd - 2

    def oblige_rivals(self, cycle, dslot, iters):
        # Marks go to the unmarked slot with the most iterations, so a slot
        # that had more than the forced one all along was marked before it
        # and must stop at its own next boundary.
        for other, count in self.victim_rivals(dslot, iters):
            self.must_stop.setdefault(other, (cycle, dslot, iters, count))

    def victim_rivals(self, dslot, iters):
        """Other running slots that had more iterations than iters throughout the stopped slot's last iteration."""
        since = self.slots[dslot].last_bnd
        rivals = []
        for other, slot in enumerate(self.slots):
            if other == dslot or slot.state != "run":
                continue
            count = slot.count_at(since)
            if count is not None and count > iters:
                rivals.append((other, count))
        return rivals

    def pool_bounds(self, pool_max):
        grants = max(sum(1 for _, kind, _ in pending if kind == "grant") for pending in self.pendings)
        gains = max(sum(amount for _, kind, amount in pending if kind == "gain") for pending in self.pendings)
        return self.pool - ONE_ITER * grants, min(pool_max, self.pool + gains)

    def decide(self, cycle, b, s):
        dslot, iters, clean, stop = b.bnd_dslot, b.bnd_iters, bool(b.bnd_clean), bool(s.dec_stop)
        last = bool(s.dec_last)
        slot = self.slots[dslot]
        if slot.state != "run":
            self.fail(cycle, f"testbench: boundary of decoder slot {dslot}, which holds no running codeword")
            return
        if iters != slot.count + 1:
            self.fail(cycle, f"testbench: slot {dslot} reported iteration {iters} after {slot.count}")
        if stop and last:
            self.fail(cycle, f"slot {dslot} stopped at iteration {iters} with a last iteration announced")
            last = False
        levels = self.levels()
        reason = "continue"
        granted = False
        ask = iters + 1 >= s.floor
        owed = self.must_stop.pop(dslot, None)
        if owed is not None and not stop:
            self.fail(cycle, f"slot {dslot} continued after iteration {iters}, although it had {owed[3]} iterations "
                             f"when slot {owed[1]} was forced to stop at {owed[2]} in cycle {owed[0]}, so it was "
                             "marked first")

        if clean:
            reason = "converged"
            if not stop:
                self.fail(cycle, f"slot {dslot} continued after a clean iteration {iters}")
            if iters < s.floor:
                self.pool_event((cycle, "gain", ONE_ITER * (s.floor - iters)))
        elif iters < s.floor or slot.ahead:
            # iteration i + 1 is in the floor or was granted at the boundary before
            if stop and iters >= s.floor and iters >= s.cap:
                reason = "cap"
            elif stop:
                reason = "forced"
                self.take_mark(cycle, dslot, iters)
                if not self.mark_possible(slot):
                    self.fail(cycle, f"slot {dslot} stopped at iteration {iters}, before iteration {iters + 1} that "
                                     f"{'the floor ' + str(s.floor) if iters < s.floor else 'a grant'} gives it, "
                                     f"although the ingest level was under the high-water mark {s.high} (after "
                                     f"the correction) in every cycle since its last boundary in cycle "
                                     f"{slot.last_bnd}")
                if iters < s.floor:
                    self.oblige_rivals(cycle, dslot, iters)
                    self.forced.append((cycle, dslot, iters, slot.key))
            elif iters >= s.floor and iters >= s.cap:
                self.fail(cycle, f"slot {dslot} ran granted iteration {iters + 1} past the cap {s.cap}")
            elif ask:
                reason = self.request(cycle, dslot, slot, iters + 2, last, levels, s, ahead=True)
                granted = not last
            elif last:
                self.fail(cycle, f"slot {dslot} announced iteration {iters + 1} as its last, below the floor "
                                 f"{s.floor}")
        else:
            if last:
                self.fail(cycle, f"slot {dslot} announced iteration {iters + 1} as its last at a boundary without a "
                                 "grant ahead, where that iteration itself is decided")
            reason = self.request(cycle, dslot, slot, iters + 1, stop, levels, s, ahead=False)
        if stop and slot.ahead:
            self.pool_event((cycle, "gain", ONE_ITER))

        self.decisions.append(Decision(cycle, dslot, slot.onu, slot.key, iters, clean, stop, reason, last))
        slot.count = iters
        slot.ahead = granted
        if stop or last:
            slot.state = "stopped" if stop else "announced"
            slot.stop_cycle = cycle
            self.window = None
            if not stop:
                slot.history.append((cycle, iters))
            if slot.asking or ask:
                self.drop_if_idle(slot)
        else:
            slot.history.append((cycle, iters))
            if ask:
                slot.asking = True
            if self.window is not None and cycle >= self.window[0] + 3:
                self.window[2].add(dslot)
        slot.last_bnd = cycle

    def request(self, cycle, dslot, slot, target, refused_seen, levels, s, ahead):
        """Check the grant or refusal of iteration target; ahead when it is decided one boundary early."""
        onu = slot.onu
        cap_ok = target <= s.cap
        pool_low, pool_high = self.pool_bounds(s.pool_max)
        # An answer of continue cannot hide a forced stop.
        forced_possible = not ahead and self.mark_possible(slot)
        certain = cap_ok and pool_low >= ONE_ITER and max(levels) < s.soft and not forced_possible
        refused = not cap_ok or pool_high < ONE_ITER or min(levels) >= s.soft
        when = "ahead" if ahead else "late"

        if not refused_seen:
            if not cap_ok:
                self.fail(cycle, f"slot {dslot} granted iteration {target} ({when}) past the cap {s.cap}")
            if pool_high < ONE_ITER:
                self.fail(cycle, f"slot {dslot} granted iteration {target} ({when}) with the pool at most "
                                 f"{pool_high}")
            if min(levels) >= s.soft:
                self.fail(cycle, f"slot {dslot} granted iteration {target} ({when}) with the ingest level {levels} "
                                 f"at or above the soft mark {s.soft}")
            after = set()
            for state in self.drr:
                wins, deficits = drr_evaluate(dict(state), onu, s.quantum)
                if wins:
                    deficits[onu] -= 1
                    after.add(frozen(deficits))
            if not after:
                self.fail(cycle, f"ONU {onu} (slot {dslot}) granted iteration {target} ({when}) although it loses "
                                 f"the round robin in every state {self.describe_drr()}")
                for state in self.drr:
                    deficits = dict(state)
                    deficits[onu] = max(0, deficits.get(onu, s.quantum) - 1)
                    after.add(frozen(deficits))
            if not any(onu in dict(state) for state in self.drr) and onu in self.had_entry and all(
                    any(value > 0 for other, value in state if other != onu) for state in self.drr):
                self.reset_exercised += 1
            self.set_drr(cycle, after)
            self.had_entry.add(onu)
            self.pool_event((cycle, "grant", ONE_ITER))
            self.grants[onu] = self.grants.get(onu, 0) + 1
            return "granted"

        after = set()
        for state in self.drr:
            wins, deficits = drr_evaluate(dict(state), onu, s.quantum)
            if certain and wins:
                continue
            after.add(state)
            if not certain:
                after.add(frozen(deficits))
        if not after:
            self.fail(cycle, f"slot {dslot} (ONU {onu}) refused iteration {target} ({when}) although the cap "
                             f"{s.cap}, the pool (at least {pool_low}), the ingest level {levels} under the soft "
                             f"mark {s.soft} and the round robin {self.describe_drr()} all allow it")
            after = set(self.drr)
        self.set_drr(cycle, after)
        if not cap_ok:
            reason = "cap"
        elif refused and pool_high < ONE_ITER:
            reason = "pool"
        elif refused:
            reason = "soft"
        elif certain:
            reason = "round robin"
        else:
            reason = "refused"
        self.refusals[reason] = self.refusals.get(reason, 0) + 1
        return reason

    def set_drr(self, cycle, states):
        if len(states) > MAX_BRANCHES:
            self.fail(cycle, f"checker: {len(states)} candidate round robin states")
            states = set(list(states)[:MAX_BRANCHES])
        self.drr = states

    def describe_drr(self):
        return sorted(sorted(state) for state in self.drr)[:4]

    def drop_if_idle(self, slot, maybe=False):
        onu = slot.onu
        if any(other is not slot and other.state == "run" and other.asking and other.onu == onu
               for other in self.slots):
            return
        dropped = {frozenset(item for item in state if item[0] != onu) for state in self.drr}
        self.drr = (self.drr | dropped) if maybe else dropped

    def linger_slot(self, slot):
        # An aborted codeword ends without a decision, so its ONU may leave the
        # round robin at the abort or only when the slot is reloaded.
        if slot.state == "aborted" and slot.asking:
            self.drop_if_idle(slot, maybe=True)

    def aborts(self, cycle, s):
        for dslot, slot in enumerate(self.slots):
            if slot.state != "run" or not (s.aborted >> slot.tag) & 1:
                continue
            if s.bnd_valid and s.bnd_dslot == dslot:
                continue
            slot.state = "aborted"
            slot.stop_cycle = cycle
            self.must_stop.pop(dslot, None)
            self.window = None
            if slot.ahead:
                self.pool_event((cycle, "gain", ONE_ITER))
                slot.ahead = False
            if slot.asking:
                self.drop_if_idle(slot, maybe=True)

    # pool
    @staticmethod
    def pool_after(start, events, pool_max):
        """Every pool level that the events can leave, in any order, with no grant taken below one iteration."""
        reached = set()
        for order in permutations(events):
            value = start
            for _, kind, amount in order:
                if kind == "grant":
                    if value < ONE_ITER:
                        break
                    value -= ONE_ITER
                else:
                    value = min(value + amount, pool_max)
            else:
                reached.add(value)
        return reached

    def pool_event(self, event):
        self.pendings = {pending + (event,) for pending in self.pendings}

    def match_pool(self, cycle, s):
        """Take the pool reading as some of the pending events applied.

        The events of one cycle need not show in one cycle, so any subset
        can be the one applied. A gain lost to saturation leaves the level
        as it was, so we keep every subset that fits as a candidate and drop
        a candidate only when it holds an event that has not shown for more
        than three cycles.
        """
        seen = s.pool
        if seen > s.pool_max:
            self.fail(cycle, f"pool level {seen} above the maximum {s.pool_max}")
        fewest = min(len(pending) for pending in self.pendings)
        if fewest > 8:
            self.fail(cycle, f"pool level {seen} has not followed {fewest} events")
            self.pool, self.pendings = seen, {()}
            return

        fitting = set()
        for pending in self.pendings:
            if len(pending) > 8:
                continue
            for mask in range(1 << len(pending)):
                chosen = [event for bit, event in enumerate(pending) if (mask >> bit) & 1]
                if seen in self.pool_after(self.pool, chosen, s.pool_max):
                    fitting.add(tuple(event for bit, event in enumerate(pending) if not (mask >> bit) & 1))
        if not fitting:
            shown = min(self.pendings, key=len)
            self.fail(cycle, f"pool level {seen}, expected {self.pool} with pending events {list(shown)}")
            self.pool, self.pendings = seen, {()}
            return

        live = {pending for pending in fitting if all(when >= cycle - 3 for when, _, _ in pending)}
        if not live:
            stale = min(([event for event in pending if event[0] < cycle - 3] for pending in fitting), key=len)
            self.fail(cycle, f"pool level {seen} does not show the events {stale}")
            live = {tuple(event for event in pending if event[0] >= cycle - 3) for pending in fitting}
        if len(live) > MAX_BRANCHES:
            self.fail(cycle, f"checker: {len(live)} candidate pool histories")
            live = set(sorted(live, key=len)[:MAX_BRANCHES])
        self.pool, self.pendings = seen, live

    # high-water mark
    def take_mark(self, cycle, dslot, iters):
        if self.marks:
            self.marks -= 1
            return
        self.fail(cycle, f"slot {dslot} forced to stop after iteration {iters}, although every mark that the "
                         "level allowed had been used by an earlier forced stop")

    def count_marks(self, high, mark):
        """Most marks that can stand now: one more in every cycle in which the net level less them reaches the mark.

        A mark is cleared by the forced stop that uses it. A marked slot
        that stops otherwise keeps its mark here, which only loosens the
        bound.
        """
        markable = sum(1 for slot in self.slots if slot.state == "run")
        self.marks = min(self.marks, markable)
        if high - self.marks >= mark and self.marks < markable:
            self.marks += 1

    def watch_high(self, cycle, s):
        least, most = self.corrections(cycle)
        self.nets.append((s.level, least, most))
        if len(self.nets) > 3:
            self.nets.pop(0)
        levels = self.levels()
        low, high = self.effective()
        self.count_marks(high, s.high)
        if high >= s.high:
            self.last_high = cycle
        running = {dslot for dslot, slot in enumerate(self.slots) if slot.state == "run"}
        if low < s.high or not running:
            self.window = None
            return
        if self.window is None:
            self.window = (cycle, running, set())
            return
        start, needed, passed = self.window
        needed &= running
        if needed and needed <= passed:
            self.fail(cycle, f"ingest level at or above the high-water mark {s.high} since cycle {start} "
                             f"(levels {levels}, at least {low} after the correction) and slots {sorted(needed)} "
                             "each passed a boundary, but none was stopped")
            self.window = None
