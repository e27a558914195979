"""Directed tests of the line buffers: MSHR fill data, W buffer lines and write-back lines."""

import random

import cocotb

import cover_points
from coo_model.axi import WRAP
from coo_model.registers import ALLOC_EN, COMP_EN, COMPACT_EN
from llc_env import LlcEnv
from traffic import FULL_STROBES, address, mixed_line, random_line, random_read_shape, random_write_beats


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


def partial_write(env, rng, line, identifier, delay=0):
    shape = random_read_shape(rng, line)
    addr, length, size, burst = shape
    return env.write(addr, random_write_beats(rng, shape), identifier, length=length, size=size, burst=burst,
                     delay=delay)


# MSHR FILL BUFFER
@cocotb.test()
async def test_buffers_fill_and_write_data(dut):
    env, rng = await start(dut)
    held = [address(0x500 + index, 40 + index) for index in range(32)]
    streamed = [address(0x540 + index, 80 + index) for index in range(24)]
    for line in held + streamed:
        env.preload(line, mixed_line(rng))

    # Every MSHR waits on held fill data, with partial-write misses and two-target reads.
    env.hold_downstream(["r"])
    requests = []
    for index, line in enumerate(held):
        if index % 3:
            requests.append(partial_write(env, rng, line, index % 8))
        else:
            requests.append(env.read(line, identifier=8 + index % 8))
            requests.append(env.read(line + 32, identifier=16 + index % 8, length=0))
    await env.cycles(200)

    # Fill beats then stream while new misses allocate, and R pauses upstream hold the answers.
    env.hold_downstream(["r"], held=False)
    env.set_downstream_pauses(0.3, 3, ["r"])
    env.set_upstream_pauses(0.6, 6, ["r"])
    for index, line in enumerate(streamed):
        requests.append(partial_write(env, rng, line, index % 8, delay=index))
        requests.append(env.read(line, identifier=24 + index % 8, delay=index + 1))
    await env.wait(requests)
    env.set_downstream_pauses(0.0)
    env.set_upstream_pauses(0.0)
    await env.read_back(held + streamed)
    await finish(env)


# W BUFFER
@cocotb.test()
async def test_buffers_write_mix(dut):
    env, rng = await start(dut)
    cached = [address(0x600 + index // 4, 120 + index // 4, index % 4) for index in range(16)]
    absent = [address(0x640 + index, 140 + index) for index in range(16)]
    for line in cached + absent:
        env.preload(line, mixed_line(rng))
    await env.read_back(cached)

    # Full-line writes in both beat orders and partial writes, back to back on random IDs.
    env.set_upstream_pauses(0.2, 2)
    writes = []
    for _ in range(160):
        line = rng.choice(cached + absent)
        kind = rng.randrange(3)
        if kind == 0:
            writes.append(env.write_line(line, mixed_line(rng), identifier=rng.randrange(16)))
        elif kind == 1:
            data = mixed_line(rng)
            beats = [(int.from_bytes(data[32:], "little"), FULL_STROBES),
                     (int.from_bytes(data[:32], "little"), FULL_STROBES)]
            writes.append(env.write(line + 32, beats, identifier=rng.randrange(16), burst=WRAP))
        else:
            writes.append(partial_write(env, rng, line, rng.randrange(16)))
    await env.wait(writes)
    env.set_upstream_pauses(0.0)
    await env.read_back(cached + absent)
    await finish(env)


# WRITE-BACK BUFFER
@cocotb.test()
async def test_buffers_writebacks_held_b(dut):
    env, rng = await start(dut)
    lines = [address(0x700 + index // 4, 200, index % 4) for index in range(48)]
    first = [env.write_line(line, random_line(rng), identifier=index % 8) for index, line in enumerate(lines[:16])]
    await env.wait(first)

    # Evictions of dirty lines fill the write-back buffer while B is held and AW and W stall.
    env.hold_downstream(["b"])
    env.set_downstream_pauses(0.5, 4, ["aw", "w"])
    more = [env.write_line(line, random_line(rng), identifier=index % 8) for index, line in enumerate(lines[16:])]
    await env.cycles(600)
    env.hold_downstream(["b"], held=False)
    env.set_downstream_pauses(0.4, 4, ["aw", "w", "b"])
    await env.wait(more)
    env.set_downstream_pauses(0.0)
    env.result("buffers_writebacks_open_max", env.downstream.max_writebacks, "write-backs")
    await env.read_back(lines)
    await finish(env)


# NO-ALLOCATE READ STREAM
@cocotb.test()
async def test_buffers_no_allocate_read_stream(dut):
    env, rng = await start(dut)
    await env.set_ctrl(COMP_EN | COMPACT_EN)
    line = address(0x7A0, 300)
    other = address(0x7A1, 301)
    env.preload(line, random_line(rng))
    env.preload(other, random_line(rng))

    # 48 reads offered one per cycle while the fill is held, and a write to the line behind them.
    env.hold_downstream(["r"])
    reads = [env.read(line + 32 * (index % 2), identifier=index % 16, length=1 - index % 2, delay=index)
             for index in range(48)]
    await env.cycles(30)
    env.hold_downstream(["r"], held=False)
    write = env.write_line(line, random_line(rng), identifier=5, delay=20)
    await env.wait(reads + [write])
    fills = env.downstream.fill_count.get(line, 0)
    env.result("buffers_no_allocate_fills", fills, "fills")
    if fills != 1:
        env.error(f"48 reads of {line:#x} arriving every cycle made {fills} fills, expected one")
    await env.read_back([line, other])
    await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)
    await env.read_back([line, other])
    await finish(env)
