"""Legal traffic aimed at single checkers of the slice."""

import random

import cocotb

import cover_points
from llc_env import LlcEnv
from traffic import write_stream


async def adjacent_stream(dut, name, seed, requests, read_share):
    env = await LlcEnv.create(dut, seed=seed)
    rng = random.Random(env.rng.random())
    env.set_memory_latency(read=(1, 5), write=(1, 5))
    lines = await write_stream(env, rng, name, [825, 826], requests, read_share=read_share)
    env.set_memory_latency()
    env.result(f"{name}_compactions", await env.reg_read("CNT_COMPACTIONS"), "compactions")
    await env.read_back(lines)
    await env.drain()
    env.check()
    cover_points.export()


@cocotb.test()
async def test_fg_held_adjacent_sets(dut):
    await adjacent_stream(dut, "fg_held", 30, 1800, read_share=0.3)


@cocotb.test()
async def test_fg_held_adjacent_write_stream(dut):
    await adjacent_stream(dut, "fg_held_writes", 53, 4200, read_share=0.0)
