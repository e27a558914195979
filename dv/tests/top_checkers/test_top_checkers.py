"""Legal traffic aimed at single checkers of the slice."""

import random

import cocotb

import cover_points
from llc_env import LlcEnv
from traffic import write_stream


@cocotb.test()
async def test_fg_held_adjacent_sets(dut):
    env = await LlcEnv.create(dut, seed=30)
    rng = random.Random(env.rng.random())
    env.set_memory_latency(read=(1, 5), write=(1, 5))
    lines = await write_stream(env, rng, "fg_held", [825, 826], 1800, read_share=0.3)
    env.set_memory_latency()
    env.result("fg_held_compactions", await env.reg_read("CNT_COMPACTIONS"), "compactions")
    await env.read_back(lines)
    await env.drain()
    env.check()
    cover_points.export()
