import random

import cocotb

from coo_model.axi import DECERR, INCR, OKAY, SLVERR, WRAP
from coo_model.mcc import COMP_EN, ENABLE
from mcc_env import MccEnv
from mcc_traffic import UNSUPPORTED, line_addr, line_of_size, run_random

READ_SHAPES = (
    (0, 1, 5, INCR),
    (32, 1, 5, WRAP),
    (0, 1, 5, WRAP),
    (7, 1, 5, INCR),
    (0, 0, 5, INCR),
    (40, 0, 5, WRAP),
    (3, 0, 0, INCR),
    (10, 0, 1, WRAP),
    (36, 0, 2, INCR),
    (56, 0, 3, INCR),
    (48, 0, 4, WRAP),
)


async def started(dut, pages=8, **options):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=pages, **options)
    return env, rng


@cocotb.test()
async def test_every_size_read_write(dut):
    env, rng = await started(dut)
    lines = []
    for page in range(4):
        for line in range(0, 64, 3):
            addr = line_addr(page, line)
            env.write_line(addr, line_of_size(rng, (page + line) % 5), identifier=line % 4)
            lines.append(addr)
    await env.drain()
    for index, addr in enumerate(lines):
        for offset, length, size, burst in READ_SHAPES:
            env.read(addr + offset, identifier=index % 8, length=length, size=size, burst=burst)
        if index % 4 == 3:
            await env.drain()
    await env.finish()


@cocotb.test()
async def test_zero_lines_and_pages(dut):
    env, rng = await started(dut)

    # An unmapped page reads zeros without touching a block
    start = env.cycle
    await env.wait([env.read(line_addr(5, line), identifier=line % 3) for line in range(0, 64, 5)])
    env.write_line(line_addr(5, 9), bytes(64))
    await env.settle()
    if env.block_traffic(start):
        env.error(f"{len(env.block_traffic(start))} block accesses for reads and a zero write of an unmapped page")
    await env.reg_read("CNT_MAPPED0")

    # A zero line in a mapped page is stored with no payload
    data = line_of_size(rng, 3)
    await env.wait([env.write_line(line_addr(1, 4), data)])
    await env.wait([env.write_line(line_addr(1, 4), bytes(64))])
    start = env.cycle
    await env.wait([env.read(line_addr(1, 4)), env.read(line_addr(1, 5))])
    if env.block_traffic(start, "read"):
        env.error("a zero line and a never-written line of a mapped page were read from memory")
    await env.wait([env.write_line(line_addr(1, 4), line_of_size(rng, 2))])
    await env.wait([env.write_partial(line_addr(1, 5) + 8, 0xA5 << 64, strobes=1 << 8)])
    await env.read_back([line_addr(1, 4), line_addr(1, 5)])
    await env.finish()


@cocotb.test()
async def test_partial_writes(dut):
    env, rng = await started(dut)
    targets = [line_addr(0, 1), line_addr(0, 2), line_addr(2, 0), line_addr(3, 63)]
    env.write_line(targets[0], line_of_size(rng, 1))
    env.write_line(targets[1], line_of_size(rng, 4))
    await env.drain()
    for addr in targets:
        for size in range(6):
            step = 1 << size
            for offset in (0, step * 3 % 64, 64 - step):
                offset = offset // step * step
                env.write_partial(addr + offset, rng.getrandbits(256), identifier=size % 2, size=size)
        env.write_partial(addr + 32, rng.getrandbits(256), strobes=0x0F0F0F0F)
        env.write(addr, [(rng.getrandbits(256), 0xFFFF0000), (rng.getrandbits(256), 0x0000FFFF)], identifier=2)
        env.write(addr + 32, [(rng.getrandbits(256), 0xFFFFFFFF), (0, 0)], identifier=3, burst=WRAP)
        await env.drain()
        await env.read_back([addr])
    await env.finish()


@cocotb.test()
async def test_unsupported_bursts(dut):
    env, rng = await started(dut)
    line = line_addr(2, 10)
    await env.wait([env.write_line(line, line_of_size(rng, 2))])
    await env.settle()
    start = env.cycle
    issued = []
    for offset, length, size, burst in UNSUPPORTED:
        issued.append(env.read(line + offset, identifier=1, length=length, size=size, burst=burst))
        beats = [(rng.getrandbits(256), (1 << 32) - 1) for _ in range(length + 1)]
        issued.append(env.write(line + offset, beats, identifier=2, length=length, size=size, burst=burst))
    await env.wait(issued)
    await env.settle()
    if env.block_traffic(start):
        env.error("unsupported requests reached memory")
    await env.read_back([line])
    await env.wait([env.read(line, identifier=1), env.read(line + 32, identifier=2, length=0)])
    await env.finish()


@cocotb.test()
async def test_decerr_and_disabled(dut):
    env, rng = await started(dut, pages=4)
    inside = line_addr(3, 63)
    outside = line_addr(4)
    far = (1 << 40) - 64
    issued = [env.write_line(inside, line_of_size(rng, 4))]
    for addr in (outside, line_addr(4, 17), far):
        issued += [env.read(addr), env.write_line(addr, line_of_size(rng, 1), identifier=1),
                   env.write_partial(addr + 4, 1, size=2, identifier=2)]
    await env.wait(issued)
    if any(transaction.resp[-1] != DECERR for transaction in issued[1:]):
        env.error("an access beyond PAGE_COUNT was not answered DECERR")

    # Disabled, every request gets SLVERR and nothing is touched
    await env.reg_write("CTRL", COMP_EN)
    start = env.cycle
    issued = [env.read(inside), env.write_line(inside, bytes(64)), env.read(outside), env.write_line(outside, bytes(64))]
    await env.wait(issued)
    if any(transaction.resp[-1] != SLVERR for transaction in issued):
        env.error("a request while ENABLE is 0 was not answered SLVERR")
    if env.block_traffic(start):
        env.error("a request while ENABLE is 0 reached memory")

    # PAGE_COUNT grows while disabled
    await env.reg_write("PAGE_COUNT", 5)
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.wait([env.write_line(outside, line_of_size(rng, 2)), env.read(outside), env.read(inside)])
    await env.finish()


@cocotb.test()
async def test_exclusive_okay(dut):
    env, rng = await started(dut)
    line = line_addr(1, 1)
    issued = [env.read(line, lock=1), env.write(line, [(rng.getrandbits(256), (1 << 32) - 1)] * 2, lock=1),
              env.read(line, lock=1, identifier=3)]
    await env.wait(issued)
    if any(transaction.resp[-1] != OKAY for transaction in issued):
        env.error("an exclusive access was not answered OKAY")
    await env.finish()


@cocotb.test()
async def test_apb_map(dut):
    env, _ = await started(dut, enable=False)
    for name in ("ID", "VERSION", "CTRL", "STATUS", "PAGE_COUNT", "MD_BASE_LO", "MD_BASE_HI", "IRQ_STATUS",
                 "ERR_INFO", "FL_CAP0", "FL_BASE_HI3", "FL_LOW_WATER2", "CNT_MAPPED1", "CNT_REPACKS"):
        await env.reg_read(name)
    for offset in (0x001, 0x034, 0x0FC, 0x11C, 0x180, 0x224, 0x300, 0xFFC):
        for write in (False, True):
            _, error, cycles = await env.apb_access(write, offset, 0x5A5A5A5A)
            if error != 1 or cycles != 1:
                env.error(f"access to unmapped offset {offset:#x} got PSLVERR {error} after {cycles} cycles")
    await env.reg_write("CTRL", 0xFFFFFFFF)
    await env.reg_read("CTRL")
    await env.reg_write("IRQ_ENABLE", 0xFFFFFFFF)
    await env.reg_read("IRQ_ENABLE")
    await env.reg_write("IRQ_ENABLE", 0)

    # Configuration is refused while enabled
    for name, value in (("PAGE_COUNT", 3), ("MD_BASE_LO", 0x40), ("MD_BASE_HI", 1), ("FL_BASE_LO1", 0x20),
                        ("FL_BASE_HI2", 2), ("FL_CAP3", 7), ("FL_COUNT0", 1)):
        error, _ = await env.reg_write(name, value, apply=False)
        if not error:
            env.error(f"{name} was written while enabled")
    await env.check_registers()
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.wait([env.write_line(line_addr(0), bytes(range(64)))])
    await env.finish()


@cocotb.test()
async def test_compression_disabled(dut):
    env, rng = await started(dut, compression=False)
    issued = [env.write_line(line_addr(0, line), line_of_size(rng, line % 5)) for line in range(16)]
    issued.append(env.write_line(line_addr(1, 3), bytes(64)))
    await env.wait(issued)
    await env.read_back([line_addr(0, line) for line in range(16)] + [line_addr(1, 3)])
    await env.flush_and_check()
    entry = env.page_entry(1)
    if not entry.mapped or entry.stored[3] != 4:
        env.error(f"a zero line written with compression disabled is stored as {entry.describe()}")
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.wait([env.write_line(line_addr(0, line), line_of_size(rng, 1)) for line in range(16, 20)])
    await env.finish()


@cocotb.test()
async def test_thirty_two_requests_at_once(dut):
    env, rng = await started(dut)
    await env.wait([env.write_line(line_addr(0, line), line_of_size(rng, 2), identifier=line % 4) for line in range(48)])
    await env.wait([env.read(line_addr(0, 0))])
    await env.settle()
    env.hold_downstream(["ar"])
    issued = [env.read(line_addr(0, index), identifier=index, length=0) for index in range(40)]
    issued += [env.write_line(line_addr(0, index), line_of_size(rng, 2), identifier=index) for index in range(40, 48)]
    accepted = 0
    for _ in range(400):
        await env.cycles(1)
        open_now = sum(transaction.handshake_cycle is not None and not transaction.on_done.is_set()
                       for transaction in issued)
        accepted = max(accepted, open_now)
    env.result("requests_accepted_with_memory_held", accepted, "requests")
    if accepted > 32:
        env.error(f"{accepted} requests accepted at once, the specification allows 32")
    env.hold_downstream(["ar"], held=False)
    await env.wait(issued)
    await env.finish()


@cocotb.test()
async def test_backpressure_mix(dut):
    env, rng = await started(dut, blocks=(24, 24, 24, 24))
    env.set_upstream_pauses(0.3, 3)
    env.set_downstream_pauses(0.3, 4)
    await run_random(env, rng, 600, list(range(6)), list(range(6)), write_share=0.55)
    env.set_upstream_pauses(0)
    env.set_downstream_pauses(0)
    await env.finish()
