import random

import cocotb

from coo_model.mcc import CMD_FLUSH, CMD_FORMAT, COMP_EN, ENABLE, STATUS_BUSY
from mcc_env import MccEnv
from mcc_traffic import issue_random, line_addr, line_of_size, run_random

LONG_FORMAT_PAGES = 4096


async def started(dut, pages=16, **options):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=pages, **options)
    return env, rng


async def traffic_until(env, rng, done, pages, identifiers=(0, 1, 2, 3, 4, 5), in_flight=16):
    """Random requests until the event is set, then wait for them."""
    issued = []
    while not done():
        if len(env.upstream.pending) < in_flight:
            issued.append(issue_random(env, rng, pages, identifiers, write_share=0.5))
        await env.cycles(1)
    await env.wait(issued)
    return issued


@cocotb.test()
async def test_flush_then_image(dut):
    env, rng = await started(dut, blocks=(24, 24, 24, 24))
    await run_random(env, rng, 400, list(range(8)), list(range(4)))
    await env.settle()
    await env.flush_and_check()
    await env.reg_read("FL_CACHED0")
    await run_random(env, rng, 200, list(range(4, 12)), list(range(4)))
    await env.finish()


@cocotb.test()
async def test_flush_under_traffic(dut):
    env, rng = await started(dut, blocks=(24, 24, 24, 24))
    env.set_downstream_pauses(0.2, 3)
    for _ in range(3):
        state = {"done": False}

        async def flush():
            await env.cycles(rng.randrange(50, 300))
            await env.command(CMD_FLUSH, traffic=True)
            state["done"] = True

        task = cocotb.start_soon(flush())
        await traffic_until(env, rng, lambda: state["done"], list(range(10)))
        await task
    env.set_downstream_pauses(0)
    await env.finish()


@cocotb.test()
async def test_format_under_traffic(dut):
    env, rng = await started(dut, blocks=(48, 48, 48, 48))
    await run_random(env, rng, 200, list(range(8)), list(range(4)))
    for round_index in range(2):
        state = {"done": False}

        async def format_now():
            await env.cycles(rng.randrange(50, 200))
            await env.command(CMD_FORMAT, traffic=True)
            state["done"] = True

        task = cocotb.start_soon(format_now())
        await traffic_until(env, rng, lambda: state["done"], list(range(8)))
        await task
        await env.read_back([line_addr(page, line) for page in range(8) for line in range(0, 64, 9)])
        await run_random(env, rng, 150, list(range(8)), list(range(4)))
    # The blocks mapped before each FORMAT are no longer on any list or page, so they leave the check
    await env.finish()


@cocotb.test()
async def test_enable_under_traffic(dut):
    env, rng = await started(dut, blocks=(32, 32, 32, 32))
    env.set_downstream_pauses(0.2, 3)
    for ctrl in (COMP_EN, ENABLE | COMP_EN, COMP_EN, ENABLE | COMP_EN):
        state = {"done": False}

        async def toggle():
            await env.cycles(rng.randrange(30, 200))
            await env.reg_write("CTRL", ctrl)
            state["done"] = True

        task = cocotb.start_soon(toggle())
        await traffic_until(env, rng, lambda: state["done"], list(range(8)))
        await task
        await env.cycles(20)

    # COMP_EN is changed at rest, because the specification ties only ENABLE to the address handshake
    await env.settle()
    await env.reg_write("CTRL", ENABLE)
    await run_random(env, rng, 150, list(range(8)), list(range(4)))
    await env.settle()
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await run_random(env, rng, 150, list(range(8)), list(range(4)))
    env.set_downstream_pauses(0)
    await env.finish()


@cocotb.test()
async def test_command_while_busy(dut):
    env, rng = await started(dut, pages=LONG_FORMAT_PAGES, enable=False)
    await env.reg_write("CMD", CMD_FORMAT)
    await env.cycles(4)
    status = await env.reg_read("STATUS", check=False)
    if not status & STATUS_BUSY:
        env.error(f"STATUS reads {status:#x} during a FORMAT of {LONG_FORMAT_PAGES} pages")
    env.model.busy = True
    error, _ = await env.reg_write("CMD", CMD_FLUSH)
    for name, value in (("PAGE_COUNT", 8), ("MD_BASE_LO", 0x1000), ("FL_CAP0", 1)):
        error, _ = await env.reg_write(name, value, apply=False)
        if not error:
            env.error(f"{name} was written while BUSY")
    await env.wait_idle()
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.wait([env.write_line(line_addr(LONG_FORMAT_PAGES - 1, 63), line_of_size(rng, 2))])
    await env.finish()


@cocotb.test()
async def test_format_enabled_and_disabled(dut):
    env, rng = await started(dut)
    await env.wait([env.write_line(line_addr(page, page), line_of_size(rng, 3)) for page in range(6)])
    await env.command(CMD_FORMAT)
    await env.check_registers()
    await env.read_back([line_addr(page, page) for page in range(6)])
    await env.wait([env.write_line(line_addr(page, 1), line_of_size(rng, 1)) for page in range(3)])
    await env.reg_write("CTRL", COMP_EN)
    await env.command(CMD_FORMAT)
    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.read_back([line_addr(page, 1) for page in range(3)])
    await env.finish()
