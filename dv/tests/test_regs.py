"""Register, counter and interrupt tests of nh_top."""

import os
import re
import zlib
from pathlib import Path

import cocotb

from tb import regmap as rm
from tb.env import Env

SEED = int(os.environ.get("NH_SEED", "1"))
ZMAX = int(os.environ.get("NH_ZMAX", "64"))
ROOT = Path(__file__).resolve().parents[2]

ONU_WINDOW = (0x1000, 0x1FFF)


def test_seed(name):
    return SEED * 100003 + zlib.crc32(name.encode()) % 100000


class Checks:
    """Failures collected through a test and reported with the environment's own at the end."""

    def __init__(self, env):
        self.env = env
        self.failures = []

    def expect(self, cond, text):
        if not cond:
            self.failures.append(f"cycle {self.env.engine.cycle}: {text}")
        return bool(cond)

    async def finish(self):
        env = self.env
        errors = [e for e in env.check() if not onu_write_wait(e)] + self.failures
        for text in errors[:60]:
            env.log.error(text)
        if len(errors) > 60:
            env.log.error(f"... {len(errors) - 60} more")
        assert not errors, f"{len(errors)} check failures, first: {errors[0]}"


WAIT_TEXT = re.compile(r"APB write to (0x[0-9a-f]+) took \d+ wait states, expected none")


def onu_write_wait(text):
    # The APB agent expects writes outside the code table window to complete
    # without wait states, but the specification lets per-ONU counter writes
    # wait for an update in progress and for the clear after reset, so we drop
    # exactly those complaints.
    found = WAIT_TEXT.search(text)
    return bool(found) and ONU_WINDOW[0] <= int(found.group(1), 16) <= ONU_WINDOW[1]


# Register map of the specification
#
# We read the register table from the interface specification itself and
# take the field layout below from the same table's descriptions. The
# testbench register map holds addresses and a few encoders but no field
# layout for most registers.

SPEC_FIELDS = {
    "CONFIG": {"ZLOG": (3, 0), "ENTRIES": (15, 8)},
    "STATUS": {"SYNCED": (0, 0), "LOAD_ARMED": (1, 1), "LEVEL": (11, 8), "ENTRIES": (23, 16)},
    "FRAME_NEXT": {"": (3, 0)},
    "FRAME_NOW": {"FRAME": (3, 0), "WORD": (31, 16)},
    "IRQ": {"REJECT": (0, 0), "LATE": (1, 1), "COLLISION": (2, 2), "OVERFLOW": (3, 3),
            "MISS": (4, 4), "CT_REFUSED": (5, 5), "ALL": (5, 0)},
    "SC_FLOOR": {"": (5, 0)},
    "SC_CAP": {"": (5, 0)},
    "SC_POOL_CREDIT": {"": (11, 0)},
    "SC_POOL_MAX": {"": (15, 0)},
    "SC_SOFT_MARK": {"": (3, 0)},
    "SC_HIGH_MARK": {"": (3, 0)},
    "SC_QUANTUM": {"": (5, 0)},
    "SC_POOL_LEVEL": {"": (15, 0)},
    "PRF_SEARCH": {"LEN": (6, 0), "MAXERR": (14, 8), "WINDOW": (23, 16)},
    "PRF_CUT": {"PUNCTURE": (13, 0), "SHORTEN": (29, 16)},
    "PRF_MODE": {"CODE_SLOT": (0, 0), "ENABLE": (31, 31)},
    "CT_CMD": {"OP": (1, 0), "SLOT": (4, 4), "ROW": (11, 8)},
    "CT_STATUS": {"VALID": (1, 0), "OPEN": (3, 2), "USES0": (15, 8), "USES1": (23, 16)},
    "CT_GEOM": {"MB": (3, 0), "NB": (14, 8), "ZLOG": (19, 16)},
    "CT_ROW": {"SHIFT": (7, 0), "ENABLE": (8, 8)},
}

# CT_CMD command codes of the specification: 1 open, 2 commit, 3 write row
SPEC_CT_OPS = {"OPEN": 1, "COMMIT": 2, "WRITE_ROW": 3}

# index ranges of the repeated registers
SPEC_COUNTS = {"PRF": 8, "CT": 2, "CT_COLUMNS": 64, "HIST": 64, "ONU": 256}
SPEC_INDEX = {"PRF_DELIM_LO": "PRF", "PRF_DELIM_HI": "PRF", "PRF_SEARCH": "PRF", "PRF_CUT": "PRF",
              "PRF_MODE": "PRF", "PRF_COMMIT": "PRF", "CT_GEOM": "CT", "CT_ROW": "CT_COLUMNS",
              "HIST": "HIST", "ONU_CORR": "ONU", "ONU_FAILED": "ONU", "ONU_MISS": "ONU"}


def mask_of(hi, lo):
    return ((1 << (hi - lo + 1)) - 1) << lo


def spec_registers():
    """(name, address function or value, access, reset text) of the specification's register table."""
    text = (ROOT / "doc" / "interface.rst").read_text()
    at = text.index("\nRegister map\n")
    lines = text[at:].splitlines()
    rows, row, cell = [], None, None
    started = False
    for line in lines[1:]:
        if line.startswith("   * - "):
            started = True
            if row is not None:
                rows.append(row)
            row = [line[7:].strip()]
        elif line.startswith("     - ") and row is not None:
            row.append(line[7:].strip())
        elif line.strip() == "-" and row is not None:
            row.append("")
        elif line.startswith("       ") and row is not None:
            row[-1] = (row[-1] + " " + line.strip()).strip()
        elif started and line and not line.startswith(" "):
            break
    if row is not None:
        rows.append(row)
    header, body = rows[0], rows[1:]
    if header[:4] != ["Address", "Name", "Access", "Reset"]:
        raise ValueError(f"register table header {header}")
    out = []
    for cells in body:
        if len(cells) < 4:
            raise ValueError(f"register table row {cells}")
        address, name, access, reset = cells[:4]
        name = name.strip("`")
        found = re.fullmatch(r"(0x[0-9A-Fa-f]+)(?: \+ (0x[0-9A-Fa-f]+|\d+) \* ([a-z]))?", address)
        if not found:
            raise ValueError(f"register address {address!r} of {name}")
        base = int(found.group(1), 16)
        if found.group(2):
            stride = int(found.group(2), 0)
            out.append((name, lambda i, b=base, s=stride: b + s * i, access, reset))
        else:
            out.append((name, base, access, reset))
    return out


def parse_header(path):
    """Object-like and function-like #defines of a C header, evaluated in Python."""
    namespace, kinds = {"__builtins__": {}}, {}
    for line in path.read_text().splitlines():
        found = re.match(r"\s*#define\s+(\w+)(\((\w+)\))?\s+(.*?)\s*(/\*.*)?$", line)
        if not found:
            if line.lstrip().startswith("#define") and not line.rstrip().endswith("_H"):
                raise ValueError(f"unparsed header line: {line}")
            continue
        name, _, arg, body = found.group(1), found.group(2), found.group(3), found.group(4)
        expr = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
        if re.search(r"[^\w\s()+*|&<>~-]", expr):
            raise ValueError(f"header expression not understood: {name} {body}")
        if arg:
            namespace[name] = eval(f"lambda {arg}: ({expr})", namespace)
            kinds[name] = "function"
        else:
            namespace[name] = eval(expr, namespace)
            kinds[name] = "value"
    del namespace["__builtins__"]
    return namespace, kinds


def header_mismatches(header, kinds, spec):
    """Differences between the header, the specification and the testbench register map."""
    failures = []
    used = set()

    def expect(cond, text):
        if not cond:
            failures.append(text)

    def macro(name):
        key = "NH_" + name
        if key not in header:
            return None
        used.add(key)
        return header[key]

    # registers: specification, header and testbench map
    regmap_used = set()
    addresses = {}
    for name, address, access, reset in spec:
        in_header = macro(name)
        if callable(address):
            count = SPEC_COUNTS[SPEC_INDEX[name]]
            function = getattr(rm, name.lower(), None)
            expect(kinds.get("NH_" + name) == "function", f"header lacks the indexed macro NH_{name}(n)")
            expect(function is not None, f"testbench register map lacks {name.lower()}()")
            if function is not None:
                regmap_used.add(name.lower())
            for i in range(count):
                want = address(i)
                if callable(in_header):
                    expect(in_header(i) == want, f"NH_{name}({i}) = {in_header(i):#x}, specification {want:#x}")
                if function is not None:
                    expect(function(i) == want, f"regmap {name.lower()}({i}) = {function(i):#x}, "
                                                f"specification {want:#x}")
                addresses[(name, i)] = want
        else:
            expect(kinds.get("NH_" + name) == "value", f"header lacks NH_{name}")
            expect(in_header == address, f"NH_{name} = {in_header}, specification {address:#x}")
            value = getattr(rm, name, None)
            expect(value == address, f"regmap {name} = {value}, specification {address:#x}")
            regmap_used.add(name)
            addresses[(name, None)] = address

    # fields of the specification against the header and the testbench encoders
    for register, fields in SPEC_FIELDS.items():
        for field, (hi, lo) in fields.items():
            mask = mask_of(hi, lo)
            stem = register + ("_" + field if field else "")

            # a field is a bare mask (NH_IRQ_LATE) or a mask with its shift
            if field and ("NH_" + stem) in header and ("NH_" + stem + "_MASK") not in header:
                got = macro(stem)
                expect(got == mask, f"NH_{stem} = {got:#x}, specification {mask:#010x}")
                continue
            got_mask = macro(stem + "_MASK")
            expect(got_mask == mask, f"NH_{stem}_MASK = {got_mask}, specification {mask:#010x}")
            if ("NH_" + stem + "_SHIFT") in header:
                expect(macro(stem + "_SHIFT") == lo, f"NH_{stem}_SHIFT, specification {lo}")
            elif field and hi != lo:
                expect(False, f"header lacks NH_{stem}_SHIFT")
    for op, value in SPEC_CT_OPS.items():
        expect(macro(f"CT_CMD_OP_{op}") == value, f"NH_CT_CMD_OP_{op}, specification {value}")
    expect(macro("ID_VALUE") == rm.ID_VALUE == 0x4E484643, "NH_ID_VALUE")
    for bit in ("REJECT", "LATE", "COLLISION", "OVERFLOW", "MISS", "CT_REFUSED"):
        expect(header.get("NH_IRQ_" + bit) == getattr(rm, "IRQ_" + bit), f"NH_IRQ_{bit} against regmap")
        regmap_used.add("IRQ_" + bit)
    expect(macro("PRF_COUNT") == rm.PROFILES == SPEC_COUNTS["PRF"], "NH_PRF_COUNT")
    expect(macro("ONU_COUNT") == rm.ONUS == SPEC_COUNTS["ONU"], "NH_ONU_COUNT")
    expect(macro("CT_SLOTS") == SPEC_COUNTS["CT"], "NH_CT_SLOTS")
    expect(macro("CT_COLUMNS") == SPEC_COUNTS["CT_COLUMNS"], "NH_CT_COLUMNS")
    expect(macro("HIST_BINS") == SPEC_COUNTS["HIST"], "NH_HIST_BINS")
    if callable(header.get("NH_PRF_BASE")):
        used.add("NH_PRF_BASE")
        expect(all(header["NH_PRF_BASE"](n) == rm.prf_delim_lo(n) for n in range(8)), "NH_PRF_BASE(n)")
    regmap_used |= {"ID_VALUE", "PROFILES", "ONUS"}

    # testbench encoders
    encoders = {
        "PRF_SEARCH_LEN_MASK": rm.search_word(-1, 0, 0),
        "PRF_SEARCH_MAXERR_MASK": rm.search_word(0, -1, 0),
        "PRF_SEARCH_WINDOW_MASK": rm.search_word(0, 0, -1),
        "PRF_CUT_PUNCTURE_MASK": rm.cut_word(-1, 0),
        "PRF_CUT_SHORTEN_MASK": rm.cut_word(0, -1),
        "PRF_MODE_CODE_SLOT": rm.mode_word(1, False),
        "PRF_MODE_ENABLE": rm.mode_word(0, True),
        "CT_CMD_SLOT_MASK": rm.ct_cmd(0, 1),
        "CT_CMD_ROW_MASK": rm.ct_cmd(0, 0, 0xF),
        "CT_CMD_OP_OPEN": rm.ct_cmd(rm.CT_OPEN, 0),
        "CT_CMD_OP_COMMIT": rm.ct_cmd(rm.CT_COMMIT, 0),
        "CT_CMD_OP_WRITE_ROW": rm.ct_cmd(rm.CT_WRITE_ROW, 0),
    }
    for name, value in encoders.items():
        expect(header.get("NH_" + name) == value, f"NH_{name} = {header.get('NH_' + name)}, "
                                                    f"testbench encoder gives {value:#x}")
    regmap_used |= {"search_word", "cut_word", "mode_word", "ct_cmd", "CT_OPEN", "CT_COMMIT", "CT_WRITE_ROW"}
    expect(rm.BURST_TABLE == 128, "regmap BURST_TABLE")
    regmap_used.add("BURST_TABLE")

    # reset values named in the header, against the specification's table
    spec_reset = {name: reset for name, _, _, reset in spec}
    for key in [k for k in header if k.endswith("_RESET")]:
        register = key[3:-len("_RESET")]
        used.add(key)
        text = spec_reset.get(register)
        expect(text is not None and re.fullmatch(r"\d+|0x[0-9A-Fa-f]+", text or "")
               and int(text, 0) == header[key], f"{key} = {header[key]}, specification reset {text!r}")

    # every symbol of the header and of the testbench map is accounted for
    unused = sorted(set(header) - used)
    expect(not unused, f"header macros outside the specification's register map: {unused}")
    testbench_only = {"CAUSE_", "CT_WINDOW", "pack_grant", "Record", "dataclass"}
    symbols = [s for s in vars(rm) if s.isidentifier() and not s.startswith("_")]
    extra = sorted(s for s in symbols if s not in regmap_used and not any(s.startswith(t) for t in testbench_only))
    expect(not extra, f"testbench register map symbols without a header or specification counterpart: {extra}")

    return failures


@cocotb.test()
async def test_header_map(dut):
    """The C register header against the specification, the testbench register map and the hardware."""
    header, kinds = parse_header(ROOT / "sw" / "nh_regs.h")
    spec = spec_registers()
    env = Env(dut, test_seed("test_header_map"))
    await env.start()
    fw = env.fw
    checks = Checks(env)
    expect = checks.expect
    checks.failures += header_mismatches(header, kinds, spec)

    # reset values through the header's addresses
    zlog = ZMAX.bit_length() - 1
    for name, address, access, reset in spec:
        for i in (range(SPEC_COUNTS[SPEC_INDEX[name]]) if callable(address) else (None,)):
            function = header.get("NH_" + name)
            if function is None:
                continue
            addr = function(i) if i is not None else function
            got = await fw.read(addr)
            label = f"{name}({i})" if i is not None else name
            if name == "FRAME_NOW":
                # the frame and word counters run from the first valid word after reset
                continue
            if name == "CONFIG":
                zfield = (got & header["NH_CONFIG_ZLOG_MASK"]) >> header["NH_CONFIG_ZLOG_SHIFT"]
                entries = (got & header["NH_CONFIG_ENTRIES_MASK"]) >> header["NH_CONFIG_ENTRIES_SHIFT"]
                expect(zfield == zlog and entries == rm.BURST_TABLE and got == zlog | (128 << 8),
                       f"CONFIG reads {got:#x}: log2 ZMAX {zfield}, entries {entries}")
            else:
                want = 0 if access == "WO" or not reset else int(reset, 0)
                expect(got == want, f"{label} at {addr:#06x} reads {got:#x} after reset, specification {want:#x}")

    # frame load armed, then synced, through the header's STATUS bits
    await env.sync(9, wait=False)
    status = await fw.read(header["NH_STATUS"])
    expect(status & header["NH_STATUS_LOAD_ARMED"] and not status & header["NH_STATUS_SYNCED"],
           f"STATUS {status:#x} after the FRAME_NEXT write")
    await env.synced()
    status = await fw.read(header["NH_STATUS"])
    expect(status & header["NH_STATUS_SYNCED"] and not status & header["NH_STATUS_LOAD_ARMED"],
           f"STATUS {status:#x} after the frame load")
    now = await fw.read(header["NH_FRAME_NOW"])
    frame = (now & header["NH_FRAME_NOW_FRAME_MASK"]) >> header["NH_FRAME_NOW_FRAME_SHIFT"]
    expect(frame == 9, f"FRAME_NOW {now:#x}: header's frame field gives {frame}, expected 9")
    # read-write fields through the header's masks
    writable = {
        header["NH_IRQ_ENABLE"]: header["NH_IRQ_ALL"],
        header["NH_FRAME_NEXT"]: header["NH_FRAME_NEXT_MASK"],
        header["NH_PRF_DELIM_LO"](5): 0xFFFFFFFF,
        header["NH_PRF_DELIM_HI"](2): 0xFFFFFFFF,
        header["NH_PRF_SEARCH"](7): (header["NH_PRF_SEARCH_LEN_MASK"] | header["NH_PRF_SEARCH_MAXERR_MASK"]
                                     | header["NH_PRF_SEARCH_WINDOW_MASK"]),
        header["NH_PRF_CUT"](1): header["NH_PRF_CUT_PUNCTURE_MASK"] | header["NH_PRF_CUT_SHORTEN_MASK"],
        header["NH_PRF_MODE"](4): header["NH_PRF_MODE_CODE_SLOT"] | header["NH_PRF_MODE_ENABLE"],
        header["NH_CT_ROW"](40): header["NH_CT_ROW_SHIFT_MASK"] | header["NH_CT_ROW_ENABLE"],
    }
    for register in ("SC_FLOOR", "SC_CAP", "SC_POOL_CREDIT", "SC_POOL_MAX", "SC_SOFT_MARK", "SC_HIGH_MARK",
                     "SC_QUANTUM"):
        writable[header["NH_" + register]] = header[f"NH_{register}_MASK"]
    for addr, mask in writable.items():
        op = await fw.write(addr, 0xFFFFFFFF)
        if addr == header["NH_FRAME_NEXT"]:
            # the write arms a frame load, which the testbench must know about
            env.epoch.frame_loads.append((op.cycle, 0xF))
            env.frames.arm(op.cycle, 0xF)
        got = await fw.read(addr)
        expect(got == mask, f"{addr:#06x} reads {got:#x} after writing ones, header mask {mask:#x}")

    # CT_GEOM takes writes only while its slot is open
    await fw.write(header["NH_CT_CMD"], header["NH_CT_CMD_OP_OPEN"] << header["NH_CT_CMD_OP_SHIFT"]
                   | (1 << header["NH_CT_CMD_SLOT_SHIFT"]))
    ct_status = await fw.read(header["NH_CT_STATUS"])
    opened = (ct_status & header["NH_CT_STATUS_OPEN_MASK"]) >> header["NH_CT_STATUS_OPEN_SHIFT"]
    expect(opened == 0b10, f"CT_STATUS {ct_status:#x}: header's open field gives {opened:#b}, slot 1 opened")
    await fw.write(header["NH_CT_GEOM"](1), 0xFFFFFFFF)
    geom_mask = header["NH_CT_GEOM_MB_MASK"] | header["NH_CT_GEOM_NB_MASK"] | header["NH_CT_GEOM_ZLOG_MASK"]
    got = await fw.read(header["NH_CT_GEOM"](1))
    expect(got == geom_mask, f"CT_GEOM(1) reads {got:#x} after writing ones, header mask {geom_mask:#x}")

    await checks.finish()

