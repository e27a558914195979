import random

import cocotb

from coo_model.axi import SLVERR
from coo_model.mcc import CMD_FORMAT, OFFSET, REGISTERS
from mcc_env import READY_LIMIT, MccEnv
from mcc_traffic import issue_random, line_addr, line_of_size, run_random


async def check_reset_values(env):
    for register in REGISTERS:
        if register.access == "WO":
            continue
        data, error, cycles = await env.apb_access(False, register.offset)
        if error or cycles != 1 or data != register.reset:
            env.error(f"{register.name} reads {data} with PSLVERR {error} after {cycles} cycles, reset value"
                      f" {register.reset:#x}")


async def traffic_then_reset(env, rng, pages, cycles):
    """Random traffic with back-pressure, cut by a reset after the given number of cycles."""
    start = env.cycle
    while env.cycle - start < cycles:
        if len(env.upstream.pending) < 24:
            issue_random(env, rng, pages, list(range(8)), write_share=0.6)
        await env.cycles(1)
    pending = len(env.upstream.pending)
    downstream = env.downstream.outstanding()
    env.log.info("reset with %d upstream requests and %d downstream bursts open", pending, downstream)
    await env.reset(cycles=rng.randrange(1, 12))
    return pending, downstream


@cocotb.test()
async def test_reset_values(dut):
    env = await MccEnv.create(dut)
    await check_reset_values(env)
    await env.setup(pages=8)
    await env.wait([env.write_line(line_addr(0), bytes(range(64)))])
    await env.reset()
    await check_reset_values(env)
    env.final()


@cocotb.test()
async def test_access_in_first_cycle_after_reset(dut):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=8)
    for round_index in range(3):
        issue_random(env, rng, [0, 1], [0, 1])
        await env.cycles(rng.randrange(2, 20))
        await env.reset(wait_ready=False)
        if round_index == 0:
            data, error, cycles = await env.apb_access(False, OFFSET["ID"])
            if data != 0x434F4D43 or error or cycles != 1:
                env.error(f"ID read in the first cycle after reset gave {data} PSLVERR {error} in {cycles} cycles")
        else:
            read = env.read(line_addr(0, 1), identifier=round_index)
            write = env.write_line(line_addr(1, 1), line_of_size(rng, 2), identifier=round_index)
            await env.wait([read, write])
            for transaction in (read, write):
                waited = transaction.handshake_cycle - env.reset_release_cycle
                if waited > READY_LIMIT:
                    env.error(f"{transaction.describe()} offered in the first cycle after reset was accepted"
                              f" {waited} cycles later, the specification allows {READY_LIMIT}")
            if read.resp != [SLVERR, SLVERR] or write.resp != [SLVERR]:
                env.error(f"requests in the first cycle after reset got {read.resp} and {write.resp}, ENABLE is 0")
        await env.wait_ready()
        await env.setup(pages=8)
        await env.wait([env.write_line(line_addr(0, 2), line_of_size(rng, 3)), env.read(line_addr(0, 2))])
    await env.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    pages = list(range(8))
    for round_index in range(4):
        await env.setup(pages=12, blocks=(24, 24, 24, 24))
        env.set_upstream_pauses(0.2, 3)
        env.set_downstream_pauses(0.3, 5)
        await traffic_then_reset(env, rng, pages, rng.randrange(200, 1200))
    await env.setup(pages=12, blocks=(24, 24, 24, 24))
    env.set_upstream_pauses(0)
    env.set_downstream_pauses(0)
    await run_random(env, rng, 300, pages, list(range(4)))
    await env.finish()


@cocotb.test()
async def test_reset_during_repack_and_format(dut):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=2048, blocks=(16, 16, 16, 16))
    await env.wait([env.write_line(line_addr(0, line), line_of_size(rng, 4)) for line in range(16)])
    for delay in (3, 12, 40):
        env.write_line(line_addr(0, 20 + delay % 7), line_of_size(rng, 4))
        await env.cycles(delay)
        await env.reset()
        await env.setup(pages=2048, blocks=(16, 16, 16, 16), format=False, enable=False)
        await env.reg_write("CMD", CMD_FORMAT)
        await env.cycles(20 + delay)
        await env.reset()
        await env.setup(pages=2048, blocks=(16, 16, 16, 16))
        await env.wait([env.write_line(line_addr(0, line), line_of_size(rng, 4)) for line in range(16)])
    await env.finish()


@cocotb.test()
async def test_reset_after_flush_keeps_data(dut):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=12, blocks=(24, 24, 24, 24))
    await run_random(env, rng, 500, list(range(8)), list(range(4)))
    await env.settle()
    await env.flush_and_check()
    await env.reset()
    await env.setup_again()
    await env.read_pages(list(range(8)))
    await run_random(env, rng, 200, list(range(8)), list(range(4)))
    await env.finish()
