"""Register map, grant and record layouts of the interface specification."""

from dataclasses import dataclass

ID_VALUE = 0x4E484643

# global registers
ID = 0x000
CONFIG = 0x004
STATUS = 0x010
FRAME_NEXT = 0x014
FRAME_NOW = 0x018
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
CNT_REJECT = 0x030
CNT_LATE = 0x034
CNT_COLLISION = 0x038
CNT_OVERFLOW = 0x03C
CNT_MISS = 0x040
CNT_CT_REFUSED = 0x044

# scheduler
SC_FLOOR = 0x080
SC_CAP = 0x084
SC_POOL_CREDIT = 0x088
SC_POOL_MAX = 0x08C
SC_SOFT_MARK = 0x090
SC_HIGH_MARK = 0x094
SC_QUANTUM = 0x098
SC_POOL_LEVEL = 0x09C

# code table
CT_CMD = 0x400
CT_STATUS = 0x404
CT_OPEN = 1
CT_COMMIT = 2
CT_WRITE_ROW = 3
CT_WINDOW = (0x400, 0x5FF)

# interrupt bits
IRQ_REJECT = 1 << 0
IRQ_LATE = 1 << 1
IRQ_COLLISION = 1 << 2
IRQ_OVERFLOW = 1 << 3
IRQ_MISS = 1 << 4
IRQ_CT_REFUSED = 1 << 5

# abort causes
CAUSE_NONE = 0
CAUSE_MISS = 1
CAUSE_COLLISION = 2
CAUSE_LATE = 3
CAUSE_OVERFLOW = 4
CAUSE_NAMES = {0: "none", 1: "miss", 2: "collision", 3: "late", 4: "overflow"}

PROFILES = 8
ONUS = 256
BURST_TABLE = 128


def prf_delim_lo(n):
    return 0x100 + 0x20 * n


def prf_delim_hi(n):
    return 0x104 + 0x20 * n


def prf_search(n):
    return 0x108 + 0x20 * n


def prf_cut(n):
    return 0x10C + 0x20 * n


def prf_mode(n):
    return 0x110 + 0x20 * n


def prf_commit(n):
    return 0x114 + 0x20 * n


def ct_geom(slot):
    return 0x410 + 4 * slot


def ct_row(column):
    return 0x500 + 4 * column


def hist(iters):
    return 0x800 + 4 * iters


def onu_corr(onu):
    return 0x1000 + 16 * onu


def onu_failed(onu):
    return 0x1004 + 16 * onu


def onu_miss(onu):
    return 0x1008 + 16 * onu


def ct_cmd(command, slot, row=0):
    return command | (slot << 4) | (row << 8)


def ct_uses(status, slot):
    """Uses of a code slot in a CT_STATUS value."""
    return (status >> (8 + 8 * slot)) & 0xFF


def search_word(length, max_err, window):
    return (length & 0x7F) | ((max_err & 0x7F) << 8) | ((window & 0xFF) << 16)


def cut_word(puncture, shorten):
    return (puncture & 0x3FFF) | ((shorten & 0x3FFF) << 16)


def mode_word(code_slot, enable):
    return (code_slot & 1) | (int(bool(enable)) << 31)


# grant_tdata
def pack_grant(frame, start_word, words, onu, profile):
    return ((frame & 0xF)
            | ((start_word & 0xFFFF) << 4)
            | ((words & 0xFFFF) << 20)
            | ((onu & 0xFF) << 36)
            | ((profile & 0x7) << 44))


# status record, first beat of a packet
@dataclass
class Record:
    onu: int
    burst: int
    index: int
    iters: int
    corrected: bool
    failed: bool
    aborted: bool
    cause: int
    last: bool
    code_slot: int
    info_bits: int
    corr_bits: int
    reserved: int
    payload: object = None
    cycle: int = 0

    @classmethod
    def unpack(cls, word):
        reserved = ((word >> 54) & 0x3) | ((word >> 88) << 2)
        return cls(
            onu=word & 0xFF,
            burst=(word >> 8) & 0xFFFF,
            index=(word >> 24) & 0xFFFF,
            iters=(word >> 40) & 0x3F,
            corrected=bool((word >> 46) & 1),
            failed=bool((word >> 47) & 1),
            aborted=bool((word >> 48) & 1),
            cause=(word >> 49) & 0x7,
            last=bool((word >> 52) & 1),
            code_slot=(word >> 53) & 1,
            info_bits=(word >> 56) & 0xFFFF,
            corr_bits=(word >> 72) & 0xFFFF,
            reserved=reserved,
        )

    def brief(self):
        flags = "".join(name for name, on in (("C", self.corrected), ("F", self.failed),
                                               ("A", self.aborted), ("L", self.last)) if on)
        return (f"onu {self.onu} burst {self.burst} cw {self.index} iters {self.iters} "
                f"[{flags}] cause {CAUSE_NAMES.get(self.cause, self.cause)} "
                f"info {self.info_bits} corr {self.corr_bits}")
