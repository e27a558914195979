import random

import cocotb

from mcc_env import MccEnv
from mcc_traffic import line_addr, line_of_size

# The specification leaves the size of the metadata cache open. These page counts are meant to evict
# entries, and test_many_pages fails when no dirty entry was written back.
MANY_PAGES = 1024
EVICTING_PAGES = 1024
HOLD_CYCLES = 8000


async def started(dut, pages, **options):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=pages, **options)
    return env, rng


async def touch(env, pages, identifiers=8, in_flight=24, write=None):
    """One read (or write) of line 0 of each page, to fill and evict metadata entries."""
    issued = []
    for index, page in enumerate(pages):
        while len(env.upstream.pending) >= in_flight:
            await env.cycles(1)
        if write is None:
            issued.append(env.read(line_addr(page, index % 64), identifier=index % identifiers))
        else:
            issued.append(env.write_line(line_addr(page, index % 64), write(index), identifier=index % identifiers))
    await env.wait(issued)


@cocotb.test()
async def test_miss_then_hit(dut):
    env, rng = await started(dut, 64)
    misses = env.downstream.md_fills
    await env.wait([env.read(line_addr(9, 3))])
    if env.downstream.md_fills != misses + 1:
        env.error(f"the first access to a page after FORMAT issued {env.downstream.md_fills - misses} metadata fills")
    hits = await env.reg_read("CNT_MD_HITS", check=False)
    for line in range(8):
        await env.wait([env.read(line_addr(9, line))])
    after = await env.reg_read("CNT_MD_HITS", check=False)
    if after - hits < 8:
        env.error(f"eight reads of a cached page counted {after - hits} metadata hits")
    if env.downstream.md_fills != misses + 1:
        env.error("reads of a cached page issued metadata fills")
    await env.finish()


@cocotb.test()
async def test_many_pages(dut):
    env, rng = await started(dut, MANY_PAGES, blocks=(MANY_PAGES // 2 + 8, 8, 8, 8))
    env.set_downstream_pauses(0.2, 3)
    pages = list(range(0, MANY_PAGES, 2))
    rng.shuffle(pages)
    await touch(env, pages, write=lambda index: line_of_size(rng, 1 + index % 2))
    await touch(env, list(range(MANY_PAGES)))
    await touch(env, pages[: MANY_PAGES // 4], write=lambda index: line_of_size(rng, 1))
    env.set_downstream_pauses(0)
    await env.settle()
    env.result("md_fills", env.downstream.md_fills, "fills")
    env.result("md_writebacks", env.downstream.md_writebacks, "write-backs")
    if env.downstream.md_writebacks == 0:
        env.error("no metadata entry was written back, so no eviction of a dirty entry was exercised")
    await env.finish()


async def release_after(env, channels, cycles):
    await env.cycles(cycles)
    env.hold_downstream(channels, held=False)


@cocotb.test()
async def test_m5_writeback_order(dut):
    env, rng = await started(dut, EVICTING_PAGES + 8, blocks=(32, 16, 16, 16))
    env.watchdog = 20000
    target = 5
    await env.wait([env.write_line(line_addr(target, 0), line_of_size(rng, 1))])
    others = list(range(8, EVICTING_PAGES + 8))

    # With AW held, the page's entry is evicted, filled again and changed, so its first write-back has not
    # sent its AW when the fill needs the entry. The specification does not say that the fill may go ahead
    # of the held AW, so AW is released after a fixed time, and the time the fill took is reported.
    env.hold_downstream(["aw"])
    release = cocotb.start_soon(release_after(env, ["aw"], HOLD_CYCLES))
    start = env.cycle
    await touch(env, others[: EVICTING_PAGES // 2])
    env.log.info("first eviction sweep took %d cycles", env.cycle - start)
    refill = env.read(line_addr(target, 0))
    await env.wait([refill])
    env.result("m5_fill_with_writeback_aw_held", refill.done_cycle - refill.handshake_cycle, "cycles")
    env.result("m5_fill_done_before_aw_release", int(not release.done()), "")
    change = env.write_line(line_addr(target, 1), line_of_size(rng, 1), identifier=3)
    await env.cycles(200)
    await release

    # With B held instead, the changed entry is evicted again and its write-back is on its way when the
    # next fill of the page needs it. B is released after a fixed time, so a controller that stops its
    # fills behind the held write-back still finishes.
    env.hold_downstream(["b"])
    release = cocotb.start_soon(release_after(env, ["b"], HOLD_CYCLES))
    start = env.cycle
    await touch(env, others[EVICTING_PAGES // 2:])
    refill = env.read(line_addr(target, 1), identifier=5)
    await env.cycles(100)
    env.result("m5_second_sweep_under_held_b", int(not release.done()), "")
    env.log.info("second eviction sweep took %d cycles", env.cycle - start)
    await release
    await env.wait([change, refill])
    await touch(env, others[: EVICTING_PAGES // 2])
    await env.read_back([line_addr(target, 0), line_addr(target, 1)])
    await env.finish()


@cocotb.test()
async def test_m5_evict_refill_change_repeat(dut):
    env, rng = await started(dut, EVICTING_PAGES + 8, blocks=(32, 16, 16, 16))
    target = 6
    env.set_downstream_pauses(0.5, 30, channels=("aw", "b"))
    for round_index in range(4):
        await env.wait([env.write_line(line_addr(target, round_index), line_of_size(rng, 1 + round_index % 2))])
        await touch(env, list(range(8, EVICTING_PAGES + 8, 2 if round_index % 2 else 1)))
        await env.read_back([line_addr(target, line) for line in range(round_index + 1)])
    env.set_downstream_pauses(0)
    await env.finish()


@cocotb.test()
async def test_fill_merge_many_waiters(dut):
    env, rng = await started(dut, 64)
    await env.wait([env.write_line(line_addr(12, line), line_of_size(rng, line % 5)) for line in range(16)])
    await env.flush_and_check()
    await env.reset()
    await env.setup_again()
    fills = env.downstream.md_fills
    issued = [env.read(line_addr(12, line % 16), identifier=line % 8) for line in range(24)]
    await env.wait(issued)
    env.result("fills_for_24_waiters", env.downstream.md_fills - fills, "fills")
    await env.finish()
