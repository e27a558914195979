import random

import cocotb

from coo_model.axi import OKAY, SLVERR
from coo_model.mcc import CMD_FLUSH, ENABLE, ENTRY_BYTES, IRQ_ERROR, TRANSFER_WORDS, LoggedError, free_list_words
from mcc_env import FL_BASE, MccEnv
from mcc_traffic import line_addr, line_of_size, random_line


async def started(dut, pages=16, **options):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=pages, **options)
    await env.reg_write("IRQ_ENABLE", IRQ_ERROR)
    return env, rng


async def fill_page(env, rng, page, sizes):
    await env.wait([env.write_line(line_addr(page, line), line_of_size(rng, size), identifier=line % 4)
                    for line, size in enumerate(sizes)])
    await env.flush_and_check()


def expect_resp(env, transaction, resp):
    if any(value != resp for value in transaction.resp):
        env.error(f"{transaction.describe()} got {transaction.resp}, expected all {resp}")


@cocotb.test()
async def test_data_read_error(dut):
    env, rng = await started(dut)
    await fill_page(env, rng, 1, [2, 4, 3, 1] * 4)
    low, high = env.line_range(1, 5)
    fault = env.inject("read", low & ~31, high)
    env.model.faults.add(("data_read", 1, 5))
    read = env.read(line_addr(1, 5) + 8, identifier=2)
    await env.wait([read])
    expect_resp(env, read, SLVERR)
    await env.check_registers()
    await env.clear_error_log()

    # A partial write of the line reads it first, so it fails and is not applied
    env.model.faults.add(("data_read", 1, 5))
    partial = env.write_partial(line_addr(1, 5) + 4, 0x77 << 32, size=2)
    await env.wait([partial])
    expect_resp(env, partial, SLVERR)
    await env.check_registers()
    env.require_hits(fault)
    env.clear_faults()
    await env.clear_error_log()
    await env.read_back([line_addr(1, line) for line in range(16)])
    await env.finish()


@cocotb.test()
async def test_data_write_error(dut):
    env, rng = await started(dut)
    await fill_page(env, rng, 2, [3] * 16)
    low, high = env.line_range(2, 6)
    fault = env.inject("write", low & ~31, (high + 31) & ~31)
    env.model.faults.add(("data_write", 2, 6))
    write = env.write_line(line_addr(2, 6), line_of_size(rng, 2), identifier=1)
    await env.wait([write])
    expect_resp(env, write, SLVERR)
    await env.check_registers()
    env.require_hits(fault)
    env.clear_faults()
    await env.clear_error_log()

    # The line is undefined until it is written again
    await env.wait([env.read(line_addr(2, 6)), env.write_line(line_addr(2, 6), line_of_size(rng, 2))])
    await env.read_back([line_addr(2, line) for line in range(16)])

    # A write that takes an inflation slot fails the same way and keeps the slot
    data = random_line(rng)
    case, entry = env.predict(line_addr(2, 20), data)
    if case == "inflation":
        low = entry.address(20)
        fault = env.inject("write", low, low + 64)
        env.model.faults.add(("data_write", 2, 20))
        write = env.write_line(line_addr(2, 20), data)
        await env.wait([write])
        expect_resp(env, write, SLVERR)
        await env.check_registers()
        env.require_hits(fault)
        env.clear_faults()
        await env.clear_error_log()
        await env.wait([env.write_line(line_addr(2, 20), line_of_size(rng, 3))])
    else:
        env.error(f"a RAW write to an unwritten line of page 2 takes the {case} case, so no inflation write failed")
    await env.read_back([line_addr(2, line) for line in range(24)])
    await env.finish()


@cocotb.test()
async def test_md_fill_error(dut):
    env, rng = await started(dut)
    await fill_page(env, rng, 3, [1, 2, 3, 4])
    await env.reset()
    await env.setup_again()
    await env.reg_write("IRQ_ENABLE", IRQ_ERROR)
    entry = env.model.md_base + ENTRY_BYTES * 3
    fault = env.inject("read", entry, entry + ENTRY_BYTES)
    env.model.faults.add(("md_fill", 3))
    read = env.read(line_addr(3, 1))
    await env.wait([read])
    expect_resp(env, read, SLVERR)
    await env.check_registers()
    await env.clear_error_log()
    env.model.faults.add(("md_fill", 3))
    write = env.write_line(line_addr(3, 2), line_of_size(rng, 1))
    await env.wait([write])
    expect_resp(env, write, SLVERR)
    await env.check_registers()
    env.require_hits(fault)
    env.clear_faults()
    await env.clear_error_log()
    await env.read_back([line_addr(3, line) for line in range(4)])
    await env.finish()


@cocotb.test()
async def test_md_writeback_error(dut):
    env, rng = await started(dut)
    page = 4
    await fill_page(env, rng, page, [2] * 8)
    older = env.model.entry(page).copy()

    # An in-place write changes STORED only, so the older entry in memory still owns the same block
    await env.wait([env.write_line(line_addr(page, 3), line_of_size(rng, 1))])
    entry = env.model.md_base + ENTRY_BYTES * page
    fault = env.inject("write", entry, entry + ENTRY_BYTES)
    await env.settle()
    await env.command(CMD_FLUSH)
    env.require_hits(fault)
    env.clear_faults()
    env.model.log_error("MD_WRITEBACK", entry)
    await env.check_error_log()
    await env.clear_error_log()

    # Memory keeps the older entry. After a reset only memory speaks, and line 3 is undefined.
    env.model.pages[page] = older
    env.model.undefined.add(line_addr(page, 3))
    env.model.payloads[line_addr(page, 3)] = (older.stored[3], None)
    await env.reset()
    await env.setup_again()
    await env.read_back([line_addr(page, line) for line in range(8)])
    await env.finish()


def overflowing_line(env, rng, page, lines):
    """A line of the page whose raw write repacks, with the data and the entry it leads to."""
    for line in lines:
        data = random_line(rng)
        case, entry = env.predict(line_addr(page, line), data)
        if case in ("repack", "repack_class_change"):
            return line, data, entry
    raise RuntimeError(f"no write to page {page} repacks")


@cocotb.test()
async def test_m3_repack_gather_error(dut):
    env, rng = await started(dut)
    page = 5
    await fill_page(env, rng, page, [4] * 16)
    line, data, _ = overflowing_line(env, rng, page, range(16, 64))
    low, high = env.line_range(page, 7)
    fault = env.inject("read", low & ~31, high)
    env.model.faults.add(("repack_read", page, None))
    overflow = env.write_line(line_addr(page, line), data)
    await env.wait([overflow])
    expect_resp(env, overflow, SLVERR)
    env.model.errors[-1] = LoggedError("REPACK_READ", (low & ~31, high))
    await env.check_registers()
    env.require_hits(fault)
    env.clear_faults()
    await env.clear_error_log()

    # Every line reads as before, the new block went back, and the next overflow succeeds
    await env.read_pages([page])
    await env.flush_and_check()
    retry = env.write_line(line_addr(page, line), data)
    await env.wait([retry])
    expect_resp(env, retry, OKAY)
    await env.read_pages([page])
    await env.finish()


@cocotb.test()
async def test_m3_repack_write_error(dut):
    env, rng = await started(dut)
    page = 6
    await fill_page(env, rng, page, [4] * 16)
    line, data, entry = overflowing_line(env, rng, page, range(16, 64))
    faults = [env.inject("write", low, high) for low, high in env.free_block_ranges(entry.cls)]
    env.model.faults.add(("repack_write", page, None))
    overflow = env.write_line(line_addr(page, line), data)
    await env.wait([overflow])
    expect_resp(env, overflow, SLVERR)
    first, last = min(fault.low for fault in faults), max(fault.high for fault in faults)
    env.model.errors[-1] = LoggedError("REPACK_WRITE", (first, last))
    await env.check_registers()
    if not any(fault.hits for fault in faults):
        env.error("no write-out met an injected error")
    env.clear_faults()
    await env.clear_error_log()
    await env.read_pages([page])
    await env.flush_and_check()
    retry = env.write_line(line_addr(page, line), data)
    await env.wait([retry])
    expect_resp(env, retry, OKAY)
    await env.read_pages([page])
    await env.finish()


async def adopt_lost_numbers(env, cls, before):
    """After a failed free-list transfer, take the stack that memory holds as the list, once it is shown to
    lose at most one transfer of numbers and to invent none."""
    await env.settle()
    ctrl = env.model.ctrl
    await env.reg_write("CTRL", ctrl & ~ENABLE)
    await env.command(CMD_FLUSH)
    counts, cached = await env.free_counts()
    await env.reg_write("CTRL", ctrl)
    words = free_list_words(env._ram_read, FL_BASE[cls], counts[cls])
    lost = set(before) - set(words)
    if cached[cls] or not set(words) <= set(before) or len(words) != len(set(words)):
        env.error(f"free list {cls} holds {words} after a failed transfer, from {before}")
    if not 1 <= len(lost) <= TRANSFER_WORDS:
        env.error(f"a failed transfer of free list {cls} lost {len(lost)} numbers")
    env.model.free[cls] = [block for block in env.model.free[cls] if block not in lost]
    env.model.log_error("FREE_LIST", None)
    await env.check_error_log()
    await env.clear_error_log()


@cocotb.test()
async def test_free_list_transfer_error(dut):
    env, rng = await started(dut, pages=32, blocks=(40, 0, 0, 0), spare=32)

    # A refill fails before the first repack of class 0 takes a number
    fault = env.inject("read", FL_BASE[0], FL_BASE[0] + 4 * 72, count=1)
    before = list(env.model.free[0])
    issued = [env.write_line(line_addr(page, 0), line_of_size(rng, 1), identifier=page) for page in range(4)]
    await env.wait(issued)
    env.require_hits(fault)
    env.clear_faults()
    taken = {env.model.entry(page).block for page in range(4)}
    await adopt_lost_numbers(env, 0, [block for block in before if block not in taken])
    await env.flush_and_check()

    # A spill fails while pushes fill the cache
    fault = env.inject("write", FL_BASE[0], FL_BASE[0] + 4 * 72, count=1)
    pushed = await env.give_blocks(0, 24, first=64)
    await env.settle()
    env.require_hits(fault)
    env.clear_faults()
    await adopt_lost_numbers(env, 0, list(env.model.free[0]))
    await env.flush_and_check()
    await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 1)) for page in range(4, 12)])
    await env.finish()


@cocotb.test()
async def test_errors_then_traffic(dut):
    env, rng = await started(dut, pages=8)
    await fill_page(env, rng, 0, [1, 2, 3, 4] * 8)
    low, high = env.line_range(0, 9)
    env.inject("read", low & ~31, high, count=1)
    env.model.faults.add(("data_read", 0, 9))
    issued = [env.read(line_addr(0, 9), identifier=1)]
    issued += [env.read(line_addr(0, line), identifier=2 + line % 3) for line in range(10, 30)]
    await env.wait(issued)
    expect_resp(env, issued[0], SLVERR)
    env.clear_faults()
    await env.check_registers()
    await env.clear_error_log()
    await env.read_pages([0])
    await env.finish()
