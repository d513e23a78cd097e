"""Per-ONU counter unit tests: field selection, clear, and saturation of the corrected-bit counter."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

SEED = int(os.environ.get("NH_SEED", "1"))

# field numbers follow the register offsets of an ONU (ONU_CORR, ONU_FAILED, ONU_MISS)
FIELD_CORR = 0
FIELD_FAILED = 1
FIELD_MISS = 2
FIELD_NAMES = {FIELD_CORR: "ONU_CORR", FIELD_FAILED: "ONU_FAILED", FIELD_MISS: "ONU_MISS"}

CNT_MAX = (1 << 32) - 1
CORR_MAX = (1 << 16) - 1

# The specification allows one update every two cycles, and the RAM is
# cleared during the 256 cycles after reset.
UPDATE_GAP = 2
INIT_LIMIT = 400
READ_LIMIT = 64
QUEUE_DRAIN = 40


class Counters:
    """Saturating model of the per-ONU counters."""

    def __init__(self):
        self.value = {}

    def add(self, onu, field, amount):
        key = (onu, field)
        self.value[key] = min(self.value.get(key, 0) + amount, CNT_MAX)

    def record(self, onu, failed, corr_bits):
        if failed:
            self.add(onu, FIELD_FAILED, 1)
        else:
            self.add(onu, FIELD_CORR, corr_bits)

    def clear(self, onu, field):
        self.value[(onu, field)] = 0

    def get(self, onu, field):
        return self.value.get((onu, field), 0)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = Counters()
        self.failures = []
        self.edge = RisingEdge(dut.clk)

    def expect(self, cond, text):
        if not cond:
            self.failures.append(text)

    async def start(self):
        dut = self.dut
        for name in ("rec_valid", "rec_onu", "rec_failed", "rec_corr_bits", "miss_valid", "miss_onu",
                     "op_valid", "op_clear", "op_onu", "op_field"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 2778, unit="ps").start(start_high=False)
        for _ in range(4):
            await self.edge
        dut.rst_n.value = 1
        for cycle in range(INIT_LIMIT):
            await ReadOnly()
            ready = int(dut.op_ready.value)
            await self.edge
            if ready:
                return cycle
        raise AssertionError(f"op_ready still low {INIT_LIMIT} cycles after reset")

    async def record(self, onu, failed, corr_bits, count=1):
        dut = self.dut
        dut.rec_onu.value = onu
        dut.rec_failed.value = int(failed)
        dut.rec_corr_bits.value = corr_bits
        for _ in range(count):
            dut.rec_valid.value = 1
            await self.edge
            dut.rec_valid.value = 0
            for _ in range(UPDATE_GAP - 1):
                await self.edge
            self.model.record(onu, failed, corr_bits)

    async def miss(self, onu):
        dut = self.dut
        dut.miss_onu.value = onu
        dut.miss_valid.value = 1
        await self.edge
        dut.miss_valid.value = 0
        for _ in range(UPDATE_GAP - 1):
            await self.edge
        self.model.add(onu, FIELD_MISS, 1)

    async def access(self, onu, field, clear):
        """One read or clear once the update queue has drained; returns the data read, None for a clear."""
        dut = self.dut
        for _ in range(QUEUE_DRAIN):
            await self.edge
        dut.op_valid.value = 1
        dut.op_clear.value = int(clear)
        dut.op_onu.value = onu
        dut.op_field.value = field
        for _ in range(READ_LIMIT):
            await ReadOnly()
            ready = int(dut.op_ready.value)
            await self.edge
            if ready:
                break
        else:
            raise AssertionError(f"op_ready stayed low for {READ_LIMIT} cycles")
        dut.op_valid.value = 0
        data = None
        for _ in range(READ_LIMIT):
            await ReadOnly()
            if int(dut.rd_valid.value):
                data = int(dut.rd_data.value)
                break
            await self.edge
        await self.edge
        if clear:
            self.model.clear(onu, field)
            return None
        if data is None:
            raise AssertionError(f"no rd_valid within {READ_LIMIT} cycles of a read")
        return data

    async def check(self, onu, field, where):
        got = await self.access(onu, field, clear=False)
        want = self.model.get(onu, field)
        self.expect(got == want, f"{where}: {FIELD_NAMES[field]}[{onu}] reads {got:#x}, model {want:#x}")
        return got

    def finish(self):
        for text in self.failures[:40]:
            self.dut._log.error(text)
        assert not self.failures, f"{len(self.failures)} check failures, first: {self.failures[0]}"


@cocotb.test()
async def test_onu_fields(dut):
    """Each update goes to its own ONU and field, and a clear zeroes one field only."""
    bench = Bench(dut)
    await bench.start()
    for onu in (0, 3, 4, 255):
        for field in FIELD_NAMES:
            await bench.check(onu, field, "after reset")

    await bench.record(3, False, 5)
    await bench.record(3, False, 7)
    await bench.record(3, True, 11)
    await bench.record(4, True, 0)
    await bench.record(255, False, CORR_MAX)
    await bench.miss(3)
    await bench.miss(3)
    await bench.miss(0)
    for onu in (0, 3, 4, 255):
        for field in FIELD_NAMES:
            await bench.check(onu, field, "after updates")

    await bench.access(3, FIELD_CORR, clear=True)
    for field in FIELD_NAMES:
        await bench.check(3, field, "after clearing ONU_CORR[3]")
    await bench.record(3, False, 2)
    await bench.check(3, FIELD_CORR, "after an update of a cleared counter")
    bench.finish()


@cocotb.test()
async def test_onu_corr_saturates(dut):
    """ONU_CORR stops at 2^32 - 1 instead of wrapping, keeps there, and clears to 0.

    At 65,535 bits per record the counter passes its maximum after 65,537
    records, which takes about 131,000 cycles at the specified update rate.
    The failed and miss counters count by one and would need 2^32 updates.
    """
    bench = Bench(dut)
    await bench.start()
    onu, neighbour = 200, 201

    # close below the maximum, exactly
    await bench.record(onu, False, CORR_MAX, count=CORR_MAX + 1)
    await bench.record(neighbour, False, 1000, count=3)
    got = await bench.check(onu, FIELD_CORR, f"after {CORR_MAX + 1} records")
    await bench.record(onu, False, CORR_MAX - 1)
    got = await bench.check(onu, FIELD_CORR, "one below the maximum")
    bench.expect(got == CNT_MAX - 1, f"stimulus: ONU_CORR[{onu}] should be one below the maximum, reads {got:#x}")

    # past the maximum, then at it
    await bench.record(onu, False, 5)
    await bench.check(onu, FIELD_CORR, "after passing the maximum")
    await bench.record(onu, False, CORR_MAX, count=3)
    await bench.record(onu, True, CORR_MAX)
    await bench.miss(onu)
    for field in FIELD_NAMES:
        await bench.check(onu, field, "saturated")
    for field in FIELD_NAMES:
        await bench.check(neighbour, field, "next to a saturated counter")

    # a clear restarts it
    await bench.access(onu, FIELD_CORR, clear=True)
    await bench.check(onu, FIELD_CORR, "after the clear")
    await bench.record(onu, False, 9)
    await bench.check(onu, FIELD_CORR, "after an update of the cleared counter")
    bench.expect(bench.model.get(onu, FIELD_CORR) == 9, "model: the cleared counter should hold 9")
    bench.finish()
