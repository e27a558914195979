"""Line buffers and the eviction pool at their limits, and the fairness of the pool and the compaction engine."""

import random

import cocotb

import cover_points
from coo_model.registers import ALLOC_EN, COMP_EN, COMPACT_EN, MAINT_BUSY, maint_command
from coo_model.compression import RAW_SIZE
from llc_env import LlcEnv
from set_layout import FragmentedSet, fragmented_plan, grow_write, sblock_major_plan, sized_line
from traffic import address, random_line, random_read_shape, sblock_lines


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


async def fills_settle(env, limit=2000):
    """Wait until the number of fills on the bus has not changed for 100 cycles. Returns it."""
    count, since = len(env.downstream.fills), env.cycle
    start = env.cycle
    while env.cycle - since < 100 and env.cycle - start < limit:
        await env.cycles(1)
        if len(env.downstream.fills) != count:
            count, since = len(env.downstream.fills), env.cycle
    return count


def one_segment_line(rng):
    """Contents stored in one segment, so that eight super-blocks of four lines fit in a set."""
    return rng.getrandbits(64).to_bytes(8, "little") * 8


async def until(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            env.error(f"{what} did not happen within {limit} cycles ({len(env.downstream.fills)} fills and"
                      f" {len(env.downstream.writebacks)} write-backs on the bus)")
            env.check()
        await env.cycles(1)


def check_memory(env, lines, when):
    for line in lines:
        if env.memory_line(line) != env.model.line(line):
            env.error(f"{when}, memory holds {env.memory_line(line).hex()} at {line:#x},"
                      f" expected {env.model.line(line).hex()}")


# EVERY LINE BUFFER FULL
@cocotb.test()
async def test_line_buffers_full(dut):
    env, rng = await start(dut, watchdog=10000)
    sets = list(range(400, 416))
    maint_set = 420

    # Every super-block of the 16 sets has one dirty line, so each eviction takes one write-back.
    dirty = [address(0x10 + tag, set_index) for set_index in sets for tag in range(8)]
    await env.wait([env.write_line(line, random_line(rng), identifier=index % 8) for index, line in enumerate(dirty)])
    # Every super-block of the maintenance set is dirty in all four lines, so a clean needs the whole pool.
    pool_lines = [line for tag in range(0x30, 0x38) for line in sblock_lines(tag, maint_set)]
    await env.wait([env.write_line(line, one_segment_line(rng), identifier=index % 8)
                    for index, line in enumerate(pool_lines)])

    env.set_upstream_pauses(0.3, 6)
    env.set_downstream_pauses(0.3, 4, channels=("ar", "aw", "w"))
    env.hold_downstream(["r", "b"])

    # 32 misses to new super-blocks, two in each set, wait for fill data.
    misses = []
    for index in range(32):
        line = address(0x40 + index // 16, sets[index % 16], rng.randrange(4))
        env.preload(line, random_line(rng))
        misses.append(env.read(line, identifier=index % 24))
    await until(env, lambda: all(t.handshake_cycle is not None for t in misses), 2000, "acceptance of 32 misses")
    await until(env, lambda: len(env.downstream.fills) == 12, 2000, "12 fills on the bus")
    await env.cycles(300)
    fills_held = len(env.downstream.fills)
    env.result("buffers_fills_outstanding_with_32_misses", fills_held, "fills")
    if fills_held != 12:
        env.error(f"{fills_held} fills outstanding with 32 misses waiting, expected the limit of 12")

    # Full-line writes to 16 of the missing lines wait for their MSHRs and hold their W data.
    writes = [env.write_line(misses[index].request.line, random_line(rng), identifier=0x80 + index % 4)
              for index in range(16)]
    extra = env.write_line(address(0x50, 430), random_line(rng), identifier=0x90)
    await env.cycles(600)
    held = sum(t.last_w_cycle is not None and not t.done for t in writes + [extra])
    env.result("buffers_w_lines_held", held, "lines")
    env.log.info("%d writes hold their W data, the 17th write %s its W beats", held,
                 "has delivered" if extra.last_w_cycle is not None else "still holds")
    if held < 16:
        env.error(f"only {held} writes to lines with a live MSHR had their W data accepted, expected 16")

    # Fill data return while B stays held. Each INSTALL evicts one dirty line into its reservation, and
    # the clean of a super-block with four dirty lines takes the whole eviction pool.
    env.hold_downstream(["r"], held=False)
    await until(env, lambda: len(env.downstream.writebacks) >= 12, 3000, "12 write-backs waiting for B")
    await env.reg_write("MAINT_CMD", maint_command(maint_set, 0, False))
    await until(env, lambda: len(env.downstream.writebacks) >= 16, 3000, "16 write-backs waiting for B")
    await env.cycles(200)
    env.result("buffers_writebacks_outstanding", len(env.downstream.writebacks), "write-backs")
    if not await env.reg_read("MAINT_STATUS") & MAINT_BUSY:
        env.error("BUSY cleared while the clean's write-backs wait for B")

    # No-allocate writes need entries of the full pool and must wait for B, which the monitor checks by
    # the limit of 16 write-backs.
    await env.set_ctrl(COMP_EN | COMPACT_EN)
    late = []
    for index in range(4):
        line = address(0x60 + index, sets[index])
        env.preload(line, random_line(rng))
        late.append(env.write_line(line, random_line(rng), identifier=0xA0 + index))
        late.append(env.write_partial(line + 32 * (index % 2), rng.getrandbits(256), identifier=0xA4 + index))
    await env.cycles(400)
    await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)

    env.set_downstream_pauses(0.3, 6, channels=("ar", "r", "aw", "w", "b"))
    await env.wait_maint()
    await env.wait(misses + writes + [extra] + late)
    env.set_upstream_pauses(0.0)
    env.set_downstream_pauses(0.0)
    env.result("buffers_writebacks_outstanding_max", env.downstream.max_writebacks, "write-backs")
    env.result("buffers_fills_outstanding_max", env.downstream.max_fills, "fills")
    touched = dirty + pool_lines + [t.request.line for t in misses + [extra] + late]
    await env.read_back(touched)
    for set_index in sets + [maint_set, 430]:
        await env.maint_set(set_index, True)
    check_memory(env, touched, "after flushing every set")
    await finish(env)


# OPERATIONS THAT NEED NO POOL ENTRY WHILE THE POOL IS SHORT
@cocotb.test()
async def test_misses_while_pool_short(dut):
    env, rng = await start(dut, watchdog=10000)
    pool_set = 440
    pool_lines = [line for tag in range(0x30, 0x38) for line in sblock_lines(tag, pool_set)]
    await env.wait([env.write_line(line, one_segment_line(rng), identifier=index % 8)
                    for index, line in enumerate(pool_lines)])
    victim_sets = [444, 445, 446, 447]
    victims = [address(0x10 + tag, set_index) for set_index in victim_sets for tag in range(8)]
    await env.wait([env.write_line(line, random_line(rng), identifier=index % 8) for index, line in enumerate(victims)])
    hits = [address(0x70, 450 + index) for index in range(4)]
    await env.read_back(hits)

    # A clean of a super-block with four dirty lines fills the pool, and a held AW keeps it full.
    env.hold_downstream(["aw"])
    await env.reg_write("MAINT_CMD", maint_command(pool_set, 0, False))
    await until(env, lambda: any(line in env.downstream.aw_offered for line in pool_lines), 2000,
                "a write-back of the clean")
    await env.cycles(100)
    env.set_upstream_pauses(0.2, 4, channels=("r",))

    # A no-allocate miss evicts nothing, so neither its fill nor its release needs the pool. More misses
    # than fill reservations, a second read of each line and a hit stream must finish while AW is held.
    await env.set_ctrl(COMP_EN | COMPACT_EN)
    requests = []
    for index in range(40):
        line = address(0x80 + index, 460 + index % 20, index % 4)
        env.preload(line, random_line(rng))
        requests.append(env.read(line, identifier=index % 16))
        requests.append(env.read(line + 32, identifier=0x40 + index % 8, length=0))
        requests.append(env.read(hits[index % 4], identifier=0x60 + index % 4))
    start_cycle = env.cycle
    await env.wait(requests, limit=3000)
    env.result("no_allocate_misses_with_pool_short", env.cycle - start_cycle, "cycles")

    # Misses that evict one dirty line each use their own fill reservation and no pool entry.
    await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)
    evicting = []
    for index in range(8):
        line = address(0x90 + index // 4, victim_sets[index % 4], index % 4)
        env.preload(line, random_line(rng))
        evicting.append(env.read(line, identifier=index))
        evicting.append(env.read(hits[index % 4], identifier=0x60 + index % 4))
    start_cycle = env.cycle
    await env.wait(evicting, limit=3000)
    env.result("evicting_misses_with_pool_short", env.cycle - start_cycle, "cycles")
    if not await env.reg_read("MAINT_STATUS") & MAINT_BUSY:
        env.error("BUSY cleared while the clean's write-backs wait for AW")

    env.set_upstream_pauses(0.0)
    env.hold_downstream(["aw"], held=False)
    await env.wait_maint()
    cleaned = [tag for tag in range(0x30, 0x38) if all(env.memory_line(line) == env.model.line(line)
                                                        for line in sblock_lines(tag, pool_set))]
    if not cleaned:
        env.error("after the clean of way 0, memory holds no super-block of the set")
    await env.read_back(pool_lines + victims + [t.request.line for t in requests + evicting])
    await finish(env)


async def fill_pool(env, rng, pool_set):
    """Dirty every line of a set, hold AW and clean one super-block, so that its four write-backs hold the pool."""
    lines = [line for tag in range(0x30, 0x38) for line in sblock_lines(tag, pool_set)]
    await env.wait([env.write_line(line, one_segment_line(rng), identifier=index % 8)
                    for index, line in enumerate(lines)])
    env.hold_downstream(["aw"])
    await env.reg_write("MAINT_CMD", maint_command(pool_set, 0, False))
    await until(env, lambda: any(line in env.downstream.aw_offered for line in lines), 2000,
                "a write-back of the clean")
    await env.cycles(100)
    return lines


async def release_pool(env, pool_set, lines):
    env.hold_downstream(["aw"], held=False)
    await env.wait_maint()
    cleaned = [tag for tag in range(0x30, 0x38)
               if all(env.memory_line(line) == env.model.line(line) for line in sblock_lines(tag, pool_set))]
    if not cleaned:
        env.error("after the clean of way 0, memory holds no super-block of the set")


# FILLS DROPPED WITH ALLOCATION DISABLED WHILE THE POOL IS SHORT
@cocotb.test()
async def test_dropped_fills_while_pool_short(dut):
    env, rng = await start(dut, watchdog=10000)
    touched = []
    for round_, disable_first in enumerate((True, False)):
        pool_set = 470 + round_
        pool_lines = [line for tag in range(0x30, 0x38) for line in sblock_lines(tag, pool_set)]
        await env.wait([env.write_line(line, one_segment_line(rng), identifier=index % 8)
                        for index, line in enumerate(pool_lines)])

        # Misses take every fill reservation while their data are held. Allocation is disabled before
        # them in the first round and after their fills are requested in the second.
        env.hold_downstream(["aw", "r"])
        if disable_first:
            await env.set_ctrl(COMP_EN | COMPACT_EN)
        first = []
        for index in range(16):
            line = address(0xB0 + 0x40 * round_ + index, 480 + index % 12, index % 4)
            env.preload(line, random_line(rng))
            first.append(env.read(line, identifier=index))
        env.result("dropped_fills_outstanding", await fills_settle(env), "fills")

        # A clean of a super-block with four dirty lines then takes the whole pool, and AW keeps it.
        await env.reg_write("MAINT_CMD", maint_command(pool_set, 0, False))
        await until(env, lambda: any(line in env.downstream.aw_offered for line in pool_lines), 2000,
                    "a write-back of the clean")
        await env.cycles(100)
        if not disable_first:
            await env.set_ctrl(COMP_EN | COMPACT_EN)

        # The fills return and their lines are dropped. A dropped read fill needs no pool entry, so it
        # must free its MSHR and reservation while the pool is short, and the misses behind it get fills.
        env.hold_downstream(["r"], held=False)
        behind = []
        for index in range(24):
            line = address(0xC0 + 0x40 * round_ + index, 480 + index % 12, index % 4)
            env.preload(line, random_line(rng))
            behind.append(env.read(line, identifier=index % 12))
        start_cycle = env.cycle
        await env.wait(first + behind, limit=3000)
        env.result("misses_behind_dropped_fills_with_pool_short", env.cycle - start_cycle, "cycles")
        if not await env.reg_read("MAINT_STATUS") & MAINT_BUSY:
            env.error("BUSY cleared while the clean's write-backs wait for AW")

        await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)
        await release_pool(env, pool_set, pool_lines)
        touched += pool_lines + [t.request.line for t in first + behind]
    await env.read_back(touched)
    await finish(env)


# INSTALLS THAT NEED THE POOL WHILE IT IS SHORT
@cocotb.test()
async def test_pool_installs_wait_while_pool_short(dut):
    env, rng = await start(dut, watchdog=10000)
    sets = list(range(490, 502))
    victims = [line for set_index in sets for tag in range(0x10, 0x18) for line in sblock_lines(tag, set_index)]
    await env.wait([env.write_line(line, one_segment_line(rng), identifier=index % 8)
                    for index, line in enumerate(victims)])
    hits = [address(0x70, 510 + index) for index in range(8)]
    await env.read_back(hits)
    pool_set = 505
    pool_lines = await fill_pool(env, rng, pool_set)

    # Twelve installs each evict a super-block of four dirty lines, so each needs three pool entries while
    # the pool is full. They must wait, and reads of the same lines, hits and misses to other sets pass.
    env.hold_downstream(["r"])
    misses = []
    for index, set_index in enumerate(sets):
        line = address(0x40, set_index, index % 4)
        env.preload(line, random_line(rng))
        misses.append(env.read(line, identifier=index))
    env.result("pool_installs_fills_outstanding_with_pool_held", await fills_settle(env), "fills")
    filled = [t for t in misses if t.request.line in env.downstream.fills.values()]
    env.hold_downstream(["r"], held=False)
    # Reads are answered from the fill buffer while their installs wait for the pool.
    await env.wait(filled, limit=2000)
    # A victim evicted under the pool waits for its write-back, so the hits go to other sets.
    others = [env.read(line, identifier=0x20 + index % 8) for index, line in enumerate(hits * 4)]
    await env.wait(others, limit=3000)
    await env.cycles(300)
    env.result("pool_installs_writebacks_offered", len(env.downstream.aw_offered), "lines")

    await release_pool(env, pool_set, pool_lines)
    await env.wait(misses)
    await env.drain()
    await env.read_back(victims + pool_lines + hits + [t.request.line for t in misses])
    for set_index in sets:
        await env.maint_set(set_index, True)
    check_memory(env, victims + [t.request.line for t in misses], "after flushing every set")
    await finish(env)


# FAIRNESS OF THE EVICTION POOL
POOL_PLACES = 98  # the engine, the maintenance port, 32 MSHRs and 64 request table entries


@cocotb.test()
async def test_pool_install_against_eviction_stream(dut):
    env, rng = await start(dut, watchdog=12000)
    # Every super-block of the set is dirty in all four lines, so an install there needs three pool entries.
    big_set = 520
    big_lines = [line for tag in range(0x10, 0x18) for line in sblock_lines(tag, big_set)]
    await env.wait([env.write_line(line, one_segment_line(rng), identifier=index % 8)
                    for index, line in enumerate(big_lines)])
    # Sets full of dirty raw lines, where every new line needs an engine eviction with one pool entry.
    evict_sets = [530, 531, 532, 533]
    raw_lines = [line for set_index in evict_sets for tag in range(0x20, 0x24)
                 for line in sblock_lines(tag, set_index)]
    await env.wait([env.write_line(line, random_line(rng), identifier=index % 8)
                    for index, line in enumerate(raw_lines)])
    # Sets whose super-blocks have two dirty lines each, so every install of a new super-block needs one.
    pair_sets = list(range(540, 548))
    pair_lines = [address(0x20 + tag, set_index, line) for set_index in pair_sets for tag in range(8)
                  for line in (0, 1)]
    await env.wait([env.write_line(line, one_segment_line(rng), identifier=index % 8)
                    for index, line in enumerate(pair_lines)])

    # Write-backs leave slowly, so the pool stays short while the competitors keep asking for one entry.
    env.set_downstream_pauses(0.9, 16, channels=("aw",))
    env.set_downstream_pauses(0.5, 12, channels=("b",))
    stopped = False
    stream = []

    async def competitors():
        index = 0
        while not stopped:
            line = address(0x100 + index // 4, evict_sets[index % 4], index % 4)
            stream.append(env.write_line(line, random_line(rng), identifier=0x40 + index % 8))
            line = address(0x200 + index // 8, pair_sets[index % 8], 2 + index % 2)
            env.preload(line, one_segment_line(rng))
            stream.append(env.read(line, identifier=0x50 + index % 8))
            index += 1
            await env.cycles(rng.randrange(2, 7))

    # The install's fill goes out first and its data are held until the competitors keep the pool busy,
    # because a busy pool also holds back new fill reservations.
    env.hold_downstream(["r"])
    line = address(0x40, big_set, 0)
    env.preload(line, one_segment_line(rng))
    big = env.read(line, identifier=0x60)
    behind = env.write_line(line, one_segment_line(rng), identifier=0x61)
    await until(env, lambda: line in env.downstream.fills.values(), 500, "the fill of the install that needs the pool")
    task = cocotb.start_soon(competitors())
    await env.cycles(400)
    env.hold_downstream(["r"], held=False)
    await until(env, lambda: line in env.downstream.fill_done, 4000, "the fill data of the install that needs the pool")
    fill_end = env.downstream.fill_done[line]
    # The write behind the read waits for the line's MSHR, which the install frees once it has the pool.
    await env.wait([big, behind], limit=8000)
    stopped = True
    await task
    waited = behind.done_cycle - fill_end
    # Each raw write needs at least one pool grant for its eviction, so the raw writes answered meanwhile
    # are a lower bound on the grants to others. One may have been granted just before the install asked.
    raw_writes = [t for t in stream
                  if t.kind == "write" and t.done and fill_end < t.done_cycle < behind.done_cycle]
    env.result("pool_install_wait_under_eviction_stream", waited, "cycles")
    env.result("pool_grants_to_others_while_install_waits", len(raw_writes), "grants at least")
    env.log.info("the install finished %d cycles after its fill, others took the pool at least %d times, %d"
                 " competing requests were offered", waited, len(raw_writes), len(stream))
    if len(raw_writes) > POOL_PLACES:
        env.error(f"{len(raw_writes)} writes that each need the pool were answered while the install waited, more"
                  f" than the {POOL_PLACES - 1} grants to others of the specification")
    await until(env, lambda: any(env.downstream.writeback_count.get(victim) for victim in big_lines), 8000,
                "the write-backs of the install that needs the pool")
    env.set_downstream_pauses(0.0)
    await env.wait(stream)
    await env.read_back(big_lines + raw_lines + pair_lines + [line] + [t.request.line for t in stream])
    await finish(env)


# NO-ALLOCATE READS SHARE THE FILL OF THEIR LINE
KEEP_IDLE = 15  # cycles without a new read after which a no-allocate line is let go
KEEP_LIMIT = 255  # cycles after its fill's last beat for which it is kept at most


def check_fill_gaps(env, lines):
    """A no-allocate line is kept at least KEEP_IDLE cycles after its fill, so no new fill comes sooner."""
    for line in lines:
        history = env.downstream.fill_history.get(line, [])
        for (_, end), (start, _) in zip(history, history[1:]):
            if end is None or start - end < KEEP_IDLE:
                env.error(f"a fill of {line:#x} was issued in cycle {start}, {start - end if end else 'before the end'}"
                          f" cycles after the last beat of the one before")


@cocotb.test()
async def test_no_allocate_reads_merge(dut):
    env, rng = await start(dut, watchdog=10000)
    await env.set_ctrl(COMP_EN | COMPACT_EN)
    for round_, held in enumerate((True, False)):
        lines = [address(0xD0 + 8 * round_ + index, 560 + index % 2, index % 4) for index in range(4)]
        for line in lines:
            env.preload(line, random_line(rng))
        before = {line: env.downstream.fill_count.get(line, 0) for line in lines}
        if held:
            env.hold_downstream(["r"])
        else:
            env.set_downstream_pauses(0.8, 16, channels=("r",))
        # 32 IDs read the four lines in turn, one read offered per cycle.
        reads = []
        for index in range(128):
            addr, length, size, burst = random_read_shape(rng, lines[index % 4])
            reads.append(env.read(addr, identifier=index % 32, length=length, size=size, burst=burst, delay=index))
        if held:
            await env.cycles(400)
            during = {line: env.downstream.fill_count.get(line, 0) - before[line] for line in lines}
            accepted = sum(t.handshake_cycle is not None for t in reads)
            env.log.info("%d of 128 reads accepted with fill data held, fills per line %s", accepted,
                         list(during.values()))
            for line, count in during.items():
                if count != 1:
                    env.error(f"{count} fills of {line:#x} while its fill data were held, expected 1")
            env.hold_downstream(["r"], held=False)
        await env.wait(reads)
        env.set_downstream_pauses(0.0)
        fills = [env.downstream.fill_count.get(line, 0) - before[line] for line in lines]
        env.result(f"no_allocate_merge_fills_{'held' if held else 'slow'}", sum(fills), "fills")
        env.log.info("128 no-allocate reads of four lines with fill data %s made %s fills",
                     "held" if held else "slow", fills)
        check_fill_gaps(env, lines)

    # A stream of reads keeps a line at most KEEP_LIMIT cycles after its fill, so a write behind them is
    # applied, and the reads after it return its data.
    line = address(0xF0, 570)
    env.preload(line, random_line(rng))
    env.set_downstream_pauses(0.5, 8, channels=("r",))
    reads = [env.read(line + 32 * (index % 2), identifier=index % 8, length=0, delay=2 * index) for index in range(300)]
    await until(env, lambda: line in env.downstream.fill_done, 1000, "the fill of the read stream")
    fill_end = env.downstream.fill_done[line]
    await env.cycles(20)
    write = env.write_line(line, random_line(rng), identifier=0x40)
    await env.wait([write])
    env.result("no_allocate_write_behind_read_stream", write.done_cycle - fill_end, "cycles after the fill")
    if write.done_cycle - fill_end > KEEP_LIMIT + 64:
        env.error(f"a write to a no-allocate line was answered {write.done_cycle - fill_end} cycles after the line's"
                  f" fill, while the line is kept at most {KEEP_LIMIT} cycles")
    await env.wait(reads)
    env.set_downstream_pauses(0.0)
    check_fill_gaps(env, [line])

    for cycle, line in env.downstream.fill_overlaps:
        env.error(f"cycle {cycle}: a second fill of {line:#x} was issued while the first was open")
    await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)
    await finish(env)


# FAIRNESS OF THE COMPACTION ENGINE
# A request waits for the set in progress and one set of each of the three other kinds, and a turn that
# passes unused can cost one more round. The second growing write of the same kind also waits for the
# first one's rounds.
ENGINE_ROUNDS_BOUND = 1 + 2 * 2 * 3
@cocotb.test()
async def test_engine_two_sets_against_handoff_stream(dut):
    env, rng = await start(dut, watchdog=12000)
    # Two fragmented sets, each with a line whose growth needs a compaction.
    waiting = []
    touched = []
    for index, set_index in enumerate((610, 650)):
        plan, holes, grow = fragmented_plan(set_index, 0x40 + 8 * index)
        fragmented = FragmentedSet(set_index, plan, holes)
        await fragmented.build(env, rng)
        if fragmented.layout.store(grow, RAW_SIZE) != "compact":
            raise AssertionError("the layout does not force a compaction")
        waiting.append(grow)
        touched += fragmented.lines
    # Sets full of two-segment lines. Each line of the stream is written once with random data, so it
    # grows to four segments, or misses after an eviction and comes back raw, and needs the engine once.
    busy_sets = [690, 691, 692, 693]
    busy_lines = [address(0x80 + tag, set_index, line) for set_index in busy_sets for tag in range(8)
                  for line in range(4)]
    await env.wait([env.write_line(line, sized_line(rng, 2), identifier=index % 4)
                    for index, line in enumerate(busy_lines)])
    touched += busy_lines
    order = [busy_lines[32 * (index % 4) + index // 4] for index in range(len(busy_lines))]

    stopped = False
    stream = []

    async def handoffs():
        for index, line in enumerate(order):
            if stopped:
                return
            stream.append(env.write_partial(line + 32 * (index % 2), rng.getrandbits(256),
                                            identifier=0x20 + index % 4))
            await env.cycles(rng.randrange(3, 8))

    task = cocotb.start_soon(handoffs())
    await env.cycles(200)
    grows = [env.write_line(line, random_line(rng), identifier=0x30 + index) for index, line in enumerate(waiting)]
    await env.wait(grows, limit=8000)
    stopped = True
    await task
    # A growing write needs the engine only once its data are in, and its W beats can wait for a W buffer
    # line that the stream's writes hold, so its wait is counted from its last W beat.
    answered = [grow.done_cycle - grow.last_w_cycle for grow in grows]
    env.result("engine_wait_against_handoff_stream", max(answered), "cycles")
    # Each write of the stream needs the engine at most once, so the writes answered while a growing
    # write waits bound the sets the engine handled before it from above.
    served = [sum(grow.last_w_cycle < t.done_cycle < grow.done_cycle for t in stream if t.done) for grow in grows]
    env.result("engine_handoffs_served_while_waiting", max(served), "writes at most")
    env.log.info("growing writes answered %s cycles after their last W beat, with %s writes of the stream answered"
                 " meanwhile, %d handoffs offered", answered, served, len(stream))
    for grow, count in zip(grows, served):
        if count > ENGINE_ROUNDS_BOUND:
            env.error(f"{count} writes of the busy sets were answered while {grow.describe()} waited for the"
                      f" engine, more than the {ENGINE_ROUNDS_BOUND} that the rotation of kinds allows")
    await env.wait(stream)
    await env.read_back(touched)
    await finish(env)


# A FILL RESERVATION AGAINST A STREAM OF POOL USERS
# While a fill waits for its reservation, at most one operation takes pool entries before it, so here
# the reservation comes once five write-backs and the few granted just before have had their B. With
# AW paused in runs of up to 16 cycles, one AW passes in about 77 cycles, so six or seven take about
# 500, and the bound allows twice that.
FILL_RESERVATION_BOUND = 1000  # cycles from the read's AR handshake to its fill's AR
STREAM_DEPTH = 8  # stream writes outstanding at once, so the request table keeps room for the read


@cocotb.test()
async def test_fill_reservation_under_pool_stream(dut):
    env, rng = await start(dut, watchdog=8000)
    # Sets full of dirty raw lines, where every new line needs an engine eviction with one pool entry.
    evict_sets = [580, 581, 582, 583]
    raw_lines = [line for set_index in evict_sets for tag in range(0x20, 0x24)
                 for line in sblock_lines(tag, set_index)]
    await env.wait([env.write_line(line, random_line(rng), identifier=index % 8)
                    for index, line in enumerate(raw_lines)])

    env.set_downstream_pauses(0.9, 16, channels=("aw",))
    stopped = False
    stream = []

    async def pool_users():
        index = 0
        while not stopped:
            if sum(not t.done for t in stream) < STREAM_DEPTH:
                line = address(0x100 + index // 4, evict_sets[index % 4], index % 4)
                stream.append(env.write_line(line, random_line(rng), identifier=0x40 + index % 8))
                index += 1
            await env.cycles(1)

    task = cocotb.start_soon(pool_users())
    await env.cycles(600)

    # One read miss to an empty set needs only its fill reservation.
    line = address(0x40, 590, 1)
    env.preload(line, random_line(rng))
    miss = env.read(line, identifier=0x60)
    await until(env, lambda: miss.handshake_cycle is not None, 500, "acceptance of the read miss")
    await until(env, lambda: line in env.downstream.fill_history, FILL_RESERVATION_BOUND,
                "the fill of the read miss under the pool stream")
    waited = env.downstream.fill_history[line][0][0] - miss.handshake_cycle
    env.result("fill_reservation_wait_under_pool_stream", waited, "cycles")
    if waited > FILL_RESERVATION_BOUND:
        env.error(f"the fill of {line:#x} was issued {waited} cycles after its read, more than {FILL_RESERVATION_BOUND}")
    await env.wait([miss], limit=2000)
    served = sum(t.done and t.done_cycle > miss.handshake_cycle for t in stream)
    env.log.info("the fill went out %d cycles after the read, %d stream writes were answered meanwhile",
                 waited, served)

    stopped = True
    await task
    env.set_downstream_pauses(0.0)
    await env.wait(stream)
    await env.read_back(raw_lines + [line] + [t.request.line for t in stream])
    await finish(env)


# POOL TURN HOLDER IN A RESERVED SET
# The case needs the pool turn with a front-end write at the moment the engine reserves that write's
# set and is refused for the pool. The test reads the turn and the engine state to confirm it was built.
SRC_FRONT = 5
HOLDER_RELEASE_BOUND = 3000  # cycles from the AW release to the answer of both writes


def pool_turn(dut):
    pool = dut.u_tag_pipe.u_pool
    if not int(pool.turn_valid.value):
        return None
    return int(pool.turn_src.value)


def engine_reserves(dut, set_index):
    decide = dut.u_tag_pipe.u_decide
    return int(decide.resv_valid.value) and int(decide.resv_set.value) == set_index


@cocotb.test()
async def test_pool_holder_in_reserved_set(dut):
    env, rng = await start(dut, watchdog=10000)
    # Two sets full of two-segment lines, every line dirty. A new super-block there needs the four
    # dirty lines of its victim written back from the pool, and a line that grows needs the engine.
    full_set, other_set = 700, 705
    full_lines = [address(0x10 + tag, full_set, line) for tag in range(8) for line in range(4)]
    other_lines = [address(0x10 + tag, other_set, line) for tag in range(8) for line in range(4)]
    await env.wait([env.write_line(line, sized_line(rng, 2), identifier=index % 4)
                    for index, line in enumerate(full_lines + other_lines)])

    # Misses with their fills held take every fill reservation, which leaves exactly the pool.
    env.hold_downstream(["aw", "r"])
    misses = []
    for index in range(16):
        line = address(0x50, 720 + index)
        env.preload(line, random_line(rng))
        misses.append(env.read(line, identifier=index))
    env.result("pool_holder_fills_outstanding", await fills_settle(env), "fills")

    # A new super-block in the other set then takes the whole pool, and the held AW keeps it.
    taker = env.write_line(address(0x40, other_set), random_line(rng), identifier=0x20)
    await until(env, lambda: any(line in env.downstream.aw_offered for line in other_lines), 2000,
                "a write-back of the other set")
    await env.cycles(100)

    # The new super-block of the full set is refused for the pool and holds the turn.
    holder = env.write_line(address(0x40, full_set), random_line(rng), identifier=0x21)
    await until(env, lambda: pool_turn(dut) == SRC_FRONT, 2000, "the pool turn for the front-end write")

    # The growing write then takes the engine, which reserves the set and waits for the pool.
    grower = env.write_line(full_lines[5], random_line(rng), identifier=0x22)
    await until(env, lambda: engine_reserves(dut, full_set), 2000, "the engine's reservation of the set")
    await env.cycles(200)
    if pool_turn(dut) != SRC_FRONT:
        env.error(f"the pool turn moved to source {pool_turn(dut)} before the pool was released,"
                  " so the case was not built")

    # Once the pool drains, the holder must give up its turn to the engine, and both writes finish.
    start_cycle = env.cycle
    env.hold_downstream(["aw", "r"], held=False)
    await env.wait([taker, holder, grower], limit=HOLDER_RELEASE_BOUND)
    env.result("pool_holder_in_reserved_set", env.cycle - start_cycle, "cycles")
    await env.wait(misses)
    await env.read_back(full_lines + other_lines + [t.request.line for t in [taker, holder] + misses])
    await finish(env)


# POOL WAITERS WHILE ONE SET COMPACTS AGAIN AND AGAIN
# The turn holder is a clean of a set that four growing writes compact one after another, so the
# clean is held while the set is reserved or locked. Every other waiter must still take its pool
# entries within the bound of the specification, which counts the cycles in which the pool holds
# its four entries. The pool count is not visible at the ports, so the test reads it inside.
SRC_MAINT = 4
POOL_FULL = 4
POOL_WAIT_FULL_CYCLES = 99 * 68  # 99 turns of at most 64 cycles with the pool full and 4 between
COMPACT_CHAIN = [(0, 2), (2, 2), (5, 2), (7, 2)]  # (super-block, line) grown from 3 segments to 4


def pool_full(dut):
    return int(dut.status.pool_avail.value) >= POOL_FULL


def set_locked(dut, set_index):
    return int(dut.status.lock_valid.value) and int(dut.status.lock_set.value) == set_index


@cocotb.test()
async def test_pool_waiters_against_repeated_compaction(dut):
    env, rng = await start(dut, watchdog=12000)
    chain_set, taker_set = 730, 740
    waiter_sets = [742, 744, 746]

    # A full set of sizes 1, 2, 3 and 2 with two holes of 2 segments, all dirty. Each of four growing
    # writes finds no run of 4 and compacts it, because every compaction leaves one segment less free.
    # From the second on, the set has fewer free segments than the line needs unless its own old run
    # counts as free, as the specification says of a line that grows.
    plan = sblock_major_plan(chain_set, 0x20, (1, 2, 3, 2))
    holes = [address(0x21, chain_set, 3), address(0x24, chain_set, 3)]
    chain = FragmentedSet(chain_set, plan, holes)
    await chain.build(env, rng)
    growing = [address(0x20 + sblock, chain_set, line) for sblock, line in COMPACT_CHAIN]
    for line in growing:
        if chain.layout.store(line, RAW_SIZE, own_free=True) != "compact":
            raise AssertionError(f"growing {line:#x} does not compact set {chain_set}")

    # Sets full of dirty two-segment lines, where a new super-block needs the whole pool.
    dirty_lines = []
    for set_index in [taker_set] + waiter_sets:
        lines = [address(0x10 + tag, set_index, line) for tag in range(8) for line in range(4)]
        await env.wait([env.write_line(line, sized_line(rng, 2), identifier=index % 4)
                        for index, line in enumerate(lines)])
        dirty_lines += lines

    # Misses with their fill data held take every fill reservation, which leaves exactly the pool.
    # With AW held, a new super-block takes the whole pool, a clean of the chain set takes the turn
    # and new super-blocks of the other sets wait behind it.
    env.hold_downstream(["aw", "r"])
    misses = []
    for index in range(16):
        line = address(0x50, 760 + index)
        env.preload(line, random_line(rng))
        misses.append(env.read(line, identifier=index))
    env.result("pool_chain_fills_outstanding", await fills_settle(env), "fills")
    taker = env.write_line(address(0x40, taker_set), random_line(rng), identifier=0x20)
    await until(env, lambda: any(line in env.downstream.aw_offered for line in dirty_lines), 2000,
                "a write-back of the taker")
    await env.cycles(50)
    await env.reg_write("MAINT_CMD", maint_command(chain_set, 0, False))
    await until(env, lambda: pool_turn(dut) == SRC_MAINT, 2000, "the pool turn for the clean")
    waiters = [env.write_line(address(0x40, set_index), random_line(rng), identifier=0x21 + index)
               for index, set_index in enumerate(waiter_sets)]
    await env.cycles(50)

    # The growing writes queue their commits, and AW is released once the first compaction holds the lock.
    compactions = await env.reg_read("CNT_COMPACTIONS")
    writes = [grow_write(env, rng, line, RAW_SIZE, identifier=0x30 + index, delay=index)
              for index, line in enumerate(growing)]
    await until(env, lambda: set_locked(dut, chain_set), 2000, "the lock of the chain set")
    released = env.cycle
    env.hold_downstream(["aw", "r"], held=False)

    # Cycles with the pool full, and turns that ended without a grant, while the writes wait.
    full_cycles = {id(write): 0 for write in waiters}
    expired = 0
    pool = dut.u_tag_pipe.u_pool
    while not all(write.done for write in waiters + writes + misses + [taker]):
        await env.cycles(1)
        if env.cycle - released > 8000:
            env.error("the writes were not answered within 8,000 cycles of the release")
            break
        expired += int(pool.turn_expire.value)
        if pool_full(dut):
            for write in waiters:
                if not write.done:
                    full_cycles[id(write)] += 1
    await env.wait_maint()
    compacted = await env.reg_read("CNT_COMPACTIONS") - compactions

    answered = [write.done_cycle - released for write in waiters]
    env.result("pool_chain_compactions", compacted, "compactions")
    env.result("pool_chain_turns_passed_on", expired, "turns")
    env.result("pool_chain_waiter_answered_max", max(answered), "cycles")
    env.result("pool_chain_waiter_full_cycles_max", max(full_cycles.values()), "cycles")
    env.log.info("waiting writes answered %s cycles after the release, growing writes %s, %d compactions",
                 answered, [write.done_cycle - released for write in writes], compacted)
    for write in waiters:
        if full_cycles[id(write)] > POOL_WAIT_FULL_CYCLES:
            env.error(f"{write.describe()} waited {full_cycles[id(write)]} cycles with the pool full,"
                      f" more than the {POOL_WAIT_FULL_CYCLES} the specification allows")
    # The growing writes may meet the slice in another order than the prediction, so the count is
    # only reported, and the case needs the set compacted more than once.
    if compacted < 2:
        env.error(f"set {chain_set} compacted {compacted} times, so the case of repeated compactions was not built")

    touched = chain.lines + dirty_lines + [write.request.line for write in waiters + misses + [taker]]
    await env.read_back(touched)
    for set_index in [chain_set, taker_set] + waiter_sets + [760 + index for index in range(16)]:
        await env.maint_set(set_index, True)
    check_memory(env, touched, "after the flush")
    await finish(env)
