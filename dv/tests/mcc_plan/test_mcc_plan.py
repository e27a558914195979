import copy
import random

import cocotb

from coo_model.axi import BEAT_BYTES, DECERR, INCR, OKAY, SLVERR, WRAP, Burst, lane_strobes
from coo_model.mcc import (CMD_FLUSH, CMD_FORMAT, COMP_EN, ENABLE, ENTRY_BYTES, ERR_OVERFLOW, ERR_VALID, IRQ_ERROR,
                           IRQ_POOL_EMPTY, STATUS_REPACK, TRANSFER_WORDS, LoggedError, class_register,
                           free_list_words)
from mcc_env import FL_BASE, MccEnv, class_blocks
from mcc_traffic import UNSUPPORTED, line_addr, line_of_size, random_line, rep8_line

MD_SETS = 128  # metadata cache sets, from the controller's package
MD_WAYS = 4
MD_MSHRS = 8
WRITEBACK_SLOTS = 4


async def started(dut, pages=16, **options):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=pages, **options)
    return env, rng


def expect_case(env, transaction, case):
    if getattr(transaction, "case", None) != case:
        env.error(f"{transaction.describe()} was expected to take the {case} case, the model gives"
                  f" {getattr(transaction, 'case', None)}")


def expect_resp(env, transaction, resp):
    if not transaction.resp or any(value != resp for value in transaction.resp):
        env.error(f"{transaction.describe()} got {transaction.resp}, expected all {resp}")


async def write(env, page, line, data, identifier=0, case=None):
    transaction = env.write_line(line_addr(page, line), data, identifier)
    await env.wait([transaction])
    if case is not None:
        expect_case(env, transaction, case)
    return transaction


async def write_sizes(env, rng, page, sizes, first=0, case=None):
    """Write lines first, first + 1 and so on, one at a time, with the given stored sizes."""
    done = []
    for index, size in enumerate(sizes):
        done.append(await write(env, page, first + index, line_of_size(rng, size), case=case))
    return done


def predicted_case(env, request, beats):
    model = copy.deepcopy(env.model)
    model.faults.clear()
    model.write(request, beats)
    return model.outcomes[-1][1]


def random_partial(rng, addr):
    """A partial write of the line at addr: a narrow beat, a strobed beat or a strobed 2-beat burst."""
    shape = rng.randrange(3)
    if shape == 0:
        size = rng.randrange(5)
        offset = rng.randrange(64) >> size << size
        request = Burst(addr + offset, 0, size, INCR)
        return request, [(rng.getrandbits(256), lane_strobes(request, 0))]
    if shape == 1:
        request = Burst(addr + 32 * rng.randrange(2), 0, 5, rng.choice((INCR, WRAP)))
        return request, [(rng.getrandbits(256), rng.getrandbits(32) | 1)]
    request = Burst(addr, 1, 5, INCR)
    return request, [(rng.getrandbits(256), rng.getrandbits(32)), (rng.getrandbits(256), rng.getrandbits(32) | 1)]


async def partial_write_taking(env, rng, page, line, case, zero=False):
    """Find a partial write of the line that the model places by the case, and perform it."""
    for _ in range(400):
        request, beats = random_partial(rng, line_addr(page, line))
        if zero:
            beats = [(0, strobes) for _, strobes in beats]
        if beats[-1][1] == (1 << 32) - 1 and request.len == 1 and beats[0][1] == (1 << 32) - 1:
            continue
        if predicted_case(env, request, beats) == case:
            transaction = env.write(request.addr, beats, length=request.len, size=request.size,
                                    burst=request.burst)
            await env.wait([transaction])
            expect_case(env, transaction, case)
            if getattr(transaction, "full", None):
                env.error(f"{transaction.describe()} was meant to be a partial write")
            return transaction
    env.error(f"no partial write of page {page} line {line} takes the {case} case")
    return None


# PLACEMENT
@cocotb.test()
async def test_zero_line_and_unmapped_page(dut):
    env, rng = await started(dut)

    # Unmapped page, no block traffic
    start = env.cycle
    await env.wait([env.read(line_addr(0, line), identifier=line % 4) for line in (0, 17, 40, 63)])
    await write(env, 0, 5, bytes(64), case="zero_unmapped")
    await write(env, 0, 6, bytes(64), case="zero_unmapped")
    await env.settle()
    if env.block_traffic(start):
        env.error(f"an unmapped page took block traffic: {env.block_traffic(start)}")
    await env.check_registers()

    # Zero line of a mapped page
    await write(env, 1, 0, line_of_size(rng, 2), case="repack_first")
    await env.settle()
    start = env.cycle
    await write(env, 1, 0, bytes(64), case="in_place")
    await env.wait([env.read(line_addr(1, 0)), env.read(line_addr(1, 9), identifier=1)])
    await env.settle()
    if env.block_traffic(start):
        env.error(f"a zero line of a mapped page took block traffic: {env.block_traffic(start)}")
    await write(env, 1, 0, line_of_size(rng, 1), case="in_place")
    await env.read_back([line_addr(1, line) for line in range(4)])
    await env.finish()


@cocotb.test()
async def test_in_place_same_and_smaller_size(dut):
    env, rng = await started(dut)
    await write(env, 2, 0, line_of_size(rng, 3), case="repack_first")
    await env.flush_and_check()

    # Slot size and smaller
    for size in (3, 2, 1, 0, 3):
        start = env.cycle
        await write(env, 2, 0, line_of_size(rng, size), case="in_place")
        await env.wait([env.read(line_addr(2, 0))])
        await env.settle()
        bursts = env.block_traffic(start)
        if [burst.kind for burst in bursts] != (["write", "read"] if size else []):
            env.error(f"size {size} in a slot of 3: line traffic {[burst.kind for burst in bursts]}")
            continue
        for burst in bursts:
            env.check_line_burst(burst, 2, 0)
    if env.model.entry(2).slot[0] != 3:
        env.error(f"page 2 line 0 has slot {env.model.entry(2).slot[0]} after in-place writes")
    await env.finish()


@cocotb.test()
async def test_inflation_slot_taken_reused_and_exhausted(dut):
    env, rng = await started(dut)
    await write(env, 3, 0, line_of_size(rng, 1), case="repack_first")

    # Growth into slot 0, then reuse
    await write(env, 3, 0, line_of_size(rng, 4), case="inflation")
    for size in (1, 0, 3, 4):
        await write(env, 3, 0, line_of_size(rng, size), case="in_place")
    await env.flush_and_check()
    if env.page_entry(3).inflation_slot(0) != 0:
        env.error(f"page 3 is {env.page_entry(3).describe()}, expected line 0 in inflation slot 0")

    # Room runs out after seven slots
    await write_sizes(env, rng, 3, [2, 4, 1, 3, 4, 2], first=1, case="inflation")
    await env.flush_and_check()
    await write(env, 3, 7, line_of_size(rng, 1), case="repack")
    await env.read_pages([3])
    await env.finish()


@cocotb.test()
async def test_raw_lines(dut):
    env, rng = await started(dut, compression=False)

    # Compression off
    await write(env, 4, 0, bytes(64), case="repack_first")
    await write(env, 4, 1, rep8_line(rng), case="inflation")
    await env.flush_and_check()
    if env.page_entry(4).stored[:2] != [4, 4]:
        env.error(f"page 4 with compression off is {env.page_entry(4).describe()}")

    # Compression on again
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await write(env, 4, 2, rep8_line(rng), case="inflation")
    await write(env, 5, 0, random_line(rng), case="repack_first")
    await env.read_back([line_addr(4, line) for line in range(3)] + [line_addr(5, 0)])
    await env.finish()


@cocotb.test()
async def test_partial_writes_in_every_case(dut):
    env, rng = await started(dut)

    await partial_write_taking(env, rng, 6, 0, "zero_unmapped", zero=True)
    await partial_write_taking(env, rng, 6, 1, "repack_first")

    # In place and inflation
    await write(env, 7, 0, random_line(rng), case="repack_first")
    await write(env, 7, 1, rep8_line(rng), case="inflation")
    await partial_write_taking(env, rng, 7, 0, "in_place")
    await write(env, 8, 0, rep8_line(rng), case="repack_first")
    await partial_write_taking(env, rng, 8, 0, "inflation")
    await partial_write_taking(env, rng, 8, 0, "in_place")

    # Repack with no slot left
    await write(env, 9, 0, line_of_size(rng, 1), case="repack_first")
    await write_sizes(env, rng, 9, [1] * 7, first=1, case="inflation")
    await partial_write_taking(env, rng, 9, 8, "repack")

    # Class 3 in place
    for line in range(40):
        await write(env, 10, line, random_line(rng))
    if env.model.entry(10).cls != 3:
        env.error(f"40 raw lines give {env.model.entry(10).describe()}, expected class 3")
    for line in (0, 39, 50):
        await partial_write_taking(env, rng, 10, line, "in_place")
    await env.read_pages([6, 7, 8, 9, 10])
    await env.finish()


# CLASS CHANGES
@cocotb.test()
async def test_repack_class_changes(dut):
    env, rng = await started(dut, blocks=(16, 16, 16, 16))
    seen = []

    async def overflow(page, line, size, old, new):
        transaction = await write(env, page, line, line_of_size(rng, size))
        expect_case(env, transaction, "repack" if old == new else "repack_class_change")
        if env.model.last_repack != (old, new):
            env.error(f"page {page} line {line}: repack {env.model.last_repack}, expected {old} to {new}")
        seen.append((old, new))
        await env.flush_and_check()

    # Page 0 from class 0 to 3
    await write(env, 0, 0, line_of_size(rng, 1), case="repack_first")
    await write_sizes(env, rng, 0, [1] * 7, first=1, case="inflation")
    await overflow(0, 8, 1, 0, 0)
    await write_sizes(env, rng, 0, [4] * 5, first=9, case="inflation")
    await overflow(0, 14, 4, 0, 1)
    await write_sizes(env, rng, 0, [1] * 7, first=15, case="inflation")
    await overflow(0, 22, 1, 1, 1)
    await write_sizes(env, rng, 0, [4] * 5, first=23, case="inflation")
    await overflow(0, 28, 4, 1, 2)

    # Slots run out by count in class 2
    await write_sizes(env, rng, 0, [4] * 8, first=29, case="inflation")
    await overflow(0, 37, 4, 2, 2)
    await write_sizes(env, rng, 0, [4] * 6, first=38, case="inflation")
    await overflow(0, 44, 4, 2, 3)

    # Page 1 back to class 0
    await write(env, 1, 0, line_of_size(rng, 1), case="repack_first")
    await write_sizes(env, rng, 1, [4] * 7, first=1, case="inflation")
    await overflow(1, 8, 4, 0, 1)
    await write_sizes(env, rng, 1, [0] * 8, first=1, case="in_place")
    await write_sizes(env, rng, 1, [1] * 7, first=9, case="inflation")
    await overflow(1, 16, 1, 1, 0)

    # Pages 2 and 3 down to classes 1 and 0
    for page, zeroed, new in ((2, range(9, 17), 1), (3, range(1, 17), 0)):
        await write(env, page, 0, line_of_size(rng, 1), case="repack_first")
        await write_sizes(env, rng, page, [4] * 7, first=1, case="inflation")
        await overflow(page, 8, 4, 0, 1)
        await write_sizes(env, rng, page, [4] * 7, first=9, case="inflation")
        await overflow(page, 16, 4, 1, 2)
        for line in zeroed:
            await write(env, page, line, bytes(64), case="in_place")
        await write_sizes(env, rng, page, [1] * 8, first=17, case="inflation")
        await overflow(page, 25, 1, 2, new)

    env.log.info("class changes: %s", seen)
    await env.read_pages([0, 1, 2, 3])
    await env.finish()


@cocotb.test()
async def test_repack_to_larger_class_when_lists_are_empty(dut):
    # Every list starts empty and is given exactly the blocks each step needs, so each repack
    # finds its needed class and the classes between empty.
    env, rng = await started(dut, blocks=(0, 0, 0, 0), spare=16)
    given = [0] * 4

    async def give(cls):
        await env.give_blocks(cls, 1, first=given[cls])
        given[cls] += 1

    async def first_write(page, cls):
        await write(env, page, 0, line_of_size(rng, 1), case="repack_first")
        if env.model.last_repack != (None, cls):
            env.error(f"page {page} was mapped as {env.model.last_repack}, expected class {cls}")

    async def overflow(page, line, old, new):
        transaction = await write(env, page, line, line_of_size(rng, 1))
        expect_case(env, transaction, "repack_class_change")
        if env.model.last_repack != (old, new):
            env.error(f"page {page}: repack {env.model.last_repack}, expected {old} to {new}")
        await env.flush_and_check()

    await give(0)
    await first_write(0, 0)
    await write_sizes(env, rng, 0, [1] * 7, first=1, case="inflation")
    await give(2)
    await overflow(0, 8, 0, 2)

    await first_write(1, 0)
    await write_sizes(env, rng, 1, [1] * 7, first=1, case="inflation")
    await give(3)
    await overflow(1, 8, 0, 3)

    await first_write(2, 0)
    for cls in (1, 2, 3):
        await give(cls)
        await first_write(2 + cls, cls)

    # Page 3 took class 1 with one line, so its eight slots run out by count
    await write_sizes(env, rng, 3, [1] * 8, first=1, case="inflation")
    await give(3)
    await overflow(3, 9, 1, 3)
    await env.read_pages([0, 1, 3])
    await env.finish()


# UPSTREAM ERRORS
@cocotb.test()
async def test_unsupported_disabled_and_out_of_range(dut):
    env, rng = await started(dut, pages=8)
    await write(env, 1, 0, line_of_size(rng, 2))
    await env.settle()
    start = env.cycle

    # Unsupported shapes, in range or not
    issued = []
    for page in (1, 8, 200):
        for offset, length, size, burst in UNSUPPORTED:
            addr = line_addr(page, 3) + offset
            issued.append(env.read(addr, identifier=2, length=length, size=size, burst=burst))
            beats = [(rng.getrandbits(256), (1 << 32) - 1) for _ in range(length + 1)]
            issued.append(env.write(addr, beats, identifier=3, length=length, size=size, burst=burst))
    await env.wait(issued)
    for transaction in issued:
        expect_resp(env, transaction, SLVERR)

    # Pages at or above PAGE_COUNT
    issued = [env.read(line_addr(page, 1)) for page in (8, 9, 1 << 20)]
    issued += [env.write_line(line_addr(page, 1), random_line(rng)) for page in (8, (1 << 28) - 1)]
    await env.wait(issued)
    for transaction in issued:
        expect_resp(env, transaction, DECERR)

    # ENABLE at 0
    await env.reg_write("CTRL", COMP_EN)
    issued = [env.read(line_addr(page, 0)) for page in (1, 8)]
    issued += [env.write_line(line_addr(page, 0), random_line(rng)) for page in (1, 8)]
    issued.append(env.write_partial(line_addr(1, 0) + 8, 0x55 << 64, size=3))
    await env.wait(issued)
    for transaction in issued:
        expect_resp(env, transaction, SLVERR)
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.settle()
    if env.block_traffic(start):
        env.error(f"refused requests reached a block: {env.block_traffic(start)}")
    await env.read_back([line_addr(1, 0)])
    await env.finish()


@cocotb.test()
async def test_enable_cleared_with_requests_open(dut):
    env, rng = await started(dut)
    await write_sizes(env, rng, 1, [2, 3, 4])
    await env.flush_and_check()

    # Requests accepted before ENABLE falls are performed, later ones get SLVERR
    env.hold_downstream(["ar"])
    before = [env.read(line_addr(1, line), identifier=line) for line in range(3)]
    before.append(env.write_partial(line_addr(1, 0) + 8, 0x42 << 64, identifier=4, size=3))
    await env.cycles(50)
    if any(transaction.handshake_cycle is None for transaction in before):
        env.error("requests to a cached page were not accepted with only the downstream AR held")
    await env.reg_write("CTRL", COMP_EN)
    after = [env.read(line_addr(1, 1), identifier=5), env.write_line(line_addr(1, 5), random_line(rng), 6),
             env.write_partial(line_addr(1, 2) + 4, 0x17 << 32, identifier=7, size=2)]
    await env.cycles(50)
    env.hold_downstream(["ar"], held=False)
    await env.wait(before + after)
    for transaction in before:
        expect_resp(env, transaction, OKAY)
    for transaction in after:
        expect_resp(env, transaction, SLVERR)
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.read_back([line_addr(1, line) for line in range(6)])
    await env.finish()


@cocotb.test()
async def test_apb_refusals(dut):
    env, rng = await started(dut, pages=2048)

    # Unmapped offsets, registers while enabled
    for offset in (0x034, 0x0B0, 0x0FC, 0x11C, 0x180, 0x224, 0xFFC):
        await env.reg_write(offset, 1)
        await env.reg_read(offset)
    for name in ("MD_BASE_LO", "MD_BASE_HI", "PAGE_COUNT", "FL_BASE_LO1", "FL_BASE_HI2", "FL_CAP3", "FL_COUNT0"):
        await env.reg_write(name, 0x40, apply=name != "FL_COUNT0")
    await env.check_registers()

    # Writes during FORMAT
    await env.reg_write("CTRL", COMP_EN)
    await env.reg_write("CMD", CMD_FORMAT)
    await env.reg_write("CMD", CMD_FLUSH)
    await env.reg_write("PAGE_COUNT", 9)
    await env.wait_idle()
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.finish()


# DOWNSTREAM ERRORS
@cocotb.test()
async def test_data_read_error(dut):
    env, rng = await started(dut)
    await env.reg_write("IRQ_ENABLE", IRQ_ERROR)
    await write_sizes(env, rng, 1, [2, 4, 3, 1, 2, 3])
    await env.flush_and_check()
    low, high = env.line_range(1, 4)
    fault = env.inject("read", low & ~31, high)
    env.model.faults.add(("data_read", 1, 4))
    read = env.read(line_addr(1, 4), identifier=2)
    await env.wait([read])
    expect_resp(env, read, SLVERR)
    await env.check_registers()
    await env.clear_error_log()

    # A partial write reads the line first, so it fails and is not applied
    env.model.faults.add(("data_read", 1, 4))
    partial = env.write_partial(line_addr(1, 4) + 16, 0x77 << 128, size=0)
    await env.wait([partial])
    expect_resp(env, partial, SLVERR)
    await env.check_registers()
    env.require_hits(fault)
    env.clear_faults()
    await env.clear_error_log()
    await env.read_back([line_addr(1, line) for line in range(6)])
    await env.finish()


@cocotb.test()
async def test_data_write_error(dut):
    env, rng = await started(dut)
    await write_sizes(env, rng, 2, [3, 3])
    await env.flush_and_check()

    # In place
    low, high = env.line_range(2, 0)
    fault = env.inject("write", low & ~31, (high + 31) & ~31)
    env.model.faults.add(("data_write", 2, 0))
    failed = env.write_line(line_addr(2, 0), line_of_size(rng, 2))
    await env.wait([failed])
    expect_resp(env, failed, SLVERR)
    await env.check_registers()
    env.require_hits(fault)
    env.clear_faults()
    await env.clear_error_log()

    # Into a new inflation slot
    data = random_line(rng)
    case, entry = env.predict(line_addr(2, 2), data)
    if case != "inflation":
        env.error(f"a RAW write to page 2 line 2 takes the {case} case")
    fault = env.inject("write", entry.address(2), entry.address(2) + 64)
    env.model.faults.add(("data_write", 2, 2))
    failed = env.write_line(line_addr(2, 2), data)
    await env.wait([failed])
    expect_resp(env, failed, SLVERR)
    await env.check_registers()
    env.require_hits(fault)
    env.clear_faults()
    await env.clear_error_log()

    # Both lines are undefined until written again, so the image check skips them before that
    await env.flush_and_check()
    await write(env, 2, 0, line_of_size(rng, 1))
    await write(env, 2, 2, line_of_size(rng, 4), case="in_place")
    await env.read_back([line_addr(2, line) for line in range(3)])
    await env.finish()


@cocotb.test()
async def test_md_fill_error_answers_every_waiter(dut):
    env, rng = await started(dut)
    await write_sizes(env, rng, 3, [1, 2, 3, 4])
    await env.flush_and_check()
    await env.reset()
    await env.setup_again()

    # A read, a write and a partial write wait on one fill, held at the AR, which then fails
    page = 3
    entry = env.model.md_base + ENTRY_BYTES * page
    fault = env.inject("read", entry, entry + ENTRY_BYTES, count=1)
    waiters = []

    def keep_failing(transaction):
        if transaction.request.addr >> 12 == page and len(waiters) < 3:
            waiters.append(transaction)
            env.model.faults.add(("md_fill", page))

    env.model.faults.add(("md_fill", page))
    env.extra_handshake = keep_failing
    env.hold_downstream(["ar"])
    issued = [env.read(line_addr(page, 1), identifier=1), env.write_line(line_addr(page, 2), random_line(rng), 2),
              env.write_partial(line_addr(page, 0) + 4, 0x3C << 32, identifier=3, size=2)]
    await env.cycles(100)
    env.hold_downstream(["ar"], held=False)
    await env.wait(issued)
    env.extra_handshake = None
    env.model.faults.clear()
    for transaction in issued:
        expect_resp(env, transaction, SLVERR)

    # One fill failed, so one error is logged
    del env.model.errors[1:]
    await env.check_registers()
    env.require_hits(fault)
    env.clear_faults()
    await env.clear_error_log()
    await env.read_back([line_addr(page, line) for line in range(4)])
    await env.finish()


@cocotb.test()
async def test_md_writeback_error_in_flush_and_format(dut):
    env, rng = await started(dut)
    await write_sizes(env, rng, 4, [2] * 4)
    await write_sizes(env, rng, 5, [1] * 2)
    await env.flush_and_check()
    older = env.model.entry(4).copy()

    # FLUSH: an in-place change is lost and memory keeps the older entry
    await write(env, 4, 3, line_of_size(rng, 1), case="in_place")
    entry = env.model.md_base + ENTRY_BYTES * 4
    fault = env.inject("write", entry, entry + ENTRY_BYTES)
    await env.settle()
    await env.command(CMD_FLUSH)
    env.require_hits(fault)
    env.clear_faults()
    env.model.log_error("MD_WRITEBACK", entry)
    await env.check_registers()
    await env.clear_error_log()
    if env._ram_read(entry, ENTRY_BYTES) != older.to_bytes():
        env.error(f"page 4's entry after a failed write-back is {env.page_entry(4).describe()}, expected the older"
                  f" {older.describe()}")

    # FORMAT: page 5 keeps its mapped entry in memory, every other page is unmapped
    page5 = env.model.entry(5).copy()
    lines5 = {addr: env.model.lines[addr] for addr in (line_addr(5, 0), line_addr(5, 1))}
    payloads5 = {addr: env.model.payloads[addr] for addr in lines5}
    entry = env.model.md_base + ENTRY_BYTES * 5
    fault = env.inject("write", entry, entry + ENTRY_BYTES)
    await env.reg_write("CTRL", COMP_EN)
    await env.command(CMD_FORMAT)
    env.require_hits(fault)
    env.clear_faults()
    env.model.log_error("MD_WRITEBACK", entry)
    await env.check_registers()
    await env.clear_error_log()
    env.model.pages[5] = page5
    env.model.lines.update(lines5)
    env.model.payloads.update(payloads5)
    await env.flush_and_check()
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.read_back([line_addr(4, 0)])
    await env.finish()


@cocotb.test()
async def test_md_writeback_error_on_eviction(dut):
    set_pages = [MD_SETS * index for index in range(MD_WAYS + 1)]
    env, rng = await started(dut, pages=set_pages[-1] + 1)
    page = set_pages[0]
    await write_sizes(env, rng, page, [3, 3, 3, 3])
    await env.flush_and_check()
    older = env.model.entry(page).copy()

    # An in-place write makes the entry dirty, and four other pages of its set evict it
    await write(env, page, 2, line_of_size(rng, 1), case="in_place")
    entry = env.model.md_base + ENTRY_BYTES * page
    fault = env.inject("write", entry, entry + ENTRY_BYTES)
    await env.wait([env.read(line_addr(other, 0)) for other in set_pages[1:]])
    await env.settle()
    env.require_hits(fault)
    env.clear_faults()
    env.model.log_error("MD_WRITEBACK", entry)
    await env.check_registers()
    await env.clear_error_log()

    # Memory keeps the older entry, whose line 2 no longer matches the block, so the page is not read
    if env._ram_read(entry, ENTRY_BYTES) != older.to_bytes():
        env.error(f"page {page}'s entry after a failed write-back is {env.page_entry(page).describe()}, expected"
                  f" the older {older.describe()}")
    env.model.pages[page] = older
    env.model.undefined.add(line_addr(page, 2))
    env.model.payloads[line_addr(page, 2)] = (older.stored[2], None)
    await env.finish()


def overflowing_line(env, rng, page, lines):
    for line in lines:
        data = random_line(rng)
        case, entry = env.predict(line_addr(page, line), data)
        if case in ("repack", "repack_class_change"):
            return line, data, entry
    raise RuntimeError(f"no write to page {page} repacks")


@cocotb.test()
async def test_repack_read_and_write_errors(dut):
    env, rng = await started(dut)
    for page in (5, 6):
        await env.wait([env.write_line(line_addr(page, line), line_of_size(rng, 4), identifier=line % 4)
                        for line in range(16)])
    await env.flush_and_check()

    # A gather read fails
    line, data, _ = overflowing_line(env, rng, 5, range(16, 64))
    low, high = env.line_range(5, 7)
    fault = env.inject("read", low & ~31, high)
    env.model.faults.add(("repack_read", 5, None))
    failed = env.write_line(line_addr(5, line), data)
    await env.wait([failed])
    expect_resp(env, failed, SLVERR)
    env.model.errors[-1] = LoggedError("REPACK_READ", (low & ~31, high))
    await env.check_registers()
    env.require_hits(fault)
    env.clear_faults()
    await env.clear_error_log()
    await env.read_pages([5])
    await env.flush_and_check()

    # A write-out fails on whichever free block is taken
    line, data, entry = overflowing_line(env, rng, 6, range(16, 64))
    faults = [env.inject("write", low, high) for low, high in env.free_block_ranges(entry.cls)]
    env.model.faults.add(("repack_write", 6, None))
    failed = env.write_line(line_addr(6, line), data)
    await env.wait([failed])
    expect_resp(env, failed, SLVERR)
    first, last = min(fault.low for fault in faults), max(fault.high for fault in faults)
    env.model.errors[-1] = LoggedError("REPACK_WRITE", (first, last))
    await env.check_registers()
    if not any(fault.hits for fault in faults):
        env.error("no write-out met an injected error")
    env.clear_faults()
    await env.clear_error_log()
    await env.read_pages([6])
    await env.flush_and_check()

    # Both overflows succeed afterwards
    for page in (5, 6):
        line, data, _ = overflowing_line(env, rng, page, range(16, 64))
        retry = env.write_line(line_addr(page, line), data)
        await env.wait([retry])
        expect_resp(env, retry, OKAY)
    await env.read_pages([5, 6])
    await env.finish()


@cocotb.test()
async def test_pool_empty(dut):
    env, rng = await started(dut, blocks=(1, 0, 0, 0), spare=4)
    await env.reg_write("IRQ_ENABLE", IRQ_POOL_EMPTY)
    await write(env, 0, 0, line_of_size(rng, 1), case="repack_first")
    await write_sizes(env, rng, 0, [1] * 7, first=1, case="inflation")

    # No block for either write
    first = env.write_partial(line_addr(1, 5) + 0x24, 0xA5 << 32, size=2)
    await env.wait([first])
    expect_resp(env, first, SLVERR)
    expect_case(env, first, "pool_empty")
    second = await write(env, 0, 8, line_of_size(rng, 1), case="pool_empty")
    expect_resp(env, second, SLVERR)
    await env.check_registers()
    await env.clear_error_log()

    # Pushes let both through
    await env.give_blocks(0, 1, first=1)
    await write(env, 0, 8, line_of_size(rng, 1), case="repack")
    await env.give_blocks(0, 1, first=2)
    await env.wait([env.write_partial(line_addr(1, 5) + 0x24, 0xA5 << 32, size=2)])
    await env.read_back([line_addr(0, line) for line in range(9)] + [line_addr(1, 5)])
    await env.finish()


@cocotb.test()
async def test_push_refused(dut):
    env, rng = await started(dut, blocks=(2, 2, 2, 2), spare=1)
    refused = [(0, 1 << 31), (0, 0xFFFFFFFF), (1, class_blocks(1, 1, 20)[0] + 1), (2, class_blocks(2, 1, 20)[0] + 2),
               (3, class_blocks(3, 1, 20)[0] + 6)]
    for cls, block in refused:
        await env.reg_write(class_register("FL_PUSH", cls), block)
        await env.check_error_log()
        await env.clear_error_log()
    for cls in range(4):
        await env.give_blocks(cls, 1, first=10)
        await env.reg_write(class_register("FL_PUSH", cls), class_blocks(cls, 1, 11)[0])
    await env.check_registers()
    await env.clear_error_log()
    await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 4)) for page in range(3)])
    await env.finish()


@cocotb.test()
async def test_old_block_dropped_on_full_list(dut):
    env, rng = await started(dut, blocks=(4, 8, 0, 0), spare=0)
    for page in range(4):
        await write(env, page, 0, line_of_size(rng, 4), case="repack_first")
    await env.flush_and_check()
    old = env.model.entry(0).block

    # Against the specification's rule, software gives class 0 four blocks more than FL_CAP0, so the
    # list is full when page 0 moves to class 1 and its old block must be dropped.
    await env.give_blocks(0, 4, first=4)
    await write_sizes(env, rng, 0, [4] * 7, first=1, case="inflation")
    await write(env, 0, 8, line_of_size(rng, 4), case="repack_class_change")
    if env.model.dropped != [(0, old)]:
        env.error(f"the model dropped {env.model.dropped}, expected class 0 block {old}")
    await env.check_registers()
    await env.read_pages([0])
    await env.finish()


@cocotb.test()
async def test_free_list_transfer_errors(dut):
    env, rng = await started(dut, pages=32, blocks=(40, 0, 0, 0), spare=32, enable=False)

    # Failed refill
    fault = env.inject("read", FL_BASE[0], FL_BASE[0] + 4 * 40, count=1)
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.settle()
    env.require_hits(fault)
    env.clear_faults()
    if fault.hits:
        addr = fault.hits[0][1]
        index = (addr - FL_BASE[0]) // 4
        words = min(TRANSFER_WORDS, 40 - index)
        env.model.lose_numbers(0, free_list_words(env._ram_read, addr, words))
        env.model.errors[-1] = LoggedError("FREE_LIST", (addr & ~31, (addr & ~31) + BEAT_BYTES))
    await env.check_registers()
    await env.clear_error_log()
    await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 1), identifier=page) for page in range(4)])
    await env.flush_and_check()

    # Failed spill
    before = set(env.model.free[0])
    fault = env.inject("write", FL_BASE[0], FL_BASE[0] + 4 * 72, count=1)
    pushed = await env.give_blocks(0, 24, first=64)
    await env.settle()
    env.require_hits(fault)
    env.clear_faults()
    ctrl = env.model.ctrl
    await env.reg_write("CTRL", ctrl & ~ENABLE)
    await env.command(CMD_FLUSH)
    counts, cached = await env.free_counts()
    await env.reg_write("CTRL", ctrl)
    words = free_list_words(env._ram_read, FL_BASE[0], counts[0])
    lost = (before | set(pushed)) - set(words)
    if cached[0] or not set(words) <= before | set(pushed) or len(words) != len(set(words)):
        env.error(f"free list 0 holds {words} after a failed spill")
    if not 1 <= len(lost) <= TRANSFER_WORDS:
        env.error(f"a failed spill lost {sorted(lost)}, expected one to eight numbers")
    env.model.lose_numbers(0, lost)

    # The memory sees the first strobed word of the beat, so the logged address may be any word of it
    addr = fault.hits[0][1] & ~31 if fault.hits else None
    env.model.errors[-1] = LoggedError("FREE_LIST", None if addr is None else (addr, addr + BEAT_BYTES))
    await env.check_registers()
    await env.clear_error_log()
    await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 1)) for page in range(4, 12)])
    await env.finish()


# ERROR LOG
@cocotb.test()
async def test_error_log_keeps_first(dut):
    env, rng = await started(dut, blocks=(2, 0, 0, 0), spare=2)
    await env.reg_write("IRQ_ENABLE", IRQ_ERROR | IRQ_POOL_EMPTY)
    await write_sizes(env, rng, 0, [3, 2])
    await env.flush_and_check()

    # A read error, then a refused push and a refused write, keep the first code and address
    low, high = env.line_range(0, 1)
    env.inject("read", low & ~31, high, count=1)
    env.model.faults.add(("data_read", 0, 1))
    read = env.read(line_addr(0, 1))
    await env.wait([read])
    expect_resp(env, read, SLVERR)
    env.clear_faults()
    await env.reg_write(class_register("FL_PUSH", 0), 1 << 31)
    await write(env, 1, 0, random_line(rng))
    await write(env, 2, 0, random_line(rng), case="pool_empty")
    info = await env.reg_read("ERR_INFO")
    if info is None or info & (ERR_VALID | ERR_OVERFLOW | 0xF) != ERR_VALID | ERR_OVERFLOW | 1:
        env.error(f"ERR_INFO reads {info}, expected DATA_READ with VALID and OVERFLOW")
    await env.check_registers()

    # Log and status bits cleared
    await env.reg_write("ERR_INFO", ERR_VALID)
    await env.check_registers()
    await env.reg_write("IRQ_STATUS", IRQ_ERROR)
    await env.check_registers()
    await env.reg_write("IRQ_STATUS", IRQ_POOL_EMPTY)
    await env.check_registers()

    # Next error logged afresh
    await write(env, 3, 0, random_line(rng), case="pool_empty")
    await env.check_registers()
    await env.clear_error_log()
    await env.finish()


# FULL QUEUES
@cocotb.test()
async def test_request_table_full(dut):
    env, rng = await started(dut)
    for page in range(4):
        await write_sizes(env, rng, page, [2, 3])
    await env.settle()

    # With the downstream AR held, reads and writes pile up until AR and AW stop taking more
    env.hold_downstream(["ar"])
    issued = []
    for index in range(60):
        page, line = index % 4, index % 2
        if index % 3 == 2:
            issued.append(env.write_line(line_addr(page, 40 + index % 8), line_of_size(rng, 1), identifier=index % 8))
        else:
            issued.append(env.read(line_addr(page, line), identifier=index % 8))
    await env.cycles(300)
    accepted = [transaction for transaction in issued if transaction.handshake_cycle is not None]
    open_now = [transaction for transaction in accepted if not transaction.on_done.is_set()]
    env.result("requests_open_with_ar_held", len(open_now), "requests")
    if len(open_now) > 32:
        env.error(f"{len(open_now)} requests accepted and open at once, more than 32")
    if len(accepted) == len(issued):
        env.error(f"all {len(issued)} requests were accepted with the downstream AR held")
    env.hold_downstream(["ar"], held=False)
    await env.wait(issued)
    await env.read_pages(range(4))
    await env.finish()


@cocotb.test()
async def test_every_mshr_busy(dut):
    pages = list(range(0, 3 * MD_MSHRS))
    env, rng = await started(dut, pages=len(pages), blocks=(32, 16, 16, 16))
    for page in pages:
        await write(env, page, page % 64, line_of_size(rng, 1 + page % 4))
    await env.flush_and_check()
    await env.reset()
    await env.setup_again()

    # Three times as many pages as MSHRs miss at once with their fills held, two requests each
    env.hold_downstream(["ar"])
    issued = []
    for page in pages:
        issued.append(env.read(line_addr(page, page % 64), identifier=page % 8))
        issued.append(env.write_partial(line_addr(page, (page + 1) % 64) + 8, 0x5A << 64, identifier=8 + page % 8,
                                        size=3))
    await env.cycles(400)
    env.hold_downstream(["ar"], held=False)
    await env.wait(issued)
    await env.settle()
    env.result("md_fills_for_pages", env.downstream.md_fills, "fills")
    if env.downstream.md_fills < len(pages):
        env.error(f"{env.downstream.md_fills} metadata fills for {len(pages)} pages")
    await env.read_back([line_addr(page, page % 64) for page in pages])
    await env.finish()


@cocotb.test()
async def test_writeback_buffer_full(dut):
    set_pages = [MD_SETS * index for index in range(3 * MD_WAYS)]
    env, rng = await started(dut, pages=set_pages[-1] + 1, blocks=(16, 4, 4, 4))
    env.watchdog = 20000
    for page in set_pages:
        await write(env, page, 0, line_of_size(rng, 1))
    await env.flush_and_check()

    # Zero writes in place make the entries dirty without block traffic, and each one past the four ways
    # of set 0 evicts a dirty entry, whose write-back waits at the held AW.
    env.hold_downstream(["aw"])
    issued = [env.write_line(line_addr(page, 0), bytes(64), identifier=index % 8)
              for index, page in enumerate(set_pages)]
    await env.cycles(2000)
    waiting = sum(not transaction.on_done.is_set() for transaction in issued)
    env.result("writes_waiting_with_aw_held", waiting, "writes")
    if not waiting:
        env.error(f"{len(issued)} dirty entries of one set were evicted with the AW held and no write waited,"
                  f" beyond {WRITEBACK_SLOTS} write-back slots")
    env.hold_downstream(["aw"], held=False)
    await env.wait(issued)
    await env.read_back([line_addr(page, 0) for page in set_pages])
    await env.finish()


@cocotb.test()
async def test_data_queues_full_with_memory_stalled(dut):
    env, rng = await started(dut)
    env.watchdog = 20000
    for page in range(4):
        await write_sizes(env, rng, page, [4] * 8)
    await env.flush_and_check()

    # Writes with W held, reads with R held
    for channel in ("w", "r"):
        env.hold_downstream([channel])
        issued = []
        for index in range(40):
            page, line = index % 4, index // 4 % 8
            if channel == "w":
                issued.append(env.write_line(line_addr(page, line), line_of_size(rng, 1 + index % 4),
                                             identifier=index % 8))
            else:
                issued.append(env.read(line_addr(page, line), identifier=index % 8))
        await env.cycles(1500)
        done = sum(transaction.on_done.is_set() for transaction in issued)
        env.result(f"done_with_{channel}_held", done, "requests")
        if done:
            env.error(f"{done} requests completed with the downstream {channel.upper()} held")
        env.hold_downstream([channel], held=False)
        await env.wait(issued)
        await env.settle()
    await env.read_pages(range(4))
    await env.finish()


@cocotb.test()
async def test_repack_busy_while_another_page_overflows(dut):
    env, rng = await started(dut)
    env.watchdog = 20000
    for page in (0, 1, 2):
        await env.wait([env.write_line(line_addr(page, line), line_of_size(rng, 4), identifier=line % 4)
                        for line in range(16)])
    await env.flush_and_check()

    # Three pages overflow together while the memory is slow, so two wait for the engine
    env.set_downstream_pauses(0.6, 8)
    issued = []
    for page in (0, 1, 2):
        line, data, _ = overflowing_line(env, rng, page, range(16, 64))
        issued.append(env.write_line(line_addr(page, line), data, identifier=page))
    repacking = 0
    while not all(transaction.on_done.is_set() for transaction in issued):
        status = await env.reg_read("STATUS", check=False)
        repacking += bool(status is not None and status & STATUS_REPACK)
        await env.cycles(4)
    env.set_downstream_pauses(0)
    for transaction in issued:
        expect_resp(env, transaction, OKAY)
    if not repacking:
        env.error("STATUS.REPACK was never read as 1 during three repacks")
    await env.read_pages([0, 1, 2])
    await env.finish()


@cocotb.test()
async def test_free_list_empty_and_refilling(dut):
    env, rng = await started(dut, pages=40, blocks=(24, 0, 0, 0), spare=8)
    await env.wait([env.read(line_addr(page, 0)) for page in range(10)])
    await env.settle()

    # The refill that the first pop asks for is held at the AR, so the cache runs dry and the next write
    # waits for the refill
    env.hold_downstream(["ar"])
    for page in range(8):
        await write(env, page, 0, line_of_size(rng, 4), case="repack_first")
    waiting = env.write_line(line_addr(8, 0), line_of_size(rng, 4))
    await env.cycles(200)
    if waiting.on_done.is_set():
        env.error("a write completed with the class 0 cache empty and its refill held")
    env.hold_downstream(["ar"], held=False)
    await env.wait([waiting])
    expect_resp(env, waiting, OKAY)

    # Every block taken, then the list refills from pushes
    await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 4)) for page in range(9, 24)])
    await write(env, 24, 0, line_of_size(rng, 4), case="pool_empty")
    await env.check_registers()
    await env.clear_error_log()
    await env.give_blocks(0, 8, first=24)
    await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 4)) for page in range(24, 32)])
    await env.read_back([line_addr(page, 0) for page in range(32)])
    await env.finish()
