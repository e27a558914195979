"""Capacity under the generated page mix, with compression on and off."""

import random

import cocotb

import cover_points
from coo_model.compression import compress
from coo_model.registers import ALLOC_EN, COMP_EN, COMPACT_EN
from llc_env import LlcEnv
from traffic import small_integer_line

PAGE_BYTES = 4096
LINES_PER_PAGE = 64
RAW_LINES = 16384
CAPACITY_RATIO = 1.7
WORKLOAD_BYTES = 9 << 18  # 2.25 MiB, nine super-blocks for each set's eight tags
PAGE_BASE = 0x40 << 18
IN_FLIGHT = 48


def zero_page(rng):
    return [bytes(64)] * LINES_PER_PAGE


def small_integer_page(rng):
    return [small_integer_line(rng) for _ in range(LINES_PER_PAGE)]


def pointer_page(rng):
    base = rng.randrange(1 << 47) // PAGE_BYTES * PAGE_BYTES
    return [b"".join((base + 8 * rng.randint(0, 15)).to_bytes(8, "little") for _ in range(8))
            for _ in range(LINES_PER_PAGE)]


def page_mix(rng, pages):
    """Pages of the three kinds in equal shares, in random order."""
    kinds = [zero_page, small_integer_page, pointer_page] * (pages // 3)
    rng.shuffle(kinds)
    return [kind(rng) for kind in kinds]


async def fill_with(env, contents):
    """Write every line of the pages with full-line writes, then wait until the slice is idle."""
    issued = 0
    for page, lines in enumerate(contents):
        for index, data in enumerate(lines):
            while len(env.upstream.pending) >= IN_FLIGHT:
                await env.cycles(1)
            env.write_line(PAGE_BASE + page * PAGE_BYTES + index * 64, data, identifier=issued % 16)
            issued += 1
    await env.drain(limit=200000)
    await env.cycles(200)
    return issued


@cocotb.test()
async def test_capacity_mix(dut):
    env = await LlcEnv.create(dut, watchdog=8000)
    rng = random.Random(env.rng.random())
    # Pages spread over every set, since 64 consecutive pages cover the 1,024 sets once.
    # The size keeps both runs within a few minutes, because each full-line write takes two W beats.
    contents = page_mix(rng, WORKLOAD_BYTES // PAGE_BYTES)
    sizes = [compress(data)[0] for page in contents for data in page]
    env.log.info("workload of %d lines, %.2f segments per line on average", len(sizes), sum(sizes) / len(sizes))

    counts = {}
    for name, ctrl in (("compressed", ALLOC_EN | COMP_EN | COMPACT_EN), ("raw", ALLOC_EN | COMPACT_EN)):
        await env.reset()
        await env.set_ctrl(ctrl)
        start = env.cycle
        written = await fill_with(env, contents)
        counts[name] = await env.reg_read("CNT_LINES")
        segments = await env.reg_read("CNT_SEGS")
        env.log.info("%s: %d lines written in %d cycles, %d lines and %d segments stored", name, written,
                     env.cycle - start, counts[name], segments)
        env.result(f"capacity_lines_{name}", counts[name], "lines")

    ratio = counts["compressed"] / RAW_LINES
    env.result("capacity_ratio", f"{ratio:.3f}", "x")
    if counts["raw"]:
        env.result("capacity_ratio_to_raw_run", f"{counts['compressed'] / counts['raw']:.3f}", "x")
    if counts["compressed"] < CAPACITY_RATIO * RAW_LINES:
        env.error(f"{counts['compressed']} lines stored with compression, expected at least"
                  f" {CAPACITY_RATIO * RAW_LINES:.0f}")

    # A sample of the lines still reads back correctly.
    sample = [PAGE_BASE + rng.randrange(len(contents)) * PAGE_BYTES + 64 * rng.randrange(LINES_PER_PAGE)
              for _ in range(64)]
    await env.read_back(sample)
    env.check()
    cover_points.export()
