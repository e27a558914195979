"""Register tests: reset values, access types, enables under traffic, error log, counters, clean and flush."""

import random

import cocotb

import cover_points
from coo_model.registers import (ALLOC_EN, COMP_EN, COMPACT_EN, ERR_COUNT_SHIFT, ERR_TYPE_WRITEBACK, ERR_VALID,
                                 FILL_ERR, MAINT_BUSY, OFFSET, REGISTERS, WB_ERR, maint_command, plain_write)
from llc_env import LlcEnv
from traffic import (ERROR_BASE, WRITEBACK_ERROR_BASE, address, compressible_line, issue_random, mixed_line,
                     random_line, sblock_lines)

ALL_ENABLES = ALLOC_EN | COMP_EN | COMPACT_EN


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


async def expect_register(env, name, expected, when):
    value = await env.reg_read(name)
    if value != expected:
        env.error(f"{name} reads {value:#010x} {when}, expected {expected:#010x}")
    return value


async def expect_occupancy(env, lines, when):
    expected_lines, expected_segments = env.occupancy(lines)
    await expect_register(env, "CNT_LINES", expected_lines, when)
    await expect_register(env, "CNT_SEGS", expected_segments, when)


def check_memory_holds(env, lines, when):
    for line in lines:
        if env.memory_line(line) != env.model.line(line):
            env.error(f"memory holds {env.memory_line(line).hex()} for {line:#x} {when},"
                      f" expected {env.model.line(line).hex()}")


# RESET VALUES AND ACCESS TYPES
@cocotb.test()
async def test_reset_values_and_access(dut):
    env, rng = await start(dut)
    for register in REGISTERS:
        await expect_register(env, register.name, register.reset, "after reset")

    for register in REGISTERS:
        if register.access == "RO":
            await env.reg_write(register.name, 0xFFFFFFFF)
            await expect_register(env, register.name, register.reset, "after a refused write")
        elif register.access == "RW" and register.name in ("CTRL", "IRQ_ENABLE"):
            value = register.reset
            for data, strobes in ((0xFFFFFFFF, 0xF), (0, 0xE), (0, 0x1), (0x5A5A5A5A, 0x1), (0xFFFFFFFF, 0x0)):
                await env.reg_write(register.name, data, strobes)
                value = plain_write(register, value, data, strobes)
                await expect_register(env, register.name, value, f"after writing {data:#x} with PSTRB {strobes:#x}")
            await env.reg_write(register.name, register.reset)
        elif register.name in ("CNT_COMPACTIONS", "CNT_COMPACT_STALL"):
            await env.reg_write(register.name, 0xFFFFFFFF, 0x0)
            await env.reg_write(register.name, 0x12345678, 0x4)
            await expect_register(env, register.name, 0, "after a clearing write")
        elif register.access in ("RW1C", "LOG"):
            await env.reg_write(register.name, 0xFFFFFFFF)
            await expect_register(env, register.name, register.reset, "after writing ones with nothing logged")
        elif register.name == "MAINT_CMD":
            await env.reg_write(register.name, maint_command(rng.randrange(1024), rng.randrange(8), False))
            await env.wait_maint()
            await expect_register(env, register.name, 0, "after a clean")

    # Unused bits of the writable registers read as zero.
    await env.reg_write("IRQ_ENABLE", 0xFFFFFFFF)
    await expect_register(env, "IRQ_ENABLE", FILL_ERR | WB_ERR, "after writing ones")
    await env.reg_write("IRQ_ENABLE", 0)
    await finish(env)


@cocotb.test()
async def test_apb_first_cycle_after_reset(dut):
    env, rng = await start(dut)
    line = address(0x20, 10)
    env.preload(line, compressible_line(rng))
    for register_name, write in (("ID", False), ("CTRL", True), ("CTRL", False)):
        await env.reset(wait_ready=False)
        prdata, pslverr, waited = await env.apb_access(write, OFFSET[register_name], ALLOC_EN | COMP_EN)
        if (pslverr, waited) != (0, 1) or (not write and prdata != (0x434F4F31 if register_name == "ID" else 7)):
            env.error(f"APB {'write' if write else 'read'} of {register_name} in the first cycle after reset:"
                      f" PRDATA {prdata}, PSLVERR {pslverr}, {waited} access cycles")
        expected_ctrl = ALLOC_EN | COMP_EN if write else ALL_ENABLES
        if write:
            prdata, pslverr, _ = await env.apb_access(False, OFFSET["CTRL"])
            if (prdata, pslverr) != (expected_ctrl, 0):
                env.error(f"CTRL reads {prdata} after a write in the first cycle after reset")
        await env.wait_ready()
        await env.read_back([line])
    await finish(env)


# ENABLES UNDER TRAFFIC
@cocotb.test()
async def test_enables_mid_traffic(dut):
    env, rng = await start(dut, watchdog=6000)
    lines = [address(rng.randrange(0x40, 0x80), set_index, line) for set_index in range(40, 48)
             for line in range(4) for _ in range(3)]
    for line in lines:
        env.preload(line, mixed_line(rng))
    env.set_upstream_pauses(0.2, 3)
    env.set_downstream_pauses(0.2, 6)

    settings = [ALL_ENABLES & ~COMP_EN, ALL_ENABLES & ~ALLOC_EN, ALL_ENABLES & ~COMPACT_EN, 0, ALL_ENABLES,
                COMP_EN, ALLOC_EN, ALL_ENABLES]
    for value in settings:
        issued = [issue_random(env, rng, lines, list(range(4)), write_share=0.55, full_share=0.4)
                  for _ in range(120)]
        await env.cycles(rng.randrange(20, 80))
        await env.set_ctrl(value)
        await expect_register(env, "CTRL", value, "under traffic")
        issued += [issue_random(env, rng, lines, list(range(4)), write_share=0.55) for _ in range(60)]
        await env.wait(issued)
        # Lines may have been stored before or after the change.
        env.model.forget_residency()
    env.set_upstream_pauses(0.0)
    env.set_downstream_pauses(0.0)
    await env.read_back(lines)

    # Dirty data left the cache intact, whatever the enables were when they were written.
    for set_index in range(40, 48):
        await env.maint_set(set_index, flush=True)
    check_memory_holds(env, lines, "after flushing every set")
    await finish(env)


# ERROR LOG AND INTERRUPT
async def find_stuck_way(env, set_index, flush, limit=400):
    """Issue commands on the ways of a set until one stays busy. Returns its way, or None."""
    for way in range(8):
        await env.reg_write("MAINT_CMD", maint_command(set_index, way, flush))
        start = env.cycle
        while await env.reg_read("MAINT_STATUS") & MAINT_BUSY:
            if env.cycle - start > limit:
                return way
    return None


def expected_log(env):
    """Which error the log should hold first, from the response cycles seen downstream."""
    fills = env.downstream.fill_errors
    writebacks = env.downstream.writeback_errors
    if not fills:
        return "write-back" if writebacks else None
    if not writebacks:
        return "fill"
    first_beat, last_beat, _ = fills[0]
    writeback_cycle = writebacks[0][0]
    if writeback_cycle < first_beat:
        return "write-back"
    if writeback_cycle > last_beat:
        return "fill"
    return "either"


async def check_error_log(env, kind, line, count, when):
    info = await env.reg_read("ERR_INFO")
    low = await env.reg_read("ERR_ADDR_LO")
    high = await env.reg_read("ERR_ADDR_HI")
    logged_type = "write-back" if info & ERR_TYPE_WRITEBACK else "fill"
    logged = high << 32 | low
    if not info & ERR_VALID or info >> ERR_COUNT_SHIFT & 0xFF != count:
        env.error(f"ERR_INFO {info:#x} {when}, expected VALID with COUNT {count}")
    if kind != "either" and logged_type != kind:
        env.error(f"the error log holds a {logged_type} error {when}, expected the {kind} error")
    expected_addr = line[logged_type] if isinstance(line, dict) else line
    if logged != expected_addr:
        env.error(f"ERR_ADDR {logged:#x} {when}, expected {expected_addr:#x}")


@cocotb.test()
async def test_error_log_and_irq(dut):
    env, rng = await start(dut, watchdog=6000)
    await env.reg_write("IRQ_ENABLE", FILL_ERR | WB_ERR)
    set_index = 77
    dirty = WRITEBACK_ERROR_BASE | address(0x5, set_index)
    bad_fill = ERROR_BASE | address(0x6, 78)
    env.preload(dirty, random_line(rng))
    await env.wait([env.write_line(dirty, random_line(rng), identifier=1)])
    written = env.model.line(dirty)

    # Hold R and B, evict the dirty line, then release both error responses together.
    env.hold_downstream(["r", "b"])
    read = env.read(bad_fill, identifier=2)
    touched = await env.evict_until(rng, set_index, 0x20, lambda: dirty in env.downstream.w_done)
    await env.cycles(20)
    if int(dut.irq.value):
        env.error("irq is high before any error response")
    env.hold_downstream(["r", "b"], held=False)
    await env.wait([read])
    await env.drain()
    await env.cycles(4)

    kind = expected_log(env)
    env.log.info("fill errors %s, write-back errors %s, first logged should be %s",
                 env.downstream.fill_errors, env.downstream.writeback_errors, kind)
    await expect_register(env, "IRQ_STATUS", FILL_ERR | WB_ERR, "after a fill and a write-back error")
    await check_error_log(env, kind, {"fill": bad_fill, "write-back": dirty}, 2, "after two errors")
    if not int(dut.irq.value):
        env.error("irq is low with both errors enabled")

    # The failed write-back lost the written data, so memory's older data are the truth again.
    if env.memory_line(dirty) == written:
        env.error("memory holds the data of a write-back that was answered with SLVERR")
    env.model.lose(dirty, env.memory_line(dirty))
    await env.read_back([dirty] + touched)

    # Clearing the log keeps IRQ_STATUS, and clearing IRQ_STATUS drops irq two cycles later.
    await env.reg_write("ERR_INFO", ERR_VALID, strobes=0x1)
    for name in ("ERR_INFO", "ERR_ADDR_LO", "ERR_ADDR_HI"):
        await expect_register(env, name, 0, "after clearing the log")
    await expect_register(env, "IRQ_STATUS", FILL_ERR | WB_ERR, "after clearing the log")
    await env.reg_write("IRQ_STATUS", FILL_ERR, strobes=0x1)
    await expect_register(env, "IRQ_STATUS", WB_ERR, "after clearing FILL_ERR")
    if not int(dut.irq.value):
        env.error("irq fell while WB_ERR is still set and enabled")
    _, pslverr, _ = await env.apb_access(True, OFFSET["IRQ_STATUS"], WB_ERR, strobes=0x1)
    samples = []
    for _ in range(4):
        samples.append(int(dut.irq.value))
        await env.cycles(1)
    if pslverr or samples[-1] or samples[0] == 0 and samples[1] == 0:
        env.error(f"irq after clearing the last enabled bit, one sample per cycle: {samples}")
    await expect_register(env, "IRQ_STATUS", 0, "after clearing both bits")
    await finish(env)


@cocotb.test()
async def test_writeback_error_logged(dut):
    env, rng = await start(dut, watchdog=6000)
    set_index = 88
    failing = [WRITEBACK_ERROR_BASE | address(0x7, set_index, line) for line in range(2)]
    for line in failing:
        env.preload(line, random_line(rng))
    await env.read_back(failing)
    await env.wait([env.write_partial(line + 8, rng.getrandbits(256), identifier=3, size=3) for line in failing])
    older = {line: env.memory_line(line) for line in failing}

    touched = await env.evict_until(rng, set_index, 0x20, lambda: all(line in env.downstream.b_done
                                                                        for line in failing))
    await env.drain()
    await env.cycles(4)
    errors = [line for _, line in env.downstream.writeback_errors]
    if sorted(errors) != sorted(failing):
        env.error(f"write-backs of {[hex(line) for line in errors]} answered with an error,"
                  f" expected {[hex(line) for line in failing]}")
    await expect_register(env, "IRQ_STATUS", WB_ERR, "after failed write-backs")
    await check_error_log(env, "write-back", errors[0] if errors else failing[0], len(errors),
                          "after failed write-backs")
    if int(dut.irq.value):
        env.error("irq is high with IRQ_ENABLE zero")

    for line in failing:
        env.model.lose(line, older[line])
    await env.read_back(failing + touched)
    await finish(env)


# COUNTERS
@cocotb.test()
async def test_occupancy_counters(dut):
    env, rng = await start(dut)
    await expect_occupancy(env, [], "after reset")
    # At most 12 lines in each of 3 super-blocks per set, so nothing is evicted.
    sets = list(range(120, 128))
    touched = []
    for set_index in sets:
        for tag in (0x11, 0x12, 0x13):
            for line in sblock_lines(tag, set_index)[:rng.choice((2, 3, 4))]:
                env.preload(line, mixed_line(rng))
                touched.append(line)
    fills = [env.read(line, identifier=index % 8) for index, line in enumerate(touched[::2])]
    writes = [env.write_line(line, mixed_line(rng), identifier=index % 8) for index, line in enumerate(touched[1::2])]
    await env.wait(fills + writes)
    await env.cycles(30)
    await expect_occupancy(env, touched, "after fills and full-line writes")

    for index, line in enumerate(touched[::3]):
        env.write_partial(line + 32 * (index % 2), rng.getrandbits(256) if index % 4 else 0, identifier=2)
    await env.drain()
    await env.cycles(30)
    await expect_occupancy(env, touched, "after partial writes")

    await env.set_ctrl(ALL_ENABLES & ~COMP_EN)
    for line in touched[::4]:
        env.write_partial(line, rng.getrandbits(256), identifier=4, size=2)
    await env.drain()
    await env.cycles(30)
    await expect_occupancy(env, touched, "after partial writes with COMP_EN 0")
    await env.set_ctrl(ALL_ENABLES)

    await env.maint_set(sets[0], flush=True)
    remaining = [line for line in touched if (line >> 8) & 0x3FF != sets[0]]
    env.model.forget_residency([line for line in touched if line not in remaining])
    await env.cycles(30)
    await expect_occupancy(env, remaining, "after flushing one set")
    env.result("occupancy_lines", len(remaining), "lines")
    await env.read_back(touched)
    await finish(env)


# CLEAN AND FLUSH
async def maint_case(env, rng, set_index, contents, dirty, pending_fill=False):
    """Put one super-block in the set, then clean it and flush it. Returns the lines touched."""
    tag = 0x100 + set_index
    lines = sblock_lines(tag, set_index)
    for line in lines:
        env.preload(line, contents(rng))
    await env.read_back(lines)
    if dirty:
        writes = [env.write_line(line, contents(rng), identifier=1) for line in lines[::2]]
        writes += [env.write_partial(line + 40, rng.getrandbits(256), identifier=2, size=3) for line in lines[1::2]]
        await env.wait(writes)

    fills = []
    if pending_fill:
        # A fill of another super-block of the set is outstanding while the command runs.
        other = address(tag + 1, set_index)
        env.preload(other, contents(rng))
        env.hold_downstream(["r"])
        fills.append(env.read(other, identifier=3))
        await env.cycles(30)

    if not pending_fill:
        await env.maint_set(set_index, flush=False)
        check_memory_holds(env, lines, f"after cleaning set {set_index}")
        before = {line: env.downstream.fill_count.get(line, 0) for line in lines}
        await env.read_back(lines)
        if any(env.downstream.fill_count.get(line, 0) != before[line] for line in lines):
            env.error(f"a cleaned line of set {set_index} missed")

    await env.reg_write("MAINT_CMD", maint_command(set_index, 0, True))
    if pending_fill:
        await env.cycles(100)
        env.hold_downstream(["r"], held=False)
    await env.wait_maint()
    for way in range(1, 8):
        await env.maint(set_index, way, True)
    await env.wait(fills)
    check_memory_holds(env, lines, f"after flushing set {set_index}")

    env.model.forget_residency(lines)
    before = {line: env.downstream.fill_count.get(line, 0) for line in lines}
    await env.read_back(lines)
    if not pending_fill:
        missed = [line for line in lines if env.downstream.fill_count.get(line, 0) == before[line]]
        if missed:
            env.error(f"flushed lines {[hex(line) for line in missed]} hit")
    return lines + [t.request.line for t in fills]


@cocotb.test()
async def test_clean_and_flush(dut):
    env, rng = await start(dut)
    cases = (
        ("clean super-block", 130, random_line, False, False),
        ("dirty super-block", 131, random_line, True, False),
        ("compressed and zero lines", 132, compressible_line, True, False),
        ("fill outstanding", 133, mixed_line, True, True),
    )
    touched = []
    for name, set_index, contents, dirty, pending_fill in cases:
        env.log.info("clean and flush: %s", name)
        touched += await maint_case(env, rng, set_index, contents, dirty, pending_fill)
    await env.read_back(touched)
    await finish(env)


@cocotb.test()
async def test_maint_under_miss_stream(dut):
    env, rng = await start(dut, watchdog=6000)
    set_index = 140
    dirty = [line for tag in range(0x10, 0x14) for line in sblock_lines(tag, set_index)]
    writes = [env.write_line(line, compressible_line(rng), identifier=index % 4) for index, line in enumerate(dirty)]
    await env.wait(writes)

    stream = []
    stopped = False

    async def miss_stream():
        index = 0
        while not stopped:
            line = address(0x400 + index, rng.choice((set_index, set_index + 1)), index % 4)
            env.preload(line, mixed_line(rng))
            stream.append(env.read(line, identifier=index % 8))
            index += 1
            await env.cycles(6)

    task = cocotb.start_soon(miss_stream())
    await env.cycles(200)
    start_cycle = env.cycle
    for way in range(8):
        await env.maint(set_index, way, True, limit=env.watchdog)
    stopped = True
    await task
    env.result("flush_under_miss_stream", env.cycle - start_cycle, "cycles")
    check_memory_holds(env, dirty, "after the flush")
    await env.wait(stream)
    await env.read_back(dirty)
    await finish(env)
