"""Block allocator against the free-list rules of the specification, with a memory that reorders reads."""

import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from alloc_model import (
    BEAT_WORDS,
    CACHE_ENTRIES,
    CLASSES,
    ERR_FREE_LIST,
    ERR_PUSH_REFUSED,
    WORD_BYTES,
    Bench,
    Memory,
)

IDLE_LIMIT = 400


async def start(dut, seed, **options):
    bench = Bench(dut, seed, **options)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for cycle in range(4):
        await FallingEdge(dut.clk)
        dut.rst_n.value = int(cycle == 3)
        bench.drive()
        await ReadOnly()
    return bench


async def step(bench):
    await FallingEdge(bench.dut.clk)
    bench.drive()
    bench.flush_pulse = 0
    bench.count_wr = None
    await ReadOnly()
    bench.observe()
    bench.cycle += 1


async def load_stacks(bench, stacks):
    """Writes each list's numbers into memory and sets its count, with the controller disabled."""
    bench.enable = 0
    for cls, values in enumerate(stacks):
        bench.memory.set_words(bench.bases[cls], values)
        bench.lists[cls].stack = list(values)
        bench.count_wr = (cls, len(values))
        await step(bench)
    await step(bench)
    bench.enable = 1


async def wait_quiet(bench):
    """Waits until no transfer is in flight, no request is open and the caches no longer move."""
    quiet = 0
    for _ in range(IDLE_LIMIT):
        await step(bench)
        open_request = bench.pop_request or bench.push_request or bench.sw_request
        busy = bench.read_in_flight or bench.write_in_flight or open_request or int(bench.dut.fl_busy.value)
        quiet = 0 if busy else quiet + 1
        if quiet >= 8:
            return
    raise AssertionError("allocator did not settle")


async def pop(bench, cls, limit=IDLE_LIMIT):
    bench.pop_request = cls
    bench.pop_result = None
    for _ in range(limit):
        await step(bench)
        if bench.pop_result is not None:
            result = bench.pop_result
            bench.pop_result = None
            return result
    raise AssertionError(f"pop of class {cls} not answered")


async def engine_push(bench, cls, block):
    bench.push_request = (cls, block)
    for _ in range(IDLE_LIMIT):
        await step(bench)
        if bench.push_request is None:
            return
    raise AssertionError(f"push of {block} on class {cls} not taken")


async def sw_push(bench, cls, value):
    bench.sw_request = (cls, value)
    bench.sw_result = None
    for _ in range(IDLE_LIMIT):
        await step(bench)
        if bench.sw_result is not None:
            return bench.sw_result
    raise AssertionError(f"software push of {value:#x} on class {cls} not answered")


async def flush(bench):
    bench.flush_pulse = 1
    bench.flushing = True
    await step(bench)
    await step(bench)
    assert int(bench.dut.fl_busy.value), "FLUSH did not raise busy"
    for _ in range(IDLE_LIMIT):
        await step(bench)
        if not int(bench.dut.fl_busy.value):
            break
    else:
        raise AssertionError("FLUSH did not finish")
    bench.flushing = False
    assert not bench.read_in_flight and not bench.write_in_flight, "transfer in flight after FLUSH"


def check_lists(bench, initial=None, flushed=False):
    """Counts against the model, the memory image against the stacks, and no block twice."""
    mem_count, cached = bench.levels()
    for cls, free_list in enumerate(bench.lists):
        assert mem_count[cls] == len(free_list.stack), (
            f"class {cls}: FL_COUNT {mem_count[cls]}, model stack {len(free_list.stack)}"
        )
        assert cached[cls] == sum(free_list.cached.values()), (
            f"class {cls}: FL_CACHED {cached[cls]}, model {sum(free_list.cached.values())}"
        )
        if flushed:
            room = free_list.cap - len(free_list.stack)
            assert cached[cls] == 0 or room == 0, f"class {cls}: {cached[cls]} numbers left after FLUSH"
        for index, value in enumerate(free_list.stack):
            word = bench.memory.word(free_list.base + WORD_BYTES * index)
            assert word == value, f"class {cls}: stack word {index} holds {word:#x}, expected {value:#x}"
        held = Counter(free_list.stack) + free_list.cached
        assert max(held.values(), default=1) == 1, f"class {cls}: a block is free twice"
        if initial is not None:
            assert held == initial[cls], f"class {cls}: free blocks differ from those given"


class Blocks:
    """Fresh block numbers, aligned to their class and never reused."""

    def __init__(self):
        self.next = 0

    def take(self, cls):
        """The first number is the one the checker follows exactly, the others are multiples of 16."""
        del cls
        self.next += 1
        return 8 if self.next == 1 else self.next << 4


async def churn(bench, cycles, blocks, sw_rate=0.3, pop_rate=0.35, push_rate=0.3):
    """Pops, engine pushes and software pushes at random, with pops only where a block is cached."""
    owned = []
    for _ in range(cycles):
        free = bench.pop_request is None and bench.push_request is None
        choice = bench.rng.random()
        avail = int(bench.dut.avail.value)
        if free and choice < pop_rate and len(owned) < 8:
            cls = bench.rng.randrange(CLASSES)
            if avail >> cls:
                bench.pop_request = cls
                bench.pop_result = None
        elif free and owned and choice < pop_rate + push_rate:
            cls, block = owned.pop(bench.rng.randrange(len(owned)))
            bench.push_request = (cls, block)
        if bench.sw_request is None and bench.rng.random() < sw_rate:
            cls = bench.rng.randrange(CLASSES)
            bench.sw_request = (cls, blocks.take(cls))
        await step(bench)
        if bench.pop_result is not None:
            owned.append(bench.pop_result)
            bench.pop_result = None
    while bench.pop_request is not None or bench.sw_request is not None:
        await step(bench)
    if bench.pop_result is not None:
        owned.append(bench.pop_result)
    for cls, block in owned:
        await engine_push(bench, cls, block)


@cocotb.test()
async def test_refill_spill_boundaries(dut):
    """Stacks of every fill around a beat, refills and spills with B held back 20 to 60 cycles."""
    memory = Memory(random.Random(11), ready=0.6, r_delay=(3, 20), b_delay=(20, 60))
    bench = await start(dut, 11, memory=memory)
    blocks = Blocks()
    sizes = [[0, 1, 7, 8], [9, 15, 16, 17], [23, 24, 25, 31], [5, 8, 13, 40]]
    for round_sizes in sizes:
        stacks = [[blocks.take(cls) for _ in range(size)] for cls, size in enumerate(round_sizes)]
        for cls in range(CLASSES):
            bench.lists[cls].stack = []
            bench.lists[cls].cached = Counter()
        await load_stacks(bench, stacks)
        initial = [Counter(stack) for stack in stacks]
        await wait_quiet(bench)
        check_lists(bench, initial)

        # Fill each cache past full, so it spills on top of a partly used beat, then pop it low again.
        for cls in range(CLASSES):
            for _ in range(CACHE_ENTRIES + 3):
                block = blocks.take(cls)
                assert await sw_push(bench, cls, block) == 1, f"class {cls}: push of {block:#x} refused"
                initial[cls][block] += 1
            popped = []
            for _ in range(CACHE_ENTRIES):
                popped.append(await pop(bench, cls))
            for got, block in popped:
                await engine_push(bench, got, block)
        await churn(bench, 600, blocks, sw_rate=0.0)
        await wait_quiet(bench)
        check_lists(bench, initial)
        await flush(bench)
        check_lists(bench, initial, flushed=True)

        # The lists refill again once FLUSH ends with the controller enabled.
        bench.enable = 0
        await wait_quiet(bench)
        await flush(bench)
        check_lists(bench, initial, flushed=True)
    dut._log.info("transfers %s", dict(bench.transfers))
    assert bench.transfers["spill"] > 20 and bench.transfers["refill"] > 20
    assert not bench.errors, f"unexpected errors {bench.errors}"


@cocotb.test()
async def test_refill_waits_for_spill(dut):
    """A refill right behind a spill of the same words waits for the spill's B."""
    memory = Memory(random.Random(3), ready=1.0, r_delay=(2, 2), b_delay=(80, 80))
    bench = await start(dut, 3, memory=memory)
    blocks = Blocks()
    stacks = [[blocks.take(0) for _ in range(5)], [], [], []]
    await load_stacks(bench, stacks)
    await wait_quiet(bench)
    initial = [Counter(stack) for stack in stacks]
    for _ in range(CACHE_ENTRIES - 5):
        block = blocks.take(0)
        assert await sw_push(bench, 0, block) == 1
        initial[0][block] += 1
    for _ in range(6):
        await step(bench)
    assert bench.write_in_flight, "full cache did not spill"
    refills_before = len(bench.refill_cycles)
    popped = []
    for _ in range(CACHE_ENTRIES - BEAT_WORDS + 1):
        popped.append(await pop(bench, 0))
    assert len(bench.b_cycles) == 1 and len(bench.refill_cycles) == refills_before + 1
    assert bench.refill_cycles[-1] > bench.b_cycles[0], "refill went out before the spill's B"
    for got, block in popped:
        await engine_push(bench, got, block)
    await wait_quiet(bench)
    check_lists(bench, initial)


@cocotb.test()
async def test_push_refused(dut):
    """Software pushes too large, misaligned for the class, or past the cap are refused and logged."""
    bench = await start(dut, 5, caps=[20, 4096, 4096, 4096])
    blocks = Blocks()
    await load_stacks(bench, [[blocks.take(0) for _ in range(18)], [], [], []])
    await wait_quiet(bench)
    cases = [(1, 1 << 31, 0), (1, 0xFFFFFFFF, 0), (1, 0x2001, 0), (2, 0x2002, 0), (3, 0x2004, 0)]
    cases += [(2, 0x2004, 1), (3, 0x2008, 1), (1, (1 << 31) - 2, 1)]
    cases += [(0, blocks.take(0), 1), (0, blocks.take(0), 1), (0, blocks.take(0), 0), (0, blocks.take(0), 0)]
    for cls, value, expected in cases:
        bench.errors.clear()
        result = await sw_push(bench, cls, value)
        await step(bench)
        await step(bench)
        assert result == expected, f"class {cls} value {value:#x}: push_ok {result}, expected {expected}"
        if expected:
            assert not bench.errors, f"accepted push logged {bench.errors}"
        else:
            assert bench.errors == [(ERR_PUSH_REFUSED, value)], f"refused push of {value:#x} logged {bench.errors}"
    await wait_quiet(bench)
    check_lists(bench)


@cocotb.test()
async def test_flush(dut):
    """FLUSH spills every cached number, also partly filled beats, and stops at the cap."""
    bench = await start(dut, 7, caps=[4096, 4096, 4096, 30])
    blocks = Blocks()
    stacks = [[blocks.take(0) for _ in range(3)], [], [blocks.take(2) for _ in range(12)], [blocks.take(3) for _ in range(20)]]
    await load_stacks(bench, stacks)
    initial = [Counter(stack) for stack in stacks]
    bench.enable = 0
    for cls, count in enumerate([9, 14, 3, 7]):
        for _ in range(count):
            block = blocks.take(cls)
            assert await sw_push(bench, cls, block) == 1
            initial[cls][block] += 1
    await wait_quiet(bench)
    await flush(bench)
    check_lists(bench, initial, flushed=True)
    mem_count, cached = bench.levels()
    assert mem_count[3] == 27 and cached[3] == 0, f"class 3 after FLUSH: {mem_count[3]} + {cached[3]}"
    bench.enable = 1
    await wait_quiet(bench)
    await flush(bench)
    check_lists(bench, initial, flushed=True)

    # A FLUSH with nothing cached still raises busy for a cycle.
    await flush(bench)
    check_lists(bench, initial, flushed=True)


@cocotb.test()
async def test_transfer_errors(dut):
    """A failed refill or spill loses its numbers, logs FREE_LIST and leaves the count consistent."""
    memory = Memory(random.Random(9), ready=0.8, r_delay=(2, 6), b_delay=(2, 6))
    bench = await start(dut, 9, memory=memory)
    blocks = Blocks()
    stacks = [[blocks.take(0) for _ in range(12)], [blocks.take(1) for _ in range(3)], [], []]
    memory.read_errors.add(0)
    await load_stacks(bench, stacks)
    await wait_quiet(bench)
    assert bench.lists[0].lost == 4, f"refill error lost {bench.lists[0].lost} numbers"
    assert bench.errors == [(ERR_FREE_LIST, bench.bases[0] + 32)], f"refill error logged {bench.errors}"
    bench.errors.clear()
    check_lists(bench)

    memory.write_errors.add(1)
    for _ in range(CACHE_ENTRIES - 3):
        assert await sw_push(bench, 1, blocks.take(1)) == 1
    await wait_quiet(bench)
    assert bench.lists[1].lost == 8, f"spill error lost {bench.lists[1].lost} numbers"
    assert bench.errors == [(ERR_FREE_LIST, bench.bases[1])], f"spill error logged {bench.errors}"
    check_lists(bench)
    await churn(bench, 300, blocks)
    await wait_quiet(bench)
    check_lists(bench)


@cocotb.test()
async def test_levels(dut):
    """avail, empty, refilling and below_low follow the cache and the stack."""
    memory = Memory(random.Random(13), ready=1.0, r_delay=(30, 30), b_delay=(4, 4))
    bench = await start(dut, 13, memory=memory)
    blocks = Blocks()
    bench.low_water = [1, 2, 40, 0]
    await load_stacks(bench, [[], [blocks.take(1)], [blocks.take(2) for _ in range(9)], []])
    await step(bench)
    await step(bench)
    empty = int(bench.dut.empty.value)
    assert empty & 0b1001 == 0b1001 and empty & 0b0110 == 0, f"empty {empty:04b}"
    assert int(bench.dut.refilling.value), "refill in flight not shown"
    assert int(bench.dut.avail.value) == 0, "block shown before the refill returned"
    await wait_quiet(bench)
    assert int(bench.dut.avail.value) == 0b0110, f"avail {int(bench.dut.avail.value):04b}"
    assert not int(bench.dut.refilling.value)
    await step(bench)
    assert int(bench.dut.below_low.value) == 0b0111, f"below_low {int(bench.dut.below_low.value):04b}"
    got = await pop(bench, 0)
    assert got[0] == 1, f"pop of class 0 took class {got[0]}, the smallest with a block is 1"
    await wait_quiet(bench)
    assert int(bench.dut.empty.value) & 0b0010, "class 1 not empty after its last block"
    assert int(bench.dut.below_low.value) & 0b0010
    await engine_push(bench, *got)
    await wait_quiet(bench)
    check_lists(bench)


@cocotb.test()
async def test_random(dut):
    """Random pops, engine pushes and software pushes on every list, then FLUSH."""
    memory = Memory(random.Random(21), ready=0.5, r_delay=(1, 30), b_delay=(1, 40))
    bench = await start(dut, 21, memory=memory, caps=[64, 200, 4096, 40])
    blocks = Blocks()
    stacks = [[blocks.take(cls) for _ in range(bench.rng.randrange(30))] for cls in range(CLASSES)]
    await load_stacks(bench, stacks)
    await churn(bench, 3000, blocks, sw_rate=0.15)
    await wait_quiet(bench)
    check_lists(bench)
    await flush(bench)
    check_lists(bench, flushed=True)
    refused = [error for error in bench.errors if error[0] == ERR_PUSH_REFUSED]
    assert len(refused) == len(bench.errors), f"unexpected errors {bench.errors}"
    dut._log.info("transfers %s, refused pushes %d", dict(bench.transfers), len(refused))


@cocotb.test()
async def test_engine_push_past_cap(dut):
    """An engine push onto a list that holds FL_CAP numbers, cached ones included, is dropped and logged."""
    bench = await start(dut, 15, caps=[8 + CACHE_ENTRIES, 4096, 4096, 4096])
    blocks = Blocks()
    await load_stacks(bench, [[blocks.take(0) for _ in range(8)], [], [], []])
    bench.enable = 0
    for _ in range(CACHE_ENTRIES):
        await engine_push(bench, 0, blocks.take(0))
    await wait_quiet(bench)
    mem_count, cached = bench.levels()
    assert mem_count[0] + cached[0] == bench.caps[0], f"class 0 holds {mem_count[0]} + {cached[0]}"
    dropped = blocks.take(0)
    await engine_push(bench, 0, dropped)
    for _ in range(4):
        await step(bench)
    assert bench.lists[0].dropped_pushes == [dropped], f"model dropped {bench.lists[0].dropped_pushes}"
    assert bench.errors == [(ERR_PUSH_REFUSED, dropped)], f"dropped push logged {bench.errors}"
    check_lists(bench)

    # The list holds no more than its cap, so FLUSH moves every cached number to memory.
    await flush(bench)
    mem_count, cached = bench.levels()
    assert (mem_count[0], cached[0]) == (bench.caps[0], 0), f"class 0 holds {mem_count[0]} + {cached[0]} after FLUSH"
    check_lists(bench, flushed=True)


@cocotb.test()
async def test_engine_push_cap_rule(dut):
    """Engine and software pushes meet one cap rule, also next to transfers, failed spills and cap writes."""
    memory = Memory(random.Random(37), ready=0.6, r_delay=(2, 25), b_delay=(2, 40))
    bench = await start(dut, 37, memory=memory, caps=[20, 12, 30, 9])
    blocks = Blocks()
    stacks = [[blocks.take(cls) for _ in range(size)] for cls, size in enumerate((6, 0, 17, 3))]
    await load_stacks(bench, stacks)
    for round_index in range(6):
        bench.enable = round_index % 2
        for _ in range(60):
            cls = bench.rng.randrange(CLASSES)
            choice = bench.rng.random()
            if choice < 0.05:
                memory.write_errors.add(cls)
            elif choice < 0.12:
                bench.cap_change = (cls, bench.rng.randrange(4, 40))
            elif choice < 0.3:
                bench.sw_request = (cls, blocks.take(cls))
            if bench.rng.random() < 0.6:
                await engine_push(bench, cls, blocks.take(cls))
            else:
                await step(bench)
            while bench.sw_request is not None:
                await step(bench)
        for _ in range(10):
            avail = int(dut.avail.value)
            if avail and bench.rng.random() < 0.5:
                await pop(bench, next(cls for cls in range(CLASSES) if avail >> cls & 1))
            await step(bench)
        memory.write_errors.clear()
        await wait_quiet(bench)
        check_lists(bench)

    dropped = sorted(block for free_list in bench.lists for block in free_list.dropped_pushes)
    logged = [error for error in bench.errors if error[0] == ERR_PUSH_REFUSED]
    assert {addr for _, addr in logged} >= set(dropped), f"dropped pushes {dropped} not all logged in {logged}"
    assert dropped, "no engine push met a list at its cap"
    dut._log.info("engine pushes dropped %d, errors logged %d", len(dropped), len(bench.errors))


@cocotb.test()
async def test_count_written_during_refill(dut):
    """A count written while a refill is in flight stands when the refill returns."""
    memory = Memory(random.Random(17), ready=1.0, r_delay=(30, 30), b_delay=(4, 4))
    bench = await start(dut, 17, memory=memory)
    blocks = Blocks()
    stack = [blocks.take(0) for _ in range(20)]
    await load_stacks(bench, [stack, [], [], []])
    for _ in range(200):
        await step(bench)
        if bench.read_in_flight:
            break
    assert bench.read_in_flight, "no refill started"
    bench.enable = 0
    bench.write_count(0, stack[:5])
    await step(bench)
    for _ in range(60):
        await step(bench)
    check_lists(bench)


@cocotb.test()
async def test_count_written_as_spill_is_due(dut):
    """A count written in the cycle a spill falls due holds it back, and the spill starts from the new count."""
    memory = Memory(random.Random(19), ready=1.0, r_delay=(6, 6), b_delay=(6, 6))
    bench = await start(dut, 19, memory=memory)
    blocks = Blocks()
    stack = [blocks.take(0) for _ in range(5)]
    await load_stacks(bench, [stack, [], [], []])
    bench.enable = 0
    initial = [Counter(stack), Counter(), Counter(), Counter()]

    # Old blocks fill the cache with ENABLE 0, and software adds to the stack as the spill falls due.
    for _ in range(CACHE_ENTRIES):
        block = blocks.take(0)
        await engine_push(bench, 0, block)
        initial[0][block] += 1
    added = [blocks.take(0) for _ in range(7)]
    bench.write_count(0, stack + added)
    await step(bench)
    _, cached = bench.levels()
    assert cached[0] == CACHE_ENTRIES, f"class 0: count written with {cached[0]} cached, the spill was not due"
    initial[0].update(added)
    await wait_quiet(bench)
    assert bench.transfers["spill"] == 1, f"class 0: {bench.transfers['spill']} spills of a full cache"
    check_lists(bench, initial)
    assert not bench.errors, f"unexpected errors {bench.errors}"


@cocotb.test()
async def test_count_written_as_refill_is_due(dut):
    """A count written in the cycle a refill falls due holds it back, and the refill reads the new stack."""
    memory = Memory(random.Random(31), ready=1.0, r_delay=(6, 6), b_delay=(6, 6))
    bench = await start(dut, 31, memory=memory)
    blocks = Blocks()
    await load_stacks(bench, [[], [blocks.take(1) for _ in range(20)], [], []])
    bench.enable = 0
    for _ in range(4):
        await step(bench)
    assert bench.transfers["refill"] == 0, "refill with ENABLE 0 and no waiting write"

    # A waiting write keeps refills running with ENABLE 0, and the list gets a new stack as its refill falls due.
    replaced = [blocks.take(1) for _ in range(2)]
    bench.pool_waiting = 1
    bench.write_count(1, replaced)
    await step(bench)
    await wait_quiet(bench)
    bench.pool_waiting = 0
    assert bench.transfers["refill"] == 1, f"class 1: {bench.transfers['refill']} refills of the new stack"
    check_lists(bench, [Counter(), Counter(replaced), Counter(), Counter()])
    assert not bench.errors, f"unexpected errors {bench.errors}"


@cocotb.test()
async def test_count_written_as_failed_spill_is_due(dut):
    """A spill held back by a count write and then failed gives back only its own words."""
    memory = Memory(random.Random(23), ready=1.0, r_delay=(6, 6), b_delay=(6, 6))
    bench = await start(dut, 23, memory=memory)
    blocks = Blocks()
    stack = [blocks.take(2) for _ in range(5)]
    await load_stacks(bench, [[], [], stack, []])
    bench.enable = 0
    for _ in range(CACHE_ENTRIES):
        await engine_push(bench, 2, blocks.take(2))
    memory.write_errors.add(2)
    written = stack + [blocks.take(2) for _ in range(7)]
    bench.write_count(2, written)
    await step(bench)
    _, cached = bench.levels()
    assert cached[2] == CACHE_ENTRIES, f"class 2: count written with {cached[2]} cached, the spill was not due"
    await wait_quiet(bench)
    beat = len(written) // BEAT_WORDS * BEAT_WORDS
    assert bench.lists[2].lost == beat + BEAT_WORDS - len(written), f"spill error lost {bench.lists[2].lost} numbers"
    assert bench.errors == [(ERR_FREE_LIST, bench.bases[2] + WORD_BYTES * beat)], f"spill error logged {bench.errors}"
    check_lists(bench)


@cocotb.test()
async def test_count_written_during_spill(dut):
    """A count written while a spill is in flight stands, and the spilled numbers leave the list."""
    memory = Memory(random.Random(29), ready=1.0, r_delay=(6, 6), b_delay=(30, 30))
    bench = await start(dut, 29, memory=memory)
    blocks = Blocks()
    stack = [blocks.take(3) for _ in range(5)]
    await load_stacks(bench, [[], [], [], stack])
    bench.enable = 0
    for _ in range(CACHE_ENTRIES):
        await engine_push(bench, 3, blocks.take(3))
    for _ in range(20):
        await step(bench)
        if bench.write_in_flight:
            break
    assert bench.write_in_flight, "class 3: the full cache did not spill"
    bench.write_count(3, stack)
    await step(bench)
    await wait_quiet(bench)
    assert bench.lists[3].dropped == BEAT_WORDS - len(stack), f"{bench.lists[3].dropped} numbers left the list"
    check_lists(bench)
    assert not bench.errors, f"unexpected errors {bench.errors}"
