"""Cycle engine and the port agents: APB master, grant master, soft-bit driver and output sink."""

import random
from collections import deque

import numpy as np
from cocotb.queue import Queue
from cocotb.triggers import Event, ReadOnly, RisingEdge

from .line import LANES, Doubles, pack_word
from .regmap import CT_WINDOW, Record


class ProtocolError(Exception):
    pass


def read_int(handle):
    """Integer value of a port; X or Z raises, because a known value is expected wherever we sample."""
    text = handle._handle.get_signal_val_binstr()
    try:
        return int(text, 2)
    except ValueError:
        raise ProtocolError(f"{handle._path} is {text}") from None


class Engine:
    """One clocked loop for every agent: drive after the rising edge, sample in the read-only phase."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.agents = []
        self.in_reset = True
        self.edges_since_release = None
        self.ready_cycle = None
        self.errors = []
        self.ports = {}
        self.driven = {}

    def port(self, name):
        handle = self.ports.get(name)
        if handle is None:
            handle = self.ports[name] = getattr(self.dut, name)
        return handle

    def drive(self, name, value):
        """Write an input port unless it holds that value already.

        A cycle with any write costs the simulator one more evaluation of the
        whole model, so we skip the writes that change nothing. Writes to a
        port must all come through here, or the record of what it holds goes
        stale.
        """
        if self.driven.get(name) != value:
            self.port(name).value = value
            self.driven[name] = value

    def add(self, agent):
        self.agents.append(agent)
        return agent

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def assert_reset(self):
        self.in_reset = True
        self.edges_since_release = None

    def release_reset(self):
        self.edges_since_release = 0

    async def run(self):
        edge = RisingEdge(self.dut.clk)
        settle = ReadOnly()
        while True:
            await edge
            self.cycle += 1
            if self.edges_since_release is not None:
                self.edges_since_release += 1
                # internal reset ends on the third rising edge after rst_n rises
                if self.edges_since_release == 3:
                    self.in_reset = False
                    self.ready_cycle = self.cycle
                    self.edges_since_release = None
                    for agent in self.agents:
                        agent.reset_done()
            for agent in self.agents:
                agent.edge()
            await settle
            for agent in self.agents:
                try:
                    agent.sample()
                except ProtocolError as exc:
                    self.error(str(exc))


class Agent:
    def __init__(self, engine):
        self.engine = engine
        self.dut = engine.dut
        self.drive = engine.drive
        self.port = engine.port

    def read(self, name):
        return read_int(self.port(name))

    def reset_done(self):
        pass

    def edge(self):
        pass

    def sample(self):
        pass


class ApbOp:
    def __init__(self, addr, write, data, expect_err):
        self.addr = addr
        self.write = write
        self.data = data
        self.expect_err = expect_err
        self.rdata = None
        self.err = None
        self.cycle = None
        self.waits = 0
        self.cut_by_reset = False
        self.set_up_in_reset = False
        self.done = Event()


class ApbMaster(Agent):
    def __init__(self, engine, timeout=2000):
        super().__init__(engine)
        self.queue = deque()
        self.op = None
        self.phase = "idle"
        self.timeout = timeout
        self.finished = None
        self.log = []
        self.drive("psel", 0)
        self.drive("penable", 0)
        self.drive("pwrite", 0)
        self.drive("paddr", 0)
        self.drive("pwdata", 0)
        self.drive("pstrb", 0xF)
        self.drive("pprot", 0)

    def submit(self, addr, write, data=0, expect_err=False):
        op = ApbOp(addr, write, data, expect_err)
        self.queue.append(op)
        return op

    def set_up_now(self, addr, write, data=0, expect_err=False):
        """Start a transfer in the current cycle, while rst_n is low, and hold it until pready."""
        op = self.op = ApbOp(addr, write, data, expect_err)
        op.set_up_in_reset = True
        self.phase = "setup"
        self.drive("psel", 1)
        self.drive("penable", 0)
        self.drive("pwrite", int(write))
        self.drive("paddr", addr)
        self.drive("pwdata", data if write else random.getrandbits(32))
        return op

    def reset_cut(self):
        if self.op is not None:
            self.op.cut_by_reset = True
            self.op.done.set()
            self.op = None
        self.phase = "idle"
        self.drive("psel", 0)
        self.drive("penable", 0)

    def edge(self):
        if self.finished is not None:
            op, self.finished = self.finished, None
            op.done.set()
            self.op = None
            self.phase = "idle"
        if self.phase == "setup":
            self.drive("penable", 1)
            self.phase = "access"
            return
        if self.phase == "access":
            return
        if self.engine.in_reset or not self.queue:
            if self.phase == "idle":
                self.drive("psel", 0)
                self.drive("penable", 0)
            return
        op = self.op = self.queue.popleft()
        self.drive("psel", 1)
        self.drive("penable", 0)
        self.drive("pwrite", int(op.write))
        self.drive("paddr", op.addr)
        self.drive("pwdata", op.data if op.write else random.getrandbits(32))
        self.phase = "setup"

    def sample(self):
        if self.engine.in_reset:
            if self.read("pready"):
                raise ProtocolError("pready high during reset")
            return
        if self.phase != "access":
            return
        op = self.op
        if not self.read("pready"):
            op.waits += 1
            if op.waits > self.timeout:
                self.finished = op
                op.err = None
                raise ProtocolError(f"APB access to {op.addr:#06x} got no pready")
            return
        op.err = bool(self.read("pslverr"))
        if not op.write:
            op.rdata = self.read("prdata")
        op.cycle = self.engine.cycle
        self.finished = op
        self.log.append(op)
        kind = "write" if op.write else "read"
        # expect_err None leaves pslverr to the caller, where timing decides it
        if op.expect_err is not None and op.err != op.expect_err:
            raise ProtocolError(f"APB {kind} {op.addr:#06x} data {op.data:#x}: pslverr {int(op.err)}, "
                                f"expected {int(op.expect_err)}")
        # A transfer set up in reset has its setup phase in the first cycle
        # after reset, so the master sees one wait state more.
        late = int(op.set_up_in_reset)
        in_window = CT_WINDOW[0] <= op.addr <= CT_WINDOW[1]
        if op.write and not in_window and op.waits != late:
            raise ProtocolError(f"APB write to {op.addr:#06x} took {op.waits} wait states, expected {late}")
        if not op.write and op.waits <= late:
            raise ProtocolError(f"APB read of {op.addr:#06x} took {op.waits} wait states, expected more than {late}")


class GrantMaster(Agent):
    def __init__(self, engine):
        super().__init__(engine)
        self.queue = deque()
        self.current = None
        self.moved = False
        self.accepted = []
        self.on_accept = None
        self.tready_gate = None
        self.drive("grant_tvalid", 0)
        self.drive("grant_tdata", 0)

    def post(self, txn, tdata):
        txn.done = Event()
        self.queue.append((txn, tdata))
        return txn

    def pending(self):
        return len(self.queue) + (self.current is not None)

    def reset_cut(self):
        # grants of the old epoch are dropped, as the MAC sends a new map after reset
        for txn, _ in ([self.current] if self.current else []) + list(self.queue):
            txn.note = "dropped by reset"
            txn.done.set()
        self.queue.clear()
        self.current = None
        self.moved = False
        self.drive("grant_tvalid", 0)

    def edge(self):
        if self.moved:
            txn, _ = self.current
            self.accepted.append(txn)
            if self.on_accept is not None:
                self.on_accept(txn)
            txn.done.set()
            self.current = None
            self.moved = False
        if self.current is None and self.queue:
            self.current = self.queue.popleft()
            self.drive("grant_tdata", self.current[1])
            self.drive("grant_tvalid", 1)
        elif self.current is None:
            self.drive("grant_tvalid", 0)

    def sample(self):
        ready = self.read("grant_tready")
        if ready and self.engine.in_reset:
            raise ProtocolError("grant_tready high during reset")
        if ready and self.tready_gate is not None and not self.tready_gate():
            raise ProtocolError("grant_tready high before the frame counter was loaded")
        if self.current is not None and ready:
            self.current[0].cycle = self.engine.cycle
            self.moved = True


class SoftDriver(Agent):
    """PMA and DSP model: one soft-bit word per valid cycle from the current epoch's line."""

    def __init__(self, engine, pattern, frame_words, seed):
        super().__init__(engine)
        self.pattern = pattern
        self.frame_words = frame_words
        self.rng = np.random.default_rng(seed)
        self.garbage = [pack_word(self.rng.integers(-8, 8, size=LANES)) for _ in range(4)]
        self.draws = Doubles(self.rng)
        self.epoch = None
        self.next_word = 0
        self.next_frame_start = 0
        self.frame_listeners = []
        self.hold_word = None
        self.push = False
        self.frame_starts_in_reset = False
        self.drive("soft_valid", 0)
        self.drive("soft_frame_start", 0)
        self.drive("soft_llr", 0)

    def start_epoch(self, epoch, first_frame_start=0):
        self.epoch = epoch
        self.next_word = 0
        self.next_frame_start = first_frame_start
        self.hold_word = None

    def release(self):
        """End a hold and present the held word in the next cycle, whatever the valid pattern."""
        self.hold_word = None
        self.push = True

    def frame_start_after(self, w):
        """Word index of the first frame start at or after word w, with the current frame length."""
        if w <= self.next_frame_start:
            return self.next_frame_start
        steps = -(-(w - self.next_frame_start) // self.frame_words)
        return self.next_frame_start + steps * self.frame_words

    def edge(self):
        valid = self.pattern.next()
        if self.engine.in_reset or self.epoch is None:
            # words during reset are driven but must be ignored
            if self.engine.in_reset and self.frame_starts_in_reset:
                valid = start = True
            else:
                start = valid and self.draws.random() < 0.1
            self.drive("soft_valid", int(valid))
            self.drive("soft_frame_start", int(start))
            if valid:
                self.drive("soft_llr", self.garbage[self.engine.cycle % 4])
            return
        if self.hold_word is not None and self.next_word >= self.hold_word:
            valid = False
        elif self.push:
            valid, self.push = True, False
        if not valid:
            self.drive("soft_valid", 0)
            self.drive("soft_frame_start", int(self.draws.random() < 0.05))
            return
        w = self.next_word
        start = w == self.next_frame_start
        if start:
            self.next_frame_start = w + self.frame_words
        self.drive("soft_valid", 1)
        self.drive("soft_frame_start", int(start))
        self.drive("soft_llr", pack_word(self.epoch.line.word(w)))
        self.epoch.word_cycle.append(self.engine.cycle)
        self.epoch.frame_flag.append(start)
        self.next_word = w + 1
        if start:
            for listener in self.frame_listeners:
                listener(w)


class OutputSink(Agent):
    """AXI4-Stream slave with seeded backpressure; assembles packets into records."""

    def __init__(self, engine, seed, ready_prob=0.7, stall_prob=0.02, stall_len=(5, 40)):
        super().__init__(engine)
        self.rng = random.Random(seed)
        self.ready_prob = ready_prob
        self.stall_prob = stall_prob
        self.stall_len = stall_len
        self.stall = 0
        self.ready = 0
        self.held = None
        self.beat = None
        self.packet = None
        self.records = Queue()
        self.on_record = None
        self.count = 0
        self.forced = {}
        self.drive("out_tready", 0)

    def reset_cut(self):
        self.packet = None
        self.held = None
        self.beat = None

    def edge(self):
        if self.beat is not None:
            self.take(self.beat)
            self.beat = None
        if self.stall:
            self.stall -= 1
            ready = 0
        elif self.rng.random() < self.stall_prob:
            self.stall = self.rng.randint(*self.stall_len)
            ready = 0
        else:
            ready = int(self.rng.random() < self.ready_prob)
        ready = self.forced.pop(self.engine.cycle, ready)
        self.ready = ready
        self.drive("out_tready", ready)

    def sample(self):
        valid = self.read("out_tvalid")
        if self.engine.in_reset:
            if valid:
                raise ProtocolError("out_tvalid high during reset")
            return
        if not valid:
            if self.held is not None:
                raise ProtocolError("out_tvalid dropped before the beat moved")
            return
        beat = (self.read("out_tdata"), self.read("out_tkeep"), self.read("out_tlast"),
                self.read("out_tuser"))
        if self.held is not None and beat != self.held:
            raise ProtocolError("output beat changed while out_tready was low")
        if self.ready:
            self.held = None
            self.beat = beat
        else:
            self.held = beat

    def take(self, beat):
        data, keep, last, user = beat
        cycle = self.engine.cycle
        if user:
            if self.packet is not None:
                self.engine.error("record beat inside a packet (missing out_tlast)")
            if keep != 0xFFFF:
                self.engine.error(f"record beat with out_tkeep {keep:#06x}")
            rec = Record.unpack(data)
            rec.cycle = cycle
            self.packet = (rec, [])
        else:
            if self.packet is None:
                self.engine.error("payload beat outside a packet")
                return
            self.packet[1].append((data, keep))
        if not last:
            if self.packet is not None and self.packet[0].aborted:
                self.engine.error(f"aborted record not alone in its packet: {self.packet[0].brief()}")
            return
        if self.packet is None:
            return
        rec, beats = self.packet
        self.packet = None
        self.finish(rec, beats)

    def finish(self, rec, beats):
        need = 0 if rec.aborted else -(-rec.info_bits // 128)
        if len(beats) != need:
            self.engine.error(f"{len(beats)} payload beats for {rec.info_bits} information bits: {rec.brief()}")
        if not rec.aborted:
            bits = np.zeros(128 * len(beats), dtype=np.uint8)
            for j, (data, keep) in enumerate(beats):
                lo = 128 * j
                used = max(0, min(128, rec.info_bits - lo))
                want = (1 << -(-used // 8)) - 1
                if keep != want:
                    self.engine.error(f"payload beat {j} out_tkeep {keep:#06x}, expected {want:#06x}: {rec.brief()}")
                if data >> used:
                    self.engine.error(f"payload beat {j} has nonzero bits past the information bits")
                raw = np.frombuffer(data.to_bytes(16, "little"), dtype=np.uint8)
                bits[lo:lo + 128] = np.unpackbits(raw, bitorder="little")
            rec.payload = bits[:rec.info_bits]
        self.count += 1
        if self.on_record is not None:
            self.on_record(rec)
        self.records.put_nowait(rec)

    async def codeword(self):
        return await self.records.get()
