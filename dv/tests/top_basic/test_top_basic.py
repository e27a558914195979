"""Directed top-level tests: transfers, responses, errors, reset and registers."""

import random

import cocotb

import cover_points
from coo_model.axi import FIXED, INCR, OKAY, RESERVED, SLVERR, WRAP, lane_strobes, Burst
from coo_model.registers import BY_NAME, BY_OFFSET, OFFSET, REGISTERS
from llc_env import LlcEnv
from traffic import (ERROR_BASE, FULL_STROBES, address, issue_random, mixed_line, random_line,
                     random_read_shape, random_write_beats)


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


def fills(env, line):
    return env.downstream.fill_count.get(line, 0)


# READS AND WRITES
@cocotb.test()
async def test_read_miss_then_hit(dut):
    env, rng = await start(dut)
    lines = [address(0x100 + index, 3 * index + 1) for index in range(8)]
    for line in lines:
        env.preload(line, random_line(rng))

    misses = [env.read(line, identifier=index) for index, line in enumerate(lines)]
    await env.wait(misses)
    hits = [env.read(line, identifier=index, burst=WRAP) for index, line in enumerate(lines)]
    hits += [env.read(line + 32, identifier=0x80 + index, burst=WRAP) for index, line in enumerate(lines)]
    await env.wait(hits)

    for line in lines:
        if fills(env, line) != 1:
            env.error(f"line {line:#x} was filled {fills(env, line)} times, expected once")
    env.result("read_miss_latency_max", max(t.latency for t in misses), "cycles")
    await finish(env)


@cocotb.test()
async def test_write_full_then_read(dut):
    env, rng = await start(dut)
    lines = [address(0x200 + index, 5 * index + 2, index % 4) for index in range(8)]
    writes = []
    for index, line in enumerate(lines):
        if index % 2:
            writes.append(env.write_line(line, random_line(rng), identifier=index))
        else:
            # Upper half first, which still covers the whole line.
            data = random_line(rng)
            beats = [(int.from_bytes(data[32:], "little"), FULL_STROBES), (int.from_bytes(data[:32], "little"), FULL_STROBES)]
            writes.append(env.write(line + 32, beats, identifier=index, burst=WRAP))
    await env.wait(writes)
    await env.read_back(lines, identifier=0x33)

    for line in lines:
        if fills(env, line):
            env.error(f"full-line write to {line:#x} caused a fill")
    await finish(env)


@cocotb.test()
async def test_partial_write_merge(dut):
    env, rng = await start(dut)
    cached = [address(0x300, 10, line) for line in range(4)]
    absent = [address(0x301 + index, 11 + index) for index in range(4)]
    for line in cached + absent:
        env.preload(line, mixed_line(rng))
    await env.read_back(cached)

    writes = []
    for line in cached + absent:
        for _ in range(6):
            shape = random_read_shape(rng, line)
            addr, length, size, burst = shape
            writes.append(env.write(addr, random_write_beats(rng, shape), rng.randrange(4),
                                    length=length, size=size, burst=burst))
    await env.wait(writes)
    await env.read_back(cached + absent)

    # A line turned to all zeros, then a zero line turned nonzero.
    zero = cached[0]
    await env.wait([env.write(zero, [(0, FULL_STROBES), (0, FULL_STROBES)])])
    await env.read_back([zero])
    await env.wait([env.write_partial(zero + 0x27, 0x5A << 56, size=0)])
    await env.read_back([zero])
    await finish(env)


@cocotb.test()
async def test_narrow_and_wrap(dut):
    env, rng = await start(dut)
    lines = [address(0x400, 20, line) for line in range(4)] + [address(0x401, 21)]
    for line in lines:
        env.preload(line, random_line(rng))

    reads = []
    for line in lines:
        for size in range(6):
            for offset in (0, 1, 7, 31, 32, 45, 63):
                addr = line + offset // (1 << size) * (1 << size)
                for burst in (INCR, WRAP):
                    reads.append(env.read(addr, identifier=size, length=0, size=size, burst=burst))
        reads.append(env.read(line + 32, identifier=9, burst=WRAP))
        reads.append(env.read(line, identifier=9, burst=WRAP))
        reads.append(env.read(line + 17, identifier=10, burst=INCR))
    await env.wait(reads)

    writes = []
    for line in lines:
        for size in range(5):
            addr = line + rng.randrange(64) // (1 << size) * (1 << size)
            writes.append(env.write_partial(addr, rng.getrandbits(256), identifier=size, size=size,
                                            burst=rng.choice((INCR, WRAP))))
    await env.wait(writes)
    await env.read_back(lines)
    await finish(env)


@cocotb.test()
async def test_exclusive_okay(dut):
    env, rng = await start(dut)
    line = address(0x500, 30)
    env.preload(line, random_line(rng))
    exclusive = [env.read(line, identifier=1, lock=1)]
    exclusive.append(env.write_line(line, random_line(rng), identifier=1, lock=1))
    exclusive.append(env.read(line + 8, identifier=1, length=0, size=3, lock=1))
    exclusive.append(env.write_partial(line + 4, rng.getrandbits(256), identifier=2, size=2, lock=1))
    await env.wait(exclusive)
    await env.read_back([line])
    # The scoreboard expects OKAY, so an EXOKAY fails it.
    await finish(env)


# UNSUPPORTED REQUESTS AND ERRORS
def unsupported_shapes(line):
    return [
        (line, 0, 5, FIXED),
        (line, 1, 5, FIXED),
        (line + 4, 0, 2, FIXED),
        (line, 1, 5, RESERVED),
        (line, 2, 5, INCR),
        (line, 3, 5, INCR),
        (line, 15, 5, INCR),
        (line + 32, 1, 5, INCR),
        (line, 3, 5, WRAP),
        (line + 16, 1, 5, WRAP),
        (line, 1, 2, INCR),
        (line, 3, 4, WRAP),
    ]


@cocotb.test()
async def test_unsupported_bursts(dut):
    env, rng = await start(dut)
    line = address(0x600, 40)
    cold = address(0x601, 41)
    env.preload(line, random_line(rng))
    env.preload(cold, random_line(rng))
    await env.read_back([line])
    fills_before = dict(env.downstream.fill_count)

    requests = []
    for target in (line, cold):
        for addr, length, size, burst in unsupported_shapes(target):
            requests.append(env.read(addr, identifier=rng.randrange(4), length=length, size=size, burst=burst))
            request = Burst(addr, length, size, burst)
            beats = [(rng.getrandbits(256), lane_strobes(request, beat) if size < 5 else FULL_STROBES)
                     for beat in range(length + 1)]
            requests.append(env.write(addr, beats, identifier=rng.randrange(4), length=length, size=size,
                                      burst=burst))
    await env.wait(requests)

    if env.downstream.fill_count != fills_before or env.downstream.writeback_count:
        env.error("an unsupported request caused downstream traffic")
    await env.read_back([line, cold])
    await finish(env)


@cocotb.test()
async def test_unsupported_long_write_burst(dut):
    env, rng = await start(dut)
    base = address(0x700, 0x40)  # 4 KiB aligned, so both bursts are legal AXI
    env.preload(base, random_line(rng))
    await env.read_back([base])

    beats = [(rng.getrandbits(256), lane_strobes(Burst(base + 16 * beat, 0, 4, INCR), 0)) for beat in range(256)]
    long_write = env.write(base, beats, identifier=5, size=4)
    long_read = env.read(base, identifier=5, length=255, size=4)
    follow = env.write_line(base, random_line(rng), identifier=5)
    await env.wait([long_write, long_read, follow])

    if len(long_read.data) != 256:
        env.error(f"the 256-beat read got {len(long_read.data)} beats")
    await env.read_back([base + 64 * index for index in range(64)])
    await finish(env)


@cocotb.test()
async def test_error_behind_same_id_miss(dut):
    env, rng = await start(dut)
    miss_line = address(0x800, 50)
    write_line = address(0x801, 51)
    env.preload(miss_line, random_line(rng))
    env.preload(write_line, random_line(rng))

    # Hold fills so that the misses stay outstanding while the errors queue behind them.
    env.hold_downstream(["ar"])
    miss = env.read(miss_line, identifier=7)
    error_read = env.read(miss_line, identifier=7, length=0, size=5, burst=FIXED, delay=4)
    partial = env.write_partial(write_line + 8, rng.getrandbits(256), identifier=9, size=3)
    error_write = env.write(write_line, [(0, FULL_STROBES)], identifier=9, length=0, burst=FIXED, delay=4)
    await env.cycles(200)
    if error_read.done or error_write.done:
        env.error("an error response overtook an older miss with the same ID")
    env.hold_downstream(["ar"], held=False)
    await env.wait([miss, error_read, partial, error_write])

    if not (miss.done_cycle < error_read.done_cycle and partial.done_cycle < error_write.done_cycle):
        env.error("same-ID responses out of request order")
    await env.read_back([miss_line, write_line])
    await finish(env)


@cocotb.test()
async def test_fill_error(dut):
    env, rng = await start(dut)
    bad = ERROR_BASE | address(0x900, 60)
    good = address(0x900, 60)
    env.preload(good, random_line(rng))

    requests = [env.read(bad, identifier=3), env.read(bad + 32, identifier=4, length=0)]
    requests.append(env.write_partial(bad + 4, rng.getrandbits(256), identifier=3, size=2))
    requests.append(env.read(good, identifier=3))
    requests.append(env.read(bad, identifier=3, burst=WRAP))
    await env.wait(requests)
    await env.read_back([good])
    await finish(env)


# RESET
async def busy_traffic(env, rng, lines, count):
    for _ in range(count):
        issue_random(env, rng, lines, list(range(6)), write_share=0.6)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env, rng = await start(dut)
    lines = [address(rng.randrange(1 << 12), rng.randrange(8), line) for line in range(4) for _ in range(24)]
    for line in lines:
        env.preload(line, mixed_line(rng))
    env.set_upstream_pauses(0.2, 3)
    env.set_downstream_pauses(0.3, 8)

    for round_ in range(3):
        await busy_traffic(env, rng, lines, 150)
        await env.cycles(150 + 40 * round_)
        pending = len(env.upstream.pending)
        writebacks = len(env.downstream.writebacks)
        env.log.info("reset with %d requests and %d write-backs outstanding", pending, writebacks)
        if not pending:
            env.error("the reset found no traffic outstanding")

        await env.reset(wait_ready=False)
        prdata, pslverr, waited = await env.apb_access(False, OFFSET["ID"])
        if (prdata, pslverr, waited) != (BY_NAME["ID"].reset, 0, 1):
            env.error(f"APB access after reset gave PRDATA {prdata}, PSLVERR {pslverr} after {waited} cycles")

        # Present a read and a write before READY rises, so they meet its first cycle.
        first_read = env.read(lines[0], identifier=1)
        first_write = env.write_line(lines[1], random_line(rng), identifier=2)
        await env.wait_ready()
        await env.wait([first_read, first_write])
        if first_read.handshake_cycle != env.ar_ready_cycle or first_write.handshake_cycle != env.aw_ready_cycle:
            env.error(f"requests presented before READY were accepted in cycles {first_read.handshake_cycle}"
                      f" and {first_write.handshake_cycle}, ARREADY and AWREADY rose in cycles"
                      f" {env.ar_ready_cycle} and {env.aw_ready_cycle}")
        await env.read_back(lines)
    env.set_upstream_pauses(0)
    env.set_downstream_pauses(0)
    await finish(env)


# REGISTERS
UNMAPPED = [0x008, 0x00C, 0x014, 0x018, 0x01C, 0x028, 0x02C, 0x038, 0x03C, 0x04C, 0x060, 0x100, 0x800, 0xFFC]
UNALIGNED = [0x001, 0x002, 0x003, 0x011, 0x012, 0x022, 0x033, 0x041, 0x051, 0x05E, 0xFFF]


@cocotb.test()
async def test_apb_unmapped_pslverr(dut):
    env, rng = await start(dut)
    offsets = UNMAPPED + UNALIGNED + [offset for offset in (rng.randrange(1 << 12) for _ in range(24))
                                      if offset not in BY_OFFSET]
    for offset in offsets:
        for write in (False, True):
            prdata, pslverr, waited = await env.apb_access(write, offset, rng.getrandbits(32))
            if (prdata if not write else 0, pslverr, waited) != (0, 1, 1):
                env.error(f"APB {'write' if write else 'read'} of unmapped {offset:#05x}: PRDATA {prdata},"
                          f" PSLVERR {pslverr}, {waited} access cycles")

    # Writes to read-only registers answer PSLVERR and change nothing.
    for register in REGISTERS:
        if register.access != "RO":
            continue
        prdata, pslverr, waited = await env.apb_access(True, register.offset, 0xFFFFFFFF)
        if (pslverr, waited) != (1, 1):
            env.error(f"APB write of RO {register.name}: PSLVERR {pslverr}, {waited} access cycles")
        prdata, pslverr, waited = await env.apb_access(False, register.offset)
        if (prdata, pslverr, waited) != (register.reset, 0, 1):
            env.error(f"{register.name} reads {prdata:#010x} with PSLVERR {pslverr} after a refused write,"
                      f" expected {register.reset:#010x} with OKAY")

    # Every mapped register answers OKAY to a read.
    for register in REGISTERS:
        prdata, pslverr, waited = await env.apb_access(False, register.offset)
        if (pslverr, waited) != (0, 1):
            env.error(f"APB read of {register.name}: PSLVERR {pslverr}, {waited} access cycles")
    if int(dut.irq.value):
        env.error("irq is high")

    # The refused accesses left the slice working.
    line = address(0xA00, 70)
    env.preload(line, mixed_line(rng))
    await env.read_back([line])
    await finish(env)
