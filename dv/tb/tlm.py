"""Transaction-level model: from grants, profiles, codes and the driven line to expected records."""

import bisect
from dataclasses import dataclass, field

import numpy as np

from nh_model import fixed
from nh_model.channel import decoder_input
from nh_model.cut import cut, transmitted_positions

from .regmap import CAUSE_COLLISION, CAUSE_LATE, CAUSE_MISS

LANES = 144
GRANT_LEAD = 64
PROFILE_SETTLE = 40
OPEN_SETTLE = 40


class StimulusError(Exception):
    """The stimulus lands where the specification leaves the outcome to timing."""


@dataclass
class Profile:
    delim: int = 0
    length: int = 0
    max_err: int = 0
    window: int = 0
    puncture: int = 0
    shorten: int = 0
    code_slot: int = 0
    enable: bool = False


@dataclass
class GrantTxn:
    frame: int
    start_word: int
    words: int
    onu: int
    profile: int
    cycle: int = -1
    note: str = ""


@dataclass
class EpochLog:
    """Everything that happened at the ports between two resets, with cycle stamps."""

    line: object
    start_cycle: int = 0
    word_cycle: list = field(default_factory=list)
    frame_flag: list = field(default_factory=list)
    frame_loads: list = field(default_factory=list)
    grants: list = field(default_factory=list)
    profile_log: list = field(default_factory=list)
    code_log: list = field(default_factory=list)
    floor: int = 8
    cap: int = 16
    closed: bool = False
    complete: bool = True
    records: list = field(default_factory=list)
    plans: list = field(default_factory=list)
    sync_cycle: int = None
    sync_scan: int = 0

    @property
    def limit(self):
        """Most iterations a codeword can get. A cap below the floor leaves the floor in force."""
        return max(self.floor, self.cap)


@dataclass
class CodewordPrediction:
    index: int
    shortening: int
    info_bits: int
    llr: np.ndarray
    end_word: int
    decoded: dict = field(default_factory=dict)


@dataclass
class BurstPrediction:
    grant: GrantTxn
    accepted: bool
    reason: str = ""
    burst: int = -1
    profile: Profile = None
    code: object = None
    start: int = -1
    opened: bool = False
    late: bool = False
    window: tuple = None
    lock: int = -1
    cause: int = 0
    collision_word: int = -1
    dequeued: int = -1
    cut_by_reset: bool = False
    layout: object = None
    codewords: list = field(default_factory=list)

    @property
    def count(self):
        return self.layout.count if self.layout is not None else 0

    def describe(self):
        g = self.grant
        text = (f"grant onu {g.onu} profile {g.profile} frame {g.frame} word {g.start_word} "
                f"words {g.words}")
        if not self.accepted:
            return text + f" rejected ({self.reason})"
        text += f" burst {self.burst} count {self.count}"
        if self.late:
            return text + " late"
        if self.cut_by_reset:
            return text + " cut by reset before its start"
        if self.lock < 0:
            return text + f" window {self.window} miss"
        text += f" lock bit {self.lock} (word {self.lock // LANES} lane {self.lock % LANES})"
        if self.cause == CAUSE_COLLISION:
            text += f" collision at word {self.collision_word}"
        return text


class Tlm:
    def __init__(self, log):
        self.log = log
        self.positions = None

    # frame and word numbering
    def walk(self):
        log = self.log
        frame, word, synced = 0, 0, False
        armed = None
        loads = sorted(log.frame_loads)
        li = 0
        out = []
        sync_word = None
        for w, (cycle, start) in enumerate(zip(log.word_cycle, log.frame_flag)):
            while li < len(loads) and loads[li][0] < cycle:
                armed = loads[li][1]
                li += 1
            if start:
                if armed is not None:
                    frame, armed = armed, None
                    if not synced:
                        sync_word = w
                    synced = True
                else:
                    frame = (frame + 1) % 16
                word = 0
            else:
                word = (word + 1) % 65536
            out.append((frame, word))
        self.positions = out
        self.sync_word = sync_word
        return out

    def word_at_cycle(self, cycle):
        """Index of the last word presented at or before cycle, -1 when none."""
        return bisect.bisect_right(self.log.word_cycle, cycle) - 1

    def target_word(self, grant, after):
        for w in range(after + 1, len(self.positions)):
            if self.positions[w] == (grant.frame, grant.start_word):
                return w
        return None

    # state of profiles and code slots at acceptance
    def profile_at(self, number, cycle):
        state = Profile()
        for c, n, prof in self.log.profile_log:
            if n != number:
                continue
            if c < cycle:
                state = prof
            elif c <= cycle + PROFILE_SETTLE:
                raise StimulusError(f"profile {number} committed at cycle {c}, "
                                    f"too close to a grant accepted at cycle {cycle}")
        return state

    def code_at(self, slot, cycle):
        code = None
        for c, s, value in self.log.code_log:
            if s != slot:
                continue
            if c < cycle:
                code = value
            elif c <= cycle + PROFILE_SETTLE:
                raise StimulusError(f"code slot {slot} changed at cycle {c}, "
                                    f"too close to a grant accepted at cycle {cycle}")
        return code

    def predict(self):
        if self.positions is None:
            self.walk()
        log = self.log
        preds = []
        burst = 0
        previous = None
        previous_dequeued = -1
        for g in (g for g in log.grants if g.cycle >= 0):
            p = BurstPrediction(grant=g, accepted=False)
            preds.append(p)
            if self.sync_word is None or log.word_cycle[self.sync_word] >= g.cycle:
                raise StimulusError(f"grant accepted at cycle {g.cycle} before the frame counter was loaded")
            now = self.word_at_cycle(g.cycle)
            cf, cw = self.positions[now]
            d = (g.frame - cf) % 16
            future = 1 <= d <= 7 or (d == 0 and g.start_word > cw)
            target = self.target_word(g, now) if future else None
            p.start = target if target is not None else -1

            # acceptance checks
            prof = self.profile_at(g.profile, g.cycle)
            p.profile = prof
            code = self.code_at(prof.code_slot, g.cycle) if prof.enable else None
            p.code = code
            reason = ""
            if not prof.enable:
                reason = "profile disabled"
            elif code is None:
                reason = "code slot not valid"
            elif prof.length == 0 or prof.length > 64 or prof.window == 0:
                reason = "delimiter length or window"
            elif prof.puncture + prof.shorten >= code.k:
                reason = "puncturing plus shortening not below K"
            elif code.n - prof.puncture - prof.shorten < 144:
                reason = "full codeword shorter than one word"
            else:
                p.layout = cut(code.n, code.k, prof.puncture, prof.shorten, g.words)
                if p.layout.count == 0 or p.layout.count > 65535:
                    reason = "no codeword or too many"
            # a start that a reset cut off leaves the order check undecided
            cut_off = future and target is None and log.closed
            if not reason and previous is not None and not cut_off:
                reason = self.order_check(previous, p)
            if reason:
                p.reason = reason
                p.layout = None
                continue
            if future and target is None and not log.closed:
                raise StimulusError(f"start of {p.describe()} was never presented")
            p.accepted = True
            p.burst = burst
            burst = (burst + 1) % 65536
            previous = p

            # opened or late
            if cut_off:
                p.cut_by_reset = True
                p.dequeued = float("inf")
            elif target is None:
                p.late = True
                p.dequeued = max(g.cycle, previous_dequeued)
            else:
                lead = log.word_cycle[target] - g.cycle
                if lead >= GRANT_LEAD:
                    p.opened = True
                    p.dequeued = log.word_cycle[target]
                else:
                    raise StimulusError(f"{p.describe()} accepted {lead} cycles before its start word")
            previous_dequeued = p.dequeued

        self.windows(preds)
        return preds

    def order_check(self, prev, p):
        """Reject when the predecessor still waits in the queue and this start is not after it.

        A predecessor stops waiting when its window opens, or when it reaches
        the head of the queue with its start in the past and is found late.
        """
        cycle = p.grant.cycle
        if prev.opened:
            if prev.dequeued < cycle - OPEN_SETTLE:
                return ""
            waiting = prev.dequeued > cycle + OPEN_SETTLE
        else:
            # found late at the head within the sequencer's pipeline, which
            # the specification bounds by the grant lead
            if prev.dequeued + GRANT_LEAD < cycle:
                return ""
            waiting = prev.dequeued > cycle
        if p.start >= 0 and (prev.start < 0 or p.start > prev.start):
            return ""
        if not waiting:
            raise StimulusError(f"order check of {p.describe()} depends on when its predecessor leaves the queue")
        if p.start < 0 and prev.start < 0:
            raise StimulusError(f"{p.describe()} and its waiting predecessor both start in the past, "
                                "and the model does not order two past starts")
        return "start not after the predecessor's"

    def windows(self, preds):
        opened = [p for p in preds if p.accepted and p.opened]
        stream = self.log.line.stream()
        hard = (stream < 0).astype(np.uint8)
        made = len(self.log.word_cycle)
        for i, p in enumerate(opened):
            nxt = opened[i + 1].start if i + 1 < len(opened) else None
            close = p.start + p.profile.window
            if nxt is not None and nxt < close:
                close = nxt
            p.window = (p.start, close)
            lock = self.search(hard, p.profile, p.start, min(close, made))
            if lock < 0:
                if close > made and not self.log.closed:
                    raise StimulusError(f"window of {p.describe()} was not driven to its end")
                p.cause = CAUSE_MISS
                continue
            p.lock = lock
            last_bit = lock + LANES * p.grant.words
            if nxt is not None and nxt <= last_bit // LANES:
                p.cause = CAUSE_COLLISION
                p.collision_word = nxt
            self.codewords(p, stream)
        for p in preds:
            if p.accepted and p.late:
                p.cause = CAUSE_LATE

    @staticmethod
    def search(hard, prof, first_word, close_word):
        length = prof.length
        d = np.array([(prof.delim >> i) & 1 for i in range(length)], dtype=np.uint8)
        lo, hi = LANES * first_word, LANES * close_word
        if hi <= lo:
            return -1
        pad = max(0, length - 1 - lo)
        segment = hard[max(0, lo - length + 1):hi]
        if pad:
            segment = np.concatenate([np.zeros(pad, dtype=np.uint8), segment])
        windows = np.lib.stride_tricks.sliding_window_view(segment, length)
        dist = np.count_nonzero(windows != d[None, :], axis=1)
        hits = np.flatnonzero(dist <= prof.max_err)
        return lo + int(hits[0]) if hits.size else -1

    def codewords(self, p, stream):
        code, prof, layout = p.code, p.profile, p.layout
        base = p.lock + 1
        for j in range(layout.count):
            s = layout.shortening(j)
            length = layout.length(j)
            first = base + layout.start(j)
            if first + length > len(stream):
                if p.cause == CAUSE_COLLISION or self.log.closed:
                    p.codewords.append(None)
                    continue
                raise StimulusError(f"codeword {j} of {p.describe()} was not driven")
            tx = stream[first:first + length]
            llr = decoder_input(tx, code.n, code.k, prof.puncture, s)
            end_word = (first + length - 1) // LANES
            p.codewords.append(CodewordPrediction(j, s, code.k - s, llr, end_word))

    # decoder results
    @staticmethod
    def decode(code, cwp, iters):
        if iters not in cwp.decoded:
            cwp.decoded[iters] = fixed.decode(code, cwp.llr, iters)
        return cwp.decoded[iters]

    @staticmethod
    def corr_bits(code, cwp, bits, puncture):
        hard = (cwp.llr < 0).astype(np.uint8)
        pos = transmitted_positions(code.n, code.k, puncture, cwp.shortening)
        return int(np.count_nonzero(hard[pos] != bits[pos]))
