import random

import cocotb

from mcc_env import MccEnv
from mcc_traffic import line_addr, line_of_size

REPACKS = ("repack_first", "repack", "repack_class_change")


async def started(dut, pages=8, **options):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=pages, **options)
    return env, rng


async def write(env, rng, page, line, size):
    """One full-line write of the given stored size, alone, so the model's order is the controller's."""
    transaction = env.write_line(line_addr(page, line), line_of_size(rng, size), identifier=line % 4)
    await env.wait([transaction])
    return transaction


def expect_repack(env, transaction, old, new):
    if transaction.case not in REPACKS or env.model.last_repack != (old, new):
        env.error(f"{transaction.describe()} was expected to repack from class {old} to {new}, the model gives"
                  f" {transaction.case} {env.model.last_repack}")


def expect_case(env, transaction, case):
    if transaction.case != case:
        env.error(f"{transaction.describe()} was expected to take the {case} case, the model gives"
                  f" {transaction.case}")


# REPACK CLASSES
async def grow_to_fall_back(dut, blocks, old, new):
    """Page 0 grows by lines of 4 segments until it leaves class old, needing class old + 1 whose list is empty."""
    env, rng = await started(dut, blocks=blocks)
    for line in range(64):
        transaction = await write(env, rng, 0, line, 4)
        if transaction.case in REPACKS and env.model.last_repack[0] == old:
            break
    expect_repack(env, transaction, old, new)
    await env.read_back([line_addr(0, other) for other in range(line + 1)])
    return env, rng


@cocotb.test()
async def test_class_zero_falls_back_to_three(dut):
    env, rng = await grow_to_fall_back(dut, (1, 0, 0, 4), 0, 3)

    # A class 3 page takes every later write in place, a zero line included
    for line, size in ((3, 1), (10, 4), (40, 2), (5, 0)):
        expect_case(env, await write(env, rng, 0, line, size), "in_place")
    await env.read_back([line_addr(0, line) for line in (3, 5, 10, 40, 41)])
    await env.finish()


@cocotb.test()
async def test_class_zero_falls_back_to_two(dut):
    env, _ = await grow_to_fall_back(dut, (1, 0, 1, 4), 0, 2)
    await env.finish()


@cocotb.test()
async def test_class_one_falls_back_to_three(dut):
    env, _ = await grow_to_fall_back(dut, (1, 1, 0, 4), 1, 3)
    await env.finish()


@cocotb.test()
async def test_class_two_shrinks_to_one(dut):
    """Lines of 2 segments fill a class 2 page, 40 of them turn zero in place, and a growing line then
    finds no inflation room and repacks into class 1."""
    env, rng = await started(dut)
    for line in range(64):
        await write(env, rng, 1, line, 2)
    if env.model.entry(1).cls != 2:
        env.error(f"page 1 is in class {env.model.entry(1).cls} after 64 lines of 2 segments, expected 2")
    for line in range(40):
        expect_case(env, await write(env, rng, 1, line, 0), "in_place")
    expect_repack(env, await write(env, rng, 1, 50, 4), 2, 1)
    await env.read_back([line_addr(1, line) for line in range(64)])
    await env.finish()


@cocotb.test()
async def test_eighth_inflation_slot(dut):
    """64 lines of 1 segment fill class 1, the first growing line moves the page to class 2, and the
    next eight take inflation slots 0 to 7. A ninth repacks in class 2."""
    env, rng = await started(dut)
    for line in range(64):
        await write(env, rng, 2, line, 1)
    expect_repack(env, await write(env, rng, 2, 0, 4), 1, 2)
    for line in range(1, 9):
        expect_case(env, await write(env, rng, 2, line, 4), "inflation")
    if env.model.entry(2).inflation_slot(8) != 7:
        env.error(f"line 8 holds inflation slot {env.model.entry(2).inflation_slot(8)}, expected 7")
    expect_repack(env, await write(env, rng, 2, 9, 4), 2, 2)
    await env.read_back([line_addr(2, line) for line in range(64)])
    await env.finish()


# FULL QUEUES
@cocotb.test()
async def test_write_queue_full_behind_held_aw(dut):
    """Reads held at AR fill the read queue, so lookups stop while 16 in-place writes to cached pages are
    compressed and wait. With AW and W held as well, releasing AR lets the writes issue one per cycle into
    the write queue until it is full. Every request completes once AW and W are released."""
    env, rng = await started(dut, pages=16, blocks=(24, 16, 16, 16))
    for page in range(16):
        await write(env, rng, page, 0, 4)
        await write(env, rng, page, 1, 4)
    await env.settle()
    env.hold_downstream(["ar", "aw", "w"])
    reads = [env.read(line_addr(page, 1), identifier=4 + page % 4) for page in range(8)]
    await env.cycles(50)
    writes = [env.write_line(line_addr(page, 0), line_of_size(rng, 3), identifier=page % 4) for page in range(16)]
    await env.cycles(200)
    env.hold_downstream(["ar"], held=False)
    await env.cycles(200)
    env.hold_downstream(["aw", "w"], held=False)
    await env.wait(reads + writes)
    for transaction in writes:
        expect_case(env, transaction, "in_place")
    await env.read_back([line_addr(page, line) for page in range(16) for line in (0, 1)])
    await env.finish()
