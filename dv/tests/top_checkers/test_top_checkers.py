"""Legal traffic aimed at single checkers of the slice."""

import random

import cocotb

import cover_points
from llc_env import LlcEnv
from traffic import write_stream


async def checked_stream(dut, name, seed, sets, requests, read_share=0.0, read=(1, 5), write=(1, 5), watchdog=4000):
    env = await LlcEnv.create(dut, seed=seed, watchdog=watchdog)
    rng = random.Random(env.rng.random())
    env.set_memory_latency(read=read, write=write)
    lines = await write_stream(env, rng, name, sets, requests, read_share=read_share)
    env.set_memory_latency()
    env.result(f"{name}_compactions", await env.reg_read("CNT_COMPACTIONS"), "compactions")
    await env.read_back(lines)
    await env.drain()
    env.check()
    cover_points.export()


@cocotb.test()
async def test_fg_held_adjacent_sets(dut):
    await checked_stream(dut, "fg_held", 30, [825, 826], 1800, read_share=0.3)


@cocotb.test()
async def test_fg_held_adjacent_write_stream(dut):
    await checked_stream(dut, "fg_held_writes", 53, [825, 826], 4200)


@cocotb.test()
async def test_retry_outside_turn_slow_writeback(dut):
    # Slow B responses keep the eviction pool short, so the engine stays busy for long stretches while
    # fills return and the MSHR file's INSTALLs queue up behind it.
    await checked_stream(dut, "retry_outside_turn", 2, [825, 862], 8000, read=(1, 80), write=(1, 300),
                         watchdog=12000)
