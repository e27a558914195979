"""Directed cases from the design review: write-back races, flushes, full MSHRs, compaction, no-allocate."""

import random

import cocotb

import cover_points
from coo_model.compression import compress
from coo_model.registers import ALLOC_EN, COMP_EN, COMPACT_EN, MAINT_BUSY, maint_command
from llc_env import LlcEnv
from traffic import ERROR_BASE, address, random_line, sblock_lines


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


async def until(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            env.error(f"{what} did not happen within {limit} cycles")
            env.check()
        await env.cycles(1)


def sized_line(rng, size):
    """Random contents that compress to exactly the given number of segments."""
    while True:
        if size == 1:
            data = rng.getrandbits(64).to_bytes(8, "little") * 8
        elif size == 2:
            base = rng.getrandbits(63) | 1 << 40
            data = b"".join((base + rng.randint(-100, 100)).to_bytes(8, "little") for _ in range(8))
        elif size == 3:
            data = b"".join((rng.randint(-(1 << 31), (1 << 31) - 1) & (1 << 64) - 1).to_bytes(8, "little")
                            for _ in range(8))
        else:
            data = random_line(rng)
        if compress(data)[0] == size:
            return data


# CASE 1: FILL WAITS FOR THE B OF ITS OWN WRITE-BACK
@cocotb.test()
async def test_review_fill_waits_for_writeback_b(dut):
    env, rng = await start(dut, watchdog=6000)
    set_index = 210
    victim = address(0x10, set_index)
    await env.wait([env.write_line(victim, random_line(rng), identifier=5)])

    env.hold_downstream(["b"])
    touched = [victim]
    touched += await env.evict_until(rng, set_index, 0x20, lambda: victim in env.downstream.w_done)
    second = len(env.downstream.w_done)
    touched += await env.evict_until(rng, set_index, 0x40, lambda: len(env.downstream.w_done) > second)
    env.log.info("write-backs with W done and B held: %s", [hex(line) for line in env.downstream.w_done])

    # The monitor fails a fill of the victim issued before its B, and the scoreboard checks the data.
    env.model.forget_residency([victim])
    read = env.read(victim, identifier=6)
    await env.cycles(300)
    env.hold_downstream(["b"], held=False)
    await env.wait([read])
    await env.read_back(touched)
    await finish(env)


# CASE 2: FLUSH WAITS FOR A WRITE-BACK STILL IN THE BUFFER
@cocotb.test()
async def test_review_flush_with_writeback_in_buffer(dut):
    env, rng = await start(dut, watchdog=6000)
    set_index = 220
    victim = address(0x10, set_index)
    await env.wait([env.write_line(victim, random_line(rng), identifier=1)])

    env.hold_downstream(["aw"])
    touched = [victim]
    touched += await env.evict_until(rng, set_index, 0x20, lambda: victim in env.downstream.aw_offered)
    await env.reg_write("MAINT_CMD", maint_command(set_index, 0, True))
    await env.cycles(200)
    if not await env.reg_read("MAINT_STATUS") & MAINT_BUSY:
        env.error("BUSY cleared while a write-back of the set had not been accepted downstream")
    env.hold_downstream(["aw"], held=False)
    await env.wait_maint()
    if env.memory_line(victim) != env.model.line(victim):
        env.error(f"memory does not hold {victim:#x} when BUSY of the flush clears")
    for way in range(1, 8):
        await env.maint(set_index, way, True)
        if env.memory_line(victim) != env.model.line(victim):
            env.error(f"memory does not hold {victim:#x} after flushing way {way}")
    # Writes of the eviction stream that were still open at the first flush can land in any way
    # afterwards, so every way is flushed once more after they have their B responses.
    await env.drain()
    for way in range(8):
        await env.maint(set_index, way, True)
    for line in touched:
        if env.memory_line(line) != env.model.line(line):
            env.error(f"memory does not hold {line:#x} after flushing every way of its set")
    env.model.forget_residency(touched)
    await env.read_back(touched)
    await finish(env)


# CASE 3: PARTIAL MISS THEN FULL-LINE HIT PER ID WITH EVERY MSHR BUSY
@cocotb.test()
async def test_review_full_mshrs_partial_then_full_write(dut):
    env, rng = await start(dut, watchdog=8000)
    hits = [address(0x30, 230 + index) for index in range(8)]
    for line in hits:
        env.preload(line, random_line(rng))
    await env.read_back(hits)

    env.hold_downstream(["r"])
    misses = []
    for index in range(32):
        line = address(0x40 + index, 240 + index % 16, index % 4)
        env.preload(line, random_line(rng))
        misses.append(env.read(line, identifier=0x20 + index % 8))
    await env.cycles(100)
    # Odd IDs write to lines whose fill fails, so their B order shows in BRESP.
    writes = []
    for identifier in range(8):
        line = address(0x80 + identifier, 250 + identifier, 1) | (ERROR_BASE if identifier % 2 else 0)
        env.preload(line, random_line(rng))
        writes.append(env.write_partial(line + 8, rng.getrandbits(256), identifier=identifier, size=3))
        writes.append(env.write_line(hits[identifier], random_line(rng), identifier=identifier))
    await env.cycles(300)
    env.hold_downstream(["r"], held=False)
    await env.wait(misses + writes)
    await env.read_back(hits + [t.request.line for t in writes + misses if t.request.line < ERROR_BASE])
    await finish(env)


# CASE 4: GROWING LINE WITH ENOUGH FREE SEGMENTS BUT NO RUN
@cocotb.test()
async def test_review_grow_without_run(dut):
    env, rng = await start(dut)
    set_index = 260
    # 21 lines of 3 segments fill 63 of the 64 segments, in six super-blocks.
    lines = [address(0x50 + index // 4, set_index, index % 4) for index in range(21)]
    writes = [env.write_line(line, sized_line(rng, 3), identifier=1) for line in lines]
    await env.wait(writes)
    # Free a run of 3 away from the line that grows, then grow it from 3 to 4 segments.
    await env.wait([env.write_line(lines[5], bytes(64), identifier=2)])
    await env.cycles(20)
    compactions = await env.reg_read("CNT_COMPACTIONS")
    grow = env.write_line(lines[0], sized_line(rng, 4), identifier=3)
    placed = env.write_line(lines[5], sized_line(rng, 2), identifier=4, delay=1)
    behind = env.write_line(lines[1], sized_line(rng, 1), identifier=5, delay=2)
    await env.wait([grow, placed, behind])
    await env.cycles(100)
    env.result("review_grow_compactions", await env.reg_read("CNT_COMPACTIONS") - compactions, "compactions")
    await env.read_back(lines)
    await finish(env)


# CASE 5: NO-ALLOCATE READS OF ONE ABSENT LINE
@cocotb.test()
async def test_review_no_allocate_double_read(dut):
    env, rng = await start(dut)
    await env.set_ctrl(COMP_EN | COMPACT_EN)
    good = address(0x60, 270)
    bad = ERROR_BASE | address(0x61, 271)
    env.preload(good, random_line(rng))
    for line in (good, bad):
        for gap in (1, 2):
            reads = [env.read(line, identifier=1, delay=2), env.read(line + 32, identifier=2, length=0, delay=2 + gap)]
            await env.wait(reads)
            apart = reads[1].handshake_cycle - reads[0].handshake_cycle
            env.log.info("reads of %#x accepted %d cycles apart, %d fills", line, apart,
                         env.downstream.fill_count.get(line, 0))
    await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)
    await env.read_back([good])
    await finish(env)


# CASE 5 UNDER LOAD: READ STREAM ACROSS THE RELEASE OF A NO-ALLOCATE FILL
@cocotb.test()
async def test_review_release_under_read_stream(dut):
    env, rng = await start(dut)
    await env.set_ctrl(COMP_EN | COMPACT_EN)
    rounds = []
    for index, release_at in enumerate((40, 60, 85)):
        rounds.append((address(0x90 + index, 280 + index), release_at))
        rounds.append((ERROR_BASE | address(0x98 + index, 290 + index), release_at))
    others = [address(0xA0 + index, 300 + index, index % 4) for index in range(12)]
    for line, _ in rounds:
        if line < ERROR_BASE:
            env.preload(line, random_line(rng))
    for line in others:
        env.preload(line, random_line(rng))

    for line, release_at in rounds:
        env.hold_downstream(["r"])
        first = env.cycle + 2
        reads = []
        for index in range(120):
            delay = first - env.cycle + index
            if index % 15 == 7:
                reads.append(env.read(rng.choice(others), identifier=0x40 + index % 3, delay=delay))
            elif index % 3:
                half = 32 * rng.randrange(2)
                reads.append(env.read(line + half, identifier=index % 16, length=0, delay=delay))
            else:
                reads.append(env.read(line, identifier=index % 16, delay=delay))

        fill_ends = set()

        async def watch_fills():
            while True:
                await env.cycles(1)
                if line in env.downstream.fill_done:
                    fill_ends.add(env.downstream.fill_done[line])

        watcher = cocotb.start_soon(watch_fills())

        # Release relative to the first AR offered, so a stall on ARREADY moves the stream, not the release.
        await until(env, lambda: reads[0].start_cycle is not None, 64, "the first read of the stream")
        await env.cycles(reads[0].start_cycle + release_at - env.cycle)
        accepted = sum(read.handshake_cycle is not None for read in reads)
        env.hold_downstream(["r"], held=False)
        await env.wait(reads)
        watcher.cancel()

        # The stream must offer reads of the line next to the last beat of one of its fills.
        offered = [read for read in reads if read.request.line == line
                   and any(abs(read.start_cycle - end) <= 2 for end in fill_ends)]
        if not offered:
            env.error(f"no read of {line:#x} was offered within 2 cycles of the end of one of its fills")
        around = [read for read in offered if any(abs(read.handshake_cycle - end) <= 2 for end in fill_ends)]
        errors = sum(any(read.resp) for read in reads if read.request.line == line)
        env.log.info("line %#x released %d cycles in: %d reads accepted before, %d fills, %d reads offered"
                     " and %d accepted within 2 cycles of the end of a fill, %d answered with an error", line,
                     release_at, accepted, env.downstream.fill_count.get(line, 0), len(offered), len(around), errors)
        await env.cycles(50)

    await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)
    await env.read_back([line for line, _ in rounds if line < ERROR_BASE] + others)
    await finish(env)


# CASE 7: A FULL-LINE WRITE WAITS FOR THE ENGINE BEHIND A BURST OF FILLS THAT NEED IT
@cocotb.test()
async def test_review_engine_turn_under_install_stream(dut):
    """Eight fills and a full-line write each need a compaction. The write arrives while the first fill
    is being placed, and the specification lets it wait for that set and one set of each other kind."""
    env, rng = await start(dut)
    write_set = 300
    fill_sets = [320 + 37 * index for index in range(8)]
    targets = {}
    lines = []
    for set_index in [write_set] + fill_sets:
        # 21 lines of 3 segments, then one of them zeroed: 4 free segments in runs of 3 and 1.
        own = [address(0x50 + index // 4, set_index, index % 4) for index in range(21)]
        await env.wait([env.write_line(line, sized_line(rng, 3), identifier=1) for line in own])
        await env.wait([env.write_line(own[5], bytes(64), identifier=2)])
        targets[set_index] = address(0x55, set_index, 1)  # absent line of a resident super-block
        lines += own + [targets[set_index]]
    await env.cycles(20)

    # Raw lines arrive together from memory, so their INSTALLs reach the engine one behind the other.
    for set_index in fill_sets:
        env.preload(targets[set_index], random_line(rng))
    env.hold_downstream(["r"])
    reads = [env.read(targets[set_index], identifier=3 + index) for index, set_index in enumerate(fill_sets)]
    await env.cycles(150)
    before = await env.reg_read("CNT_COMPACTIONS")
    env.hold_downstream(["r"], held=False)
    await env.cycles(12)
    write = env.write_line(targets[write_set], random_line(rng), identifier=12)
    await env.wait([write])
    ahead = await env.reg_read("CNT_COMPACTIONS") - before
    await env.wait(reads)
    total = ahead
    for _ in range(100):
        total = await env.reg_read("CNT_COMPACTIONS") - before
        if total >= len(fill_sets) + 1:
            break
        await env.cycles(20)

    env.result("review_engine_turn_compactions_ahead_of_write", ahead, "compactions")
    env.result("review_engine_turn_compactions", total, "compactions")
    if total != len(fill_sets) + 1:
        env.error(f"{total} compactions for {len(fill_sets)} fills and one write, each of which needs one")
    if ahead > 2:
        env.error(f"the write's B came after {ahead} finished compactions, but it may wait only for the set in"
                  " progress and one set of the fills")
    await env.read_back(lines)
    await finish(env)
