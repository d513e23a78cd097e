"""Localparams of the RTL include file that the testbenches read, and the codeword descriptor layout."""

import re
from pathlib import Path

DEFS = Path(__file__).resolve().parents[2] / "rtl" / "include" / "nh_defs.vh"


def localparams(path=DEFS):
    """Every localparam of the include file whose value is a plain decimal number."""
    text = Path(path).read_text()
    return {name: int(value) for name, value in
            re.findall(r"^\s*localparam\s+(\w+)\s*=\s*(\d+)\s*;", text, re.MULTILINE)}


def descriptor_fields(params):
    """(lsb, width) of every codeword descriptor field by lower-case name.

    Each field runs up to the next one's LSB, and the last one up to CWD_W.
    """
    lsbs = sorted((value, name[len("CWD_"):-len("_LSB")].lower()) for name, value in params.items()
                  if name.startswith("CWD_") and name.endswith("_LSB"))
    if not lsbs or "CWD_W" not in params:
        raise RuntimeError(f"no codeword descriptor layout in {DEFS.name}")
    ends = [lsb for lsb, _ in lsbs[1:]] + [params["CWD_W"]]
    fields = {name: (lsb, end - lsb) for (lsb, name), end in zip(lsbs, ends)}
    if lsbs[0][0] != 0 or any(width <= 0 for _, width in fields.values()):
        raise RuntimeError(f"codeword descriptor fields of {DEFS.name} overlap or leave a gap: {fields}")
    return fields


PARAMS = localparams()
CWD_FIELDS = descriptor_fields(PARAMS)


def cwd_field(word, name):
    lsb, width = CWD_FIELDS[name]
    return (word >> lsb) & ((1 << width) - 1)
