import random

import cocotb

from coo_model.axi import OKAY
from mcc_env import MccEnv
from mcc_traffic import line_addr, line_of_size, random_line, small_integer_line


async def started(dut, pages=8, **options):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=pages, **options)
    return env, rng


def expect_case(env, transaction, case):
    if getattr(transaction, "case", None) != case:
        env.error(f"{transaction.describe()} was expected to take the {case} case, the model gives"
                  f" {getattr(transaction, 'case', None)}")


async def write(env, page, line, data, identifier=0):
    transaction = env.write_line(line_addr(page, line), data, identifier)
    await env.wait([transaction])
    return transaction


def mapped(env, page):
    return env.model.entry(page)


@cocotb.test()
async def test_first_write_to_unmapped_page(dut):
    env, rng = await started(dut)
    for size in range(1, 5):
        transaction = await write(env, size, 20 + size, line_of_size(rng, size))
        expect_case(env, transaction, "repack_first")
    await env.read_back([line_addr(size, 20 + size) for size in range(1, 5)])
    await env.read_back([line_addr(size, 0) for size in range(1, 5)])
    await env.finish()


@cocotb.test()
async def test_in_place_writes(dut):
    env, rng = await started(dut)
    for line in range(24):
        env.write_line(line_addr(0, line), line_of_size(rng, 4 if line % 3 == 0 else 2))
    await env.drain()
    await env.flush_and_check()
    repacks = env.model.cnt_repacks
    start = env.cycle
    issued = []
    for line in range(24):
        for size in range(5):
            if size <= mapped(env, 0).slot[line]:
                issued.append(env.write_line(line_addr(0, line), line_of_size(rng, size), identifier=line % 4))
    await env.wait(issued)
    for transaction in issued:
        expect_case(env, transaction, "in_place")
    if env.model.cnt_repacks != repacks:
        env.error("an in-place write repacked")
    await env.settle()

    # One at a time, each in-place write and its read cover exactly the line's STORED segments
    for line in range(0, 24, 5):
        for size in range(1, 1 + mapped(env, 0).slot[line]):
            start = env.cycle
            await env.wait([env.write_line(line_addr(0, line), line_of_size(rng, size))])
            await env.wait([env.read(line_addr(0, line))])
            await env.settle()
            bursts = env.block_traffic(start)
            if [burst.kind for burst in bursts] != ["write", "read"]:
                env.error(f"page 0 line {line} size {size}: downstream line traffic {[burst.kind for burst in bursts]}")
                continue
            for burst in bursts:
                env.check_line_burst(burst, 0, line)
    await env.read_back([line_addr(0, line) for line in range(24)])
    await env.finish()


@cocotb.test()
async def test_inflation_until_exhausted(dut):
    env, rng = await started(dut)

    # Class 0 with one REP8 line packed leaves room for seven inflation slots
    await write(env, 0, 0, line_of_size(rng, 1))
    for line in range(1, 8):
        expect_case(env, await write(env, 0, line, line_of_size(rng, 1 + line % 4)), "inflation")
    await env.flush_and_check()
    transaction = await write(env, 0, 8, line_of_size(rng, 1))
    expect_case(env, transaction, "repack")

    # A class 2 page with 1,280 bytes packed takes all eight slots, and the ninth overflow repacks
    lines = [line_of_size(rng, 1) for _ in range(48)] + [small_integer_line(rng) for _ in range(16)]
    for line, data in enumerate(lines):
        env.write_line(line_addr(1, line), data, identifier=line % 2)
    await env.drain()
    await env.flush_and_check()
    entry = mapped(env, 1)
    free_inflation = 0
    for line in range(48):
        if entry.inflations == 8:
            break
        transaction = await write(env, 1, line, line_of_size(rng, 4))
        free_inflation += transaction.case == "inflation"
    await env.flush_and_check()
    entry = mapped(env, 1)
    env.log.info("page 1 after %d inflations: %s", free_inflation, entry.describe())
    grown = [line for line in range(48) if entry.inflation_slot(line) is not None]
    for line in grown[:2]:
        expect_case(env, await write(env, 1, line, line_of_size(rng, 3)), "in_place")
    overflow = next(line for line in range(48) if entry.inflation_slot(line) is None)
    transaction = await write(env, 1, overflow, line_of_size(rng, 4))
    if entry.inflations == 8:
        expect_case(env, transaction, "repack")
    await env.read_pages([0, 1])
    await env.finish()


@cocotb.test()
async def test_repack_same_class_and_class_change(dut):
    env, rng = await started(dut, blocks=(16, 16, 16, 16))
    seen = set()
    for line in range(64):
        size = (1, 2, 4)[line % 3]
        transaction = await write(env, 2, line, line_of_size(rng, size), identifier=line % 4)
        seen.add(transaction.case)
        if transaction.case.startswith("repack") and line % 8 == 0:
            await env.flush_and_check()
    for case in ("repack", "repack_class_change", "inflation"):
        if case not in seen:
            env.error(f"growing page 2 line by line never took the {case} case ({sorted(seen)})")
    if mapped(env, 2).cls != 3:
        env.error(f"page 2 ends as {mapped(env, 2).describe()}, expected class 3")
    await env.read_pages([2])
    await env.finish()


@cocotb.test()
async def test_m1_small_integer_page_packs_to_2k(dut):
    env, rng = await started(dut)
    lines = [small_integer_line(rng) for _ in range(64)]
    await env.wait([env.write_line(line_addr(3, line), data, identifier=line % 8) for line, data in enumerate(lines)])
    # Every line takes 2 segments, so whatever order the lines are placed in, the page ends with all 128
    # segments packed into exactly 2 KiB
    await env.flush_and_check()
    packed = env.page_entry(3)
    if packed.cls != 2 or packed.packed_bytes != 2048 or packed.inflations:
        env.error(f"64 small-integer lines are held as {packed.describe()}, expected 2,048 B packed in class 2")
    big = line_of_size(rng, 4)
    await write(env, 3, 0, big)
    await write(env, 3, 0, lines[0])
    env.log.info("small-integer page after a RAW line: %s", mapped(env, 3).describe())
    await env.read_pages([3])
    await env.finish()


@cocotb.test()
async def test_class3_page(dut):
    env, rng = await started(dut)
    await env.wait([env.write_line(line_addr(4, line), random_line(rng), identifier=line % 4) for line in range(40)])
    await env.flush_and_check()
    if mapped(env, 4).cls != 3:
        env.error(f"40 raw lines give {mapped(env, 4).describe()}, expected class 3")
    issued = []
    for line in range(64):
        issued.append(env.write_line(line_addr(4, line), line_of_size(rng, line % 5), identifier=line % 4))
    await env.wait(issued)
    for transaction in issued:
        expect_case(env, transaction, "in_place")
    await env.read_pages([4])
    await env.finish()


@cocotb.test()
async def test_larger_class_when_needed_class_empty(dut):
    env, rng = await started(dut, blocks=(1, 1, 2, 1))
    for page, size, cls in ((0, 1, 0), (1, 1, 1), (2, 1, 2), (3, 2, 2), (5, 2, 3)):
        transaction = await write(env, page, 0, line_of_size(rng, size))
        if mapped(env, page).cls != cls or transaction.resp != [OKAY]:
            env.error(f"page {page} is {mapped(env, page).describe()} after {transaction.resp}, expected class {cls}"
                      f" as the smaller lists run empty")
    await env.read_back([line_addr(page) for page in (0, 1, 2, 3, 5)])
    await env.finish()


@cocotb.test()
async def test_repack_to_smaller_class(dut):
    env, rng = await started(dut)
    for page, first, size in ((0, 40, 1), (1, 48, 2)):
        await env.wait([env.write_line(line_addr(page, line), line_of_size(rng, size), identifier=line % 4)
                        for line in range(first)])
        await env.flush_and_check()
        old = mapped(env, page).cls

        # Most lines turn zero in place, so the next overflow packs into a smaller class
        await env.wait([env.write_line(line_addr(page, line), bytes(64), identifier=line % 4)
                        for line in range(4, first)])
        for line in range(first, 64):
            transaction = await write(env, page, line, line_of_size(rng, 4))
            if transaction.case.startswith("repack"):
                break
        if mapped(env, page).cls >= old:
            env.error(f"page {page} repacked from class {old} into {mapped(env, page).describe()}, expected a"
                      f" smaller class")
        await env.read_pages([page])
    await env.finish()


@cocotb.test()
async def test_requests_wait_for_repack(dut):
    env, rng = await started(dut)
    for line in range(32):
        env.write_line(line_addr(6, line), line_of_size(rng, 2), identifier=line % 4)
    await env.drain()
    await env.flush_and_check()

    # The overflow is followed at once by reads and writes of other lines of the page
    issued = [env.write_line(line_addr(6, 40), line_of_size(rng, 4), identifier=7)]
    for index in range(24):
        line = rng.randrange(64)
        if index % 3 == 2:
            issued.append(env.write_line(line_addr(6, line), line_of_size(rng, rng.randrange(5)), identifier=index % 5))
        else:
            issued.append(env.read(line_addr(6, line), identifier=index % 5))
    await env.wait(issued)
    await env.read_pages([6])
    await env.finish()


@cocotb.test()
async def test_two_overflowing_writes_to_one_page(dut):
    env, rng = await started(dut)
    for line in range(32):
        env.write_line(line_addr(7, line), line_of_size(rng, 1))
    await env.drain()
    await env.flush_and_check()
    for gap in (0, 1, 3):
        issued = [env.write_line(line_addr(7, 40 + gap), line_of_size(rng, 4), identifier=1)]
        issued.append(env.write_line(line_addr(7, 50 + gap), line_of_size(rng, 4), identifier=2, delay=gap))
        issued.append(env.write_line(line_addr(2, gap), line_of_size(rng, 4), identifier=3, delay=gap))
        await env.wait(issued)
        await env.flush_and_check()
    await env.read_pages([7, 2])
    await env.finish()
