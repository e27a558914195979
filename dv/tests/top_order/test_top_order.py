"""Ordering and hazard tests: same-ID order, same-line hazards and fill merging."""

import random

import cocotb

import cover_points
from coo_model.axi import INCR, WRAP
from llc_env import LlcEnv
from traffic import address, issue_random, mixed_line, random_line, random_write_beats


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


async def random_phase(env, rng, lines, identifiers, count, in_flight=48):
    issued = []
    for _ in range(count):
        while len(env.upstream.pending) >= in_flight:
            await env.cycles(1)
        issued.append(issue_random(env, rng, lines, identifiers, write_share=0.5, full_share=0.3))
        if rng.random() < 0.3:
            await env.cycles(1)
    await env.wait(issued)


@cocotb.test()
async def test_same_id_order_random(dut):
    env, rng = await start(dut)
    # Lines in a few sets, so requests meet on lines and on sets.
    lines = [address(tag, set_index, line) for tag in range(1, 7) for set_index in (5, 6) for line in range(4)]
    for line in lines:
        env.preload(line, mixed_line(rng))
    env.set_upstream_pauses(0.3, 4)
    env.set_downstream_pauses(0.2, 6)

    await random_phase(env, rng, lines, [0x11], 600)
    await random_phase(env, rng, lines, [0x00, 0x42, 0xFF], 900)
    env.set_upstream_pauses(0.0)
    await random_phase(env, rng, lines[:8], [0x11], 400)
    await env.read_back(lines)
    await finish(env)


@cocotb.test()
async def test_r6_write_after_fill_before_install(dut):
    env, rng = await start(dut)
    for delay in range(8):
        for partial in (False, True):
            line = address(0x60 + delay, 100 + 2 * delay + partial)
            env.preload(line, random_line(rng))
            read = env.read(line, identifier=1)
            while line not in env.downstream.fill_done:
                await env.cycles(1)
            if partial:
                write = env.write_partial(line + 40, rng.getrandbits(256), identifier=2, size=3, delay=delay)
            else:
                write = env.write_line(line, random_line(rng), identifier=2, delay=delay)
            follow = env.read(line, identifier=3, delay=delay)
            await env.wait([read, write, follow])
            await env.read_back([line], identifier=4)
            if env.downstream.fill_count[line] != 1:
                env.error(f"line {line:#x} filled {env.downstream.fill_count[line]} times")
    await finish(env)


@cocotb.test()
async def test_r7_back_to_back_miss(dut):
    env, rng = await start(dut)
    cases = [
        ((1, INCR, 0), (1, INCR, 0)),
        ((1, INCR, 0), (2, INCR, 0)),
        ((1, WRAP, 32), (5, INCR, 0)),
        ((1, INCR, 0), (1, WRAP, 32)),
    ]
    for index, (first, second) in enumerate(cases):
        for gap in (0, 1, 2):
            line = address(0x70 + index, 200 + 4 * index + gap)
            env.preload(line, random_line(rng))
            reads = [env.read(line + first[2], identifier=first[0], burst=first[1], delay=2),
                     env.read(line + second[2], identifier=second[0], burst=second[1], delay=2 + gap)]
            await env.wait(reads)
            apart = reads[1].handshake_cycle - reads[0].handshake_cycle
            if env.downstream.fill_count.get(line) != 1:
                env.error(f"reads accepted {apart} cycles apart to absent line {line:#x} caused"
                          f" {env.downstream.fill_count.get(line, 0)} fills")
    await finish(env)


@cocotb.test()
async def test_rslot_starvation(dut):
    env, rng = await start(dut, watchdog=3000)
    hot = [address(0x80, set_index) for set_index in range(300, 316)]
    for line in hot:
        env.preload(line, random_line(rng))
    await env.read_back(hot)

    env.set_upstream_pauses(0.6, 4, channels=("r",))
    env.set_downstream_pauses(0.2, 4)
    cold_tag = 0x90
    requests = []
    for index in range(400):
        if rng.random() < 0.3:
            line = address(cold_tag + index, rng.choice(range(300, 316)), rng.randrange(4))
            env.preload(line, random_line(rng))
        else:
            line = rng.choice(hot)
        requests.append(env.read(line, identifier=rng.randrange(8), burst=rng.choice((INCR, WRAP))))
        while len(env.upstream.pending) >= 24:
            await env.cycles(1)
    await env.wait(requests)
    misses = [t for t in requests if t.latency > 12]
    env.result("starved_read_latency_max", max(t.done_cycle - t.start_cycle for t in requests), "cycles")
    env.log.info("%d of %d reads took longer than a hit", len(misses), len(requests))
    env.set_upstream_pauses(0.0)
    env.set_downstream_pauses(0.0)
    await finish(env)


@cocotb.test()
async def test_hit_under_miss(dut):
    env, rng = await start(dut)
    hit_line = address(0xA0, 400)
    miss_line = address(0xA1, 401)
    env.preload(hit_line, random_line(rng))
    env.preload(miss_line, random_line(rng))
    await env.read_back([hit_line])

    env.hold_downstream(["ar"])
    miss = env.read(miss_line, identifier=1)
    other_id_hits = [env.read(hit_line, identifier=2, delay=2 + index) for index in range(4)]
    same_id_hit = env.read(hit_line, identifier=1, delay=2)
    await env.cycles(300)
    for hit in other_id_hits:
        if not hit.done:
            env.error("a hit with another ID waited behind an older miss")
    if same_id_hit.done:
        env.error("a hit overtook an older miss with the same ID")
    env.hold_downstream(["ar"], held=False)
    await env.wait([miss, same_id_hit, *other_id_hits])
    await finish(env)


@cocotb.test()
async def test_write_to_filling_line(dut):
    env, rng = await start(dut)
    lines = [address(0xB0, 500 + index) for index in range(6)]
    for line in lines:
        env.preload(line, random_line(rng))

    # Reads miss and wait for their fills while writes to the same lines queue behind them.
    env.hold_downstream(["r"])
    requests = [env.read(line, identifier=index) for index, line in enumerate(lines)]
    for index, line in enumerate(lines):
        shape = (line + 16 * (index % 4), 0, 4, INCR)
        requests.append(env.write(shape[0], random_write_beats(rng, shape), identifier=8 + index, length=0, size=4))
        requests.append(env.read(line, identifier=index, delay=3))
    await env.cycles(200)
    env.hold_downstream(["r"], held=False)
    await env.wait(requests)
    await env.read_back(lines)
    for line in lines:
        if env.downstream.fill_count.get(line) != 1:
            env.error(f"line {line:#x} filled {env.downstream.fill_count.get(line, 0)} times")
    await finish(env)


@cocotb.test()
async def test_hit_behind_written_line_under_miss(dut):
    env, rng = await start(dut)
    cases = [(full, delay) for full in (True, False) for delay in (0, 24)]
    worst = 0
    for index, (full, delay) in enumerate(cases):
        hit_line = address(0xC0 + index, 420 + 2 * index)
        miss_line = address(0xC8 + index, 421 + 2 * index)
        env.preload(hit_line, random_line(rng))
        env.preload(miss_line, random_line(rng))
        await env.read_back([hit_line])

        # Same-ID writes, the first waiting for its fill
        held = ["ar"] if index % 2 else ["r"]
        env.hold_downstream(held)
        miss_write = env.write_partial(miss_line + 8, rng.getrandbits(256), identifier=0x11, size=3)
        if full:
            hit_write = env.write_line(hit_line, random_line(rng), identifier=0x11)
        else:
            hit_write = env.write_partial(hit_line + 48, rng.getrandbits(256), identifier=0x11, size=4)
        while hit_write.handshake_cycle is None:
            await env.cycles(1)

        # Other-ID requests to the written line
        reads = [env.read(hit_line, identifier=0x20, delay=delay),
                 env.read(hit_line + 32, identifier=0x21, burst=WRAP, delay=delay + 1),
                 env.read(hit_line + 40, identifier=0x22, length=0, size=3, delay=delay + 2)]
        other_write = env.write_partial(hit_line + 4, rng.getrandbits(256), identifier=0x30, size=2,
                                        delay=delay + 6)
        reads.append(env.read(hit_line, identifier=0x23, delay=delay + 10))
        await env.cycles(300)

        for request in [*reads, other_write]:
            if not request.done:
                env.error(f"{request.describe()} to a line written by a done write waited behind the fill of"
                          f" {miss_line:#x}, whose write with ID 0x11 holds that write's B")
        if miss_write.done or hit_write.done:
            env.error(f"a write with ID 0x11 was answered while the fill of {miss_line:#x} was held")
        env.hold_downstream(held, held=False)
        await env.wait([miss_write, hit_write, *reads, other_write])
        if hit_write.done_cycle <= miss_write.done_cycle:
            env.error("the B of a hit write overtook the B of an older miss write with the same ID")
        worst = max(worst, *(read.done_cycle - read.start_cycle for read in reads))
        await env.read_back([hit_line, miss_line])

    env.result("written_line_hit_latency_max", worst, "cycles")
    await finish(env)
