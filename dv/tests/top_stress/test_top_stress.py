"""Stress tests: full MSHRs and write-back buffer, stalled memory, eviction races, long random runs."""

import random

import cocotb
from cocotb.triggers import Event

import cover_points
from coo_model.axi import INCR, WRAP
from llc_env import LlcEnv
from traffic import address, issue_random, mixed_line, random_line, sblock_lines, write_stream


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


async def dirty_sblocks(env, rng, sets, tags):
    """Write every line of the super-blocks so that the sets are full of dirty lines."""
    lines = [line for set_index in sets for tag in tags for line in sblock_lines(tag, set_index)]
    writes = [env.write_line(line, random_line(rng), identifier=index % 8) for index, line in enumerate(lines)]
    await env.wait(writes)
    return lines


def report_downstream(env, name):
    env.result(f"{name}_fills_outstanding_max", env.downstream.max_fills, "fills")
    env.result(f"{name}_writebacks_outstanding_max", env.downstream.max_writebacks, "write-backs")


@cocotb.test()
async def test_r1_dirty_superblocks_wb_stalled(dut):
    env, rng = await start(dut, watchdog=6000)
    sets = [600, 601, 602, 603]
    dirty = await dirty_sblocks(env, rng, sets, tags=range(0x10, 0x14))

    env.hold_downstream(["aw", "w", "b"])
    misses = []
    for index in range(32):
        line = address(0x20 + index, sets[index % 4], index % 4)
        env.preload(line, random_line(rng))
        misses.append(env.read(line, identifier=index % 16))
    await env.cycles(2000)
    env.log.info("%d of 32 misses answered with the write channel stalled", sum(t.done for t in misses))
    report_downstream(env, "r1_stalled")
    env.hold_downstream(["aw", "w", "b"], held=False)
    await env.wait(misses)
    await env.read_back(dirty + [t.request.addr for t in misses])
    report_downstream(env, "r1")
    await finish(env)


@cocotb.test()
async def test_r2_misses_to_growing_set(dut):
    env, rng = await start(dut)
    set_index = 700
    touched = []
    for count in range(1, 41):
        # Each round adds a super-block to the same set and revisits the older ones.
        tag = 0x100 + count
        for line in sblock_lines(tag, set_index):
            env.preload(line, mixed_line(rng))
        touched += sblock_lines(tag, set_index)
        requests = []
        for _ in range(6):
            requests.append(issue_random(env, rng, touched, list(range(4)), write_share=0.5, full_share=0.5))
        requests.append(env.read(touched[-4 + count % 4], identifier=count % 4))
        await env.wait(requests)
    await env.read_back(touched)
    await finish(env)


@cocotb.test()
async def test_random_watchdog(dut):
    env, _ = await start(dut, watchdog=3000)
    for seed in (1, 2, 3):
        # Every seed starts from a reset, so the memory behind the slice is the truth again.
        await env.reset()
        rng = random.Random(seed)
        lines = [address(rng.randrange(1 << 10), rng.choice((800, 801, 802, rng.randrange(1024))), rng.randrange(4))
                 for _ in range(160)]
        for line in lines:
            env.preload(line, mixed_line(rng))
        env.set_upstream_pauses(0.25, 5)
        env.set_downstream_pauses(0.25, 10)
        issued = []
        for _ in range(2500):
            while len(env.upstream.pending) >= 56:
                await env.cycles(1)
            issued.append(issue_random(env, rng, lines, list(range(rng.choice((1, 4, 16)))), write_share=0.45))
        await env.wait(issued)
        env.set_upstream_pauses(0.0)
        env.set_downstream_pauses(0.0)
        await env.read_back(lines)
        env.result(f"random_seed{seed}_requests", len(issued), "requests")
        report_downstream(env, f"random_seed{seed}")
        await env.drain()
        env.check()
    cover_points.export()


@cocotb.test()
async def test_mshr_wb_full_backpressure(dut):
    env, rng = await start(dut, watchdog=8000)
    sets = list(range(900, 916))
    dirty = await dirty_sblocks(env, rng, sets, tags=range(0x30, 0x34))

    env.set_upstream_pauses(0.5, 8, channels=("r", "b"))
    # Held R and B keep fills and write-backs open on the bus, so both limits can be reached.
    env.hold_downstream(["r", "b"])
    requests = []
    for index in range(64):
        line = address(0x40 + index // 16, sets[index % 16], rng.randrange(4))
        env.preload(line, random_line(rng))
        if index % 3:
            requests.append(env.read(line, identifier=index % 32, burst=rng.choice((INCR, WRAP))))
        else:
            requests.append(env.write_partial(line + 32, rng.getrandbits(256), identifier=index % 32))
    await env.cycles(1500)
    # Fills may now install and evict dirty victims, whose write-backs wait for B.
    env.hold_downstream(["r"], held=False)
    await env.cycles(1500)
    report_downstream(env, "mshr_wb_held")
    env.set_downstream_pauses(0.4, 8, channels=("r", "aw", "w", "b"))
    await env.wait(requests)
    env.set_upstream_pauses(0.0)
    env.set_downstream_pauses(0.0)
    await env.read_back(dirty + [t.request.line for t in requests])
    report_downstream(env, "mshr_wb")
    await finish(env)


@cocotb.test()
async def test_evict_dirty_sblock_sibling_hit(dut):
    env, rng = await start(dut)
    touched = []
    for gap in range(-4, 5):
        set_index = 950 + gap
        victim, *others = [0x200 + 8 * (gap + 4) + index for index in range(4)]
        lines = await dirty_sblocks(env, rng, [set_index], [victim])
        # The victim was inserted first and the others were hit since, so it has the oldest RRIP value.
        lines += await dirty_sblocks(env, rng, [set_index], others)
        await env.read_back([line for tag in others for line in sblock_lines(tag, set_index)])
        touched += lines

        newcomer = address(0x300 + gap + 4, set_index, 0)
        env.preload(newcomer, random_line(rng))
        sibling = address(victim, set_index, 1 + (gap + 4) % 3)
        miss = env.read(newcomer, identifier=1, delay=max(0, -gap))
        hit = env.read(sibling, identifier=2, delay=max(0, gap))
        await env.wait([miss, hit])
        touched.append(newcomer)
        await env.read_back(touched)
    await finish(env)



# WRITE STREAMS
# Passing seeds of these streams kept single requests waiting up to 8,900 cycles behind the slow B
# responses, so the watchdog is set well above that.
STREAM_WATCHDOG = 12000


async def stall_fills(env, rng, stop):
    """Hold the downstream AR channel for 100 to 600 cycles at a time."""
    while not stop.is_set():
        await env.cycles(rng.randint(100, 600))
        env.hold_downstream(["ar"])
        await env.cycles(rng.randint(100, 600))
        env.hold_downstream(["ar"], held=False)


def clean_and_flush(sets):
    """Clean or flush one way of one of the sets every 100 to 500 cycles."""

    async def run(env, rng, stop):
        while not stop.is_set():
            await env.cycles(rng.randint(100, 500))
            await env.maint(rng.choice(sets), rng.randrange(8), rng.random() < 0.5, limit=STREAM_WATCHDOG)

    return run


async def run_stream(dut, name, seed, sets, requests, read_share=0.0, watchdog=STREAM_WATCHDOG, background=None):
    env, rng = await start(dut, watchdog=watchdog, seed=seed)
    env.set_memory_latency(read=(1, 80), write=(1, 300))
    stop = Event()
    if background is not None:
        task = cocotb.start_soon(background(env, random.Random(rng.random()), stop))
    lines = await write_stream(env, rng, name, sets, requests, read_share)
    if background is not None:
        stop.set()
        await task
    env.set_memory_latency()
    await env.read_back(lines)
    await finish(env)


@cocotb.test()
async def test_write_stream_slow_writeback(dut):
    await run_stream(dut, "write_stream", 1, [825, 862], 1200)


@cocotb.test()
async def test_write_stream_fill_stalls(dut):
    # Passing seeds of this stream kept single requests waiting up to 10,700 cycles.
    await run_stream(dut, "fill_stalls", 2, [825, 862], 1900, watchdog=16000, background=stall_fills)


@cocotb.test()
async def test_write_stream_clean_flush(dut):
    await run_stream(dut, "clean_flush", 1, [825, 862], 600, background=clean_and_flush([825, 862]))


@cocotb.test()
async def test_mixed_stream_three_sets(dut):
    await run_stream(dut, "mixed_three_sets", 4, [825, 862, 900], 900, read_share=0.3)
