"""Bring-up shared by the top-level test modules."""

import os
import zlib

from . import regmap as rm
from .env import Env

SEED = int(os.environ.get("NH_SEED", "1"))


def named_seed(name):
    return SEED * 100003 + zlib.crc32(name.encode()) % 100000


async def bring_up(dut, name, codes_to_load=(), frame=3, check_id=True, **kwargs):
    env = Env(dut, named_seed(name), **kwargs)
    await env.start()
    if check_id:
        ident = await env.fw.read(rm.ID)
        assert ident == rm.ID_VALUE, f"ID reads {ident:#x}"
    await env.sync(frame, wait=False)
    for slot, code in codes_to_load:
        await env.fw.load_code(slot, code)
    await env.synced()
    return env


async def settle_grants(env):
    while env.mac.pending():
        await env.cycles(20)
    await env.cycles(60)
