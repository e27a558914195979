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
PAGES_PER_ROUND = 64  # one super-block in each of the 1,024 sets
RAW_ROUNDS = 5  # super-blocks of each set in the run without compression, 20 lines for its 16 raw slots
IN_FLIGHT = 48
READ_IDS = 32
SETTLE_CYCLES = 50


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


def preload_pages(env, contents):
    """Write the pages into memory and the model only, so the slice holds none of them."""
    for page, lines in enumerate(contents):
        for index, data in enumerate(lines):
            env.preload(PAGE_BASE + page * PAGE_BYTES + index * 64, data)


async def fill_with(env, contents):
    """Read every line of the pages once, so each is filled from memory, then wait until the slice is idle.

    Reads leave clean victims, so no line is written back, and a miss needs only the fill's two beats.
    """
    issued = 0
    for page, lines in enumerate(contents):
        for index in range(len(lines)):
            while len(env.upstream.pending) >= IN_FLIGHT:
                await env.cycles(1)
            env.read(PAGE_BASE + page * PAGE_BYTES + index * 64, identifier=issued % READ_IDS)
            issued += 1
    await env.drain(limit=200000)
    await env.cycles(SETTLE_CYCLES)
    return issued


@cocotb.test()
async def test_capacity_mix(dut):
    env = await LlcEnv.create(dut, watchdog=8000)
    rng = random.Random(env.rng.random())
    contents = page_mix(rng, WORKLOAD_BYTES // PAGE_BYTES)
    sizes = [compress(data)[0] for page in contents for data in page]
    env.log.info("workload of %d lines, %.2f segments per line on average", len(sizes), sum(sizes) / len(sizes))
    preload_pages(env, contents)

    # Without compression every line needs the engine to evict for space once its set is full, so that run
    # reads only the first five super-blocks of each set, which still overfills every set.
    counts = {}
    runs = (("compressed", ALLOC_EN | COMP_EN | COMPACT_EN, contents),
            ("raw", ALLOC_EN | COMPACT_EN, contents[:RAW_ROUNDS * PAGES_PER_ROUND]))
    for name, ctrl, pages in runs:
        await env.reset()
        await env.set_ctrl(ctrl)
        start = env.cycle
        lines_read = await fill_with(env, pages)
        counts[name] = await env.reg_read("CNT_LINES")
        segments = await env.reg_read("CNT_SEGS")
        env.log.info("%s: %d lines read in %d cycles, %d lines and %d segments stored", name, lines_read,
                     env.cycle - start, counts[name], segments)
        env.result(f"capacity_lines_{name}", counts[name], "lines")
        fills = env.downstream.fill_count
        if len(fills) != lines_read or any(count != 1 for count in fills.values()):
            env.error(f"{name}: {sum(fills.values())} fills of {len(fills)} lines for {lines_read} reads of distinct lines")
        if env.downstream.writeback_count:
            env.error(f"{name}: {sum(env.downstream.writeback_count.values())} write-backs of lines that were only read")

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
