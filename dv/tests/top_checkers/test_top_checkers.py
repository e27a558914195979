"""Legal traffic aimed at single checkers of the slice."""

import random

import cocotb
from cocotb.triggers import Event

import cover_points
from coo_model.compression import RAW_SIZE
from llc_env import LlcEnv
from set_layout import FragmentedSet, sized_line
from traffic import SETS, address, write_stream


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



# INSTALLS RELEASED BY ONE IDLE ENGINE
HOLED_RUNS = 31  # 23 lines of 2 segments and 8 zero lines, the last line of super-block 7 absent
HOLE_RUNS = (1, 5, 9, 13, 17, 21, 25, 28)
GROWING_RUN = 3
RELEASE_FILLS = 14
RELEASE_FILL_LATENCY = 40
RELEASE_READ_LEADS = (44, 36, 52)  # cycles from the first read to the compacting write


async def holed_sets(env, rng, set_indices, first_tag):
    """Sets of 2-segment lines written in run order and then given holes of 2, built side by side."""
    built = []
    for set_index in set_indices:
        lines = [address(first_tag + run // 4, set_index, run % 4) for run in range(HOLED_RUNS)]
        built.append(FragmentedSet(set_index, [(line, 2) for line in lines], [lines[run] for run in HOLE_RUNS]))
    for run in range(HOLED_RUNS):
        writes = []
        for index, holed in enumerate(built):
            line = holed.lines[run]
            writes.append(env.write_line(line, sized_line(rng, 2), identifier=index))
            if holed.layout.store(line, 2) != "fit":
                raise AssertionError(f"line {line:#x} does not fit while set {holed.set_index} is built")
        await env.wait(writes)

    writes = []
    for index, holed in enumerate(built):
        for line in holed.holes:
            writes.append(env.write_line(line, bytes(64), identifier=index))
            holed.layout.store(line, 0)
    await env.wait(writes)
    await env.cycles(20)
    return built


def compacting_store(holed, line):
    if holed.layout.store(line, RAW_SIZE) != "compact":
        raise AssertionError(f"storing {line:#x} raw does not compact set {holed.set_index}")
    return line


@cocotb.test()
async def test_retry_outside_turn_released_installs(dut):
    """INSTALLs that all wait for the engine and are released by one idle cycle of it, while the front end
    holds a claim.

    Each trial builds 16 sets of 23 lines of 2 segments and 8 zero lines with holes of 2. Reads of the
    absent line of 14 of them miss one per cycle, and memory answers every fill 40 cycles after its AR
    with raw data, so each INSTALL needs a compaction. A full-line write of raw data grows a line with no
    hole beside it in the 15th set while the fills are outstanding, which keeps the engine busy while the
    INSTALLs reach it, and a second one 4 cycles later in the last set gives the front end a claim. When
    the engine goes idle the turn is the MSHR file's, and after its hand-off it passes to the front end
    while the other INSTALLs are presented again. The trials move the reads against the compacting write.
    """
    env = await LlcEnv.create(dut, seed=5, watchdog=3000)
    rng = random.Random(env.rng.random())
    first_tag = 0x300
    touched = []
    for trial, lead in enumerate(RELEASE_READ_LEADS):
        set_indices = [(40 + 64 * trial + 3 * index) % SETS for index in range(RELEASE_FILLS + 2)]
        built = await holed_sets(env, rng, set_indices, first_tag)
        busy_set, claim_set, *install_sets = built
        fills = [compacting_store(holed, address(first_tag + 7, holed.set_index, 3)) for holed in install_sets]
        for line in fills:
            env.preload(line, sized_line(rng, RAW_SIZE))
        lines = [line for holed in built for line in holed.lines] + fills
        compactions = await env.reg_read("CNT_COMPACTIONS")

        # Fills, then the compacting write and the claiming write
        env.set_memory_latency(read=(RELEASE_FILL_LATENCY, RELEASE_FILL_LATENCY))
        first = 4
        reads = [env.read(line, 16 + index, delay=first + index) for index, line in enumerate(fills)]
        busy = env.write_line(compacting_store(busy_set, busy_set.lines[GROWING_RUN]), sized_line(rng, RAW_SIZE),
                              identifier=1, delay=first + lead)
        claim = env.write_line(compacting_store(claim_set, claim_set.lines[GROWING_RUN]),
                               sized_line(rng, RAW_SIZE), identifier=2, delay=first + lead + 4)
        await env.wait(reads + [busy, claim])
        env.set_memory_latency()
        await env.read_back(lines)

        counted = await env.reg_read("CNT_COMPACTIONS") - compactions
        env.log.info("trial %d: reads accepted in cycles %d to %d, growing writes in %d and %d, fills done in %d to"
                     " %d, %d compactions", trial, reads[0].handshake_cycle, reads[-1].handshake_cycle,
                     busy.handshake_cycle, claim.handshake_cycle,
                     min(env.downstream.fill_done[line] for line in fills),
                     max(env.downstream.fill_done[line] for line in fills), counted)
        if counted != len(fills) + 2:
            env.error(f"trial {trial}: CNT_COMPACTIONS advanced by {counted}, the layouts need {len(fills) + 2}")
        touched += lines

    await env.read_back(touched)
    await env.drain()
    env.check()
    cover_points.export()


# TWO BUSY SETS WITH MAINTENANCE
BUSY_SBLOCKS = 11
BUSY_PAIRS = 4  # independent streams of two sets each, run side by side
BUSY_REQUESTS = 3000  # per stream
BUSY_READ_SHARE = 0.3
BUSY_FULL_SHARE = 0.45
BUSY_REGISTER_SHARE = 0.01
BUSY_OUTSTANDING = 64  # over all streams
BUSY_FILL_LATENCY = (20, 60)
COUNTERS = ("CNT_LINES", "CNT_SEGS", "CNT_COMPACTIONS", "CNT_COMPACT_STALL")


class RegisterTraffic:
    """Clean and flush commands and counter reads, issued one at a time in the order they were drawn."""

    def __init__(self, env):
        self.env = env
        self.queue = []
        self.commands = 0
        self.reads = 0
        self.idle = True

    async def run(self, stop):
        while not stop.is_set() or self.queue:
            if not self.queue:
                await self.env.cycles(1)
                continue
            self.idle = False
            action = self.queue.pop(0)
            if action[0] == "maint":
                _, set_index, way, flush = action
                await self.env.maint(set_index, way, flush, limit=30000)
                self.commands += 1
            else:
                await self.env.reg_read(action[1])
                self.reads += 1
            self.idle = True


async def busy_sets_stream(env, rng, registers, name, sets, requests):
    def register_action():
        if rng.random() >= BUSY_REGISTER_SHARE:
            return False
        if rng.random() < 0.5:
            registers.queue.append(("maint", rng.choice(sets), rng.randrange(8), rng.random() < 0.5))
        else:
            registers.queue.append(("read", rng.choice(COUNTERS)))
        return True

    return await write_stream(env, rng, name, sets, requests, read_share=BUSY_READ_SHARE, full_share=BUSY_FULL_SHARE,
                              tags=BUSY_SBLOCKS, outstanding=BUSY_OUTSTANDING, side=register_action)


@cocotb.test()
async def test_layout_checks_two_busy_sets(dut):
    """Random reads, full-line and strobed writes with 256 IDs on two sets of 11 super-blocks each, with
    clean and flush commands and counter reads drawn among them, and fills answered in order 20 to 60
    cycles after their AR. Several such streams run side by side on sets of their own, and every line is
    read back at the end."""
    env = await LlcEnv.create(dut, watchdog=8000)
    rng = random.Random(env.rng.random())
    registers = RegisterTraffic(env)
    stop = Event()
    worker = cocotb.start_soon(registers.run(stop))
    env.set_memory_latency(read=BUSY_FILL_LATENCY, reads_in_order=True)

    sets = rng.sample(range(SETS), 2 * BUSY_PAIRS)
    pairs = [sets[2 * index:2 * index + 2] for index in range(BUSY_PAIRS)]
    env.log.info("streams on sets %s", pairs)
    streams = [cocotb.start_soon(busy_sets_stream(env, random.Random(rng.random()), registers, f"busy_pair{index}",
                                                  pair, BUSY_REQUESTS))
               for index, pair in enumerate(pairs)]
    touched = []
    for stream in streams:
        touched += await stream
    stop.set()
    await worker
    env.set_memory_latency()

    env.log.info("%d clean and flush commands and %d counter reads", registers.commands, registers.reads)
    env.result("two_busy_sets_compactions", await env.reg_read("CNT_COMPACTIONS"), "compactions")
    await env.read_back(touched)
    await env.drain()
    env.check()
    cover_points.export()
