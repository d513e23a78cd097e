"""Firmware model: register accesses, code table loads and profiles over APB."""

from nh_model import codes

from . import regmap as rm
from .tlm import Profile

# cycles from the decision of a CT_CMD command to the completion of its write
CT_CMD_LEAD = 2


def lift(base, z):
    if callable(base):
        return base(z)
    if z is None or z == base.z:
        return base
    return codes.from_base(base.name, base.base_matrix(), z, z_ref=base.z, middle_row=base.middle_row)


class Firmware:
    def __init__(self, env):
        self.env = env
        self.apb = env.apb
        self.ct_row = [0] * 64
        self.profiles = {}

    def reset_done(self):
        self.ct_row = [0] * 64
        self.profiles = {}

    async def access(self, addr, write, data=0, expect_err=False):
        op = self.apb.submit(addr, write, data, expect_err)
        await op.done.wait()
        return op

    async def read(self, addr, expect_err=False):
        op = await self.access(addr, False, 0, expect_err)
        return op.rdata

    async def write(self, addr, data, expect_err=False):
        return await self.access(addr, True, data, expect_err)

    # code table
    async def load_code(self, slot, base, z=None, expect_refusal=False, opened=False):
        """Open, fill and commit a code slot. With opened, the slot was opened already and is only filled."""
        code = lift(base, z)
        epoch = self.env.epoch
        if not opened:
            op = await self.write(rm.CT_CMD, rm.ct_cmd(rm.CT_OPEN, slot), expect_err=expect_refusal)
            if expect_refusal:
                return None
            epoch.code_log.append((op.cycle - CT_CMD_LEAD, slot, None))
        geom = code.m_b | (code.n_b << 8) | ((code.z.bit_length() - 1) << 16)
        await self.write(rm.ct_geom(slot), geom)
        for r in range(code.m_b):
            for c in range(64):
                value = 0
                if c < code.n_b and code.enable[r, c]:
                    value = int(code.shift[r, c]) | (1 << 8)
                if value != self.ct_row[c]:
                    await self.write(rm.ct_row(c), value)
                    self.ct_row[c] = value
            await self.write(rm.CT_CMD, rm.ct_cmd(rm.CT_WRITE_ROW, slot, r))
        op = await self.write(rm.CT_CMD, rm.ct_cmd(rm.CT_COMMIT, slot))
        epoch.code_log.append((op.cycle - CT_CMD_LEAD, slot, code))
        return code

    # profiles
    async def set_profile(self, number, delim, max_err=8, shorten=0, puncture=0, window=8,
                          code_slot=0, enable=True, length=None):
        length = delim.length if length is None else length
        await self.write(rm.prf_delim_lo(number), delim.value & 0xFFFFFFFF)
        await self.write(rm.prf_delim_hi(number), (delim.value >> 32) & 0xFFFFFFFF)
        await self.write(rm.prf_search(number), rm.search_word(length, max_err, window))
        await self.write(rm.prf_cut(number), rm.cut_word(puncture, shorten))
        await self.write(rm.prf_mode(number), rm.mode_word(code_slot, enable))
        op = await self.write(rm.prf_commit(number), 0)
        prof = Profile(delim.value & ((1 << 64) - 1), length & 0x7F, max_err & 0x7F, window & 0xFF,
                       puncture & 0x3FFF, shorten & 0x3FFF, code_slot & 1, bool(enable))
        self.profiles[number] = prof
        self.env.epoch.profile_log.append((op.cycle, number, prof))
        return prof

    # scheduler
    async def set_budget(self, floor=None, cap=None):
        if floor is not None:
            await self.write(rm.SC_FLOOR, floor)
            self.env.epoch.floor = floor
        if cap is not None:
            await self.write(rm.SC_CAP, cap)
            self.env.epoch.cap = cap

    async def set_scheduler(self, credit=None, pool_max=None, soft_mark=None, high_mark=None,
                            quantum=None):
        for addr, value in ((rm.SC_POOL_CREDIT, credit), (rm.SC_POOL_MAX, pool_max),
                            (rm.SC_SOFT_MARK, soft_mark), (rm.SC_HIGH_MARK, high_mark),
                            (rm.SC_QUANTUM, quantum)):
            if value is not None:
                await self.write(addr, value)

    # frame counter
    async def frame_next(self, frame):
        op = await self.write(rm.FRAME_NEXT, frame & 0xF)
        self.env.epoch.frame_loads.append((op.cycle, frame & 0xF))
        self.env.frames.arm(op.cycle, frame & 0xF)
        return op
