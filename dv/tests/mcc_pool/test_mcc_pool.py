import random

import cocotb

from coo_model.axi import OKAY, SLVERR
from coo_model.mcc import IRQ_POOL_EMPTY, class_register, low_water_bit
from mcc_env import MccEnv, class_blocks
from mcc_traffic import line_addr, line_of_size, random_line


async def started(dut, pages=64, **options):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=pages, **options)
    return env, rng


@cocotb.test()
async def test_m4_refill_waits_for_spill(dut):
    # Waves of eight pages are mapped in class 0 and then grown into class 1, so the class 0 list is
    # popped eight times and pushed eight times per wave, and software pushes four more each wave.
    # The list crosses its spill and refill points in both directions while the downstream B is slow.
    env, rng = await started(dut, pages=64, blocks=(20, 48, 4, 4), spare=64)
    env.watchdog = 20000
    env.set_downstream_pauses(0.7, 20, channels=("b",))
    pages = list(range(48))
    for wave in range(6):
        batch = pages[wave * 8:(wave + 1) * 8]
        await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 1), identifier=page % 8)
                        for page in batch])
        for line in range(1, 9):
            await env.wait([env.write_line(line_addr(page, line), random_line(rng), identifier=page % 8)
                            for page in batch])
        await env.give_blocks(0, 4, first=100 + 4 * wave)
        if wave % 2:
            await env.flush_and_check()
    env.set_downstream_pauses(0)
    env.result("class0_spills", env.downstream.spills[0], "transfers")
    env.result("class0_refills", env.downstream.refills[0], "transfers")
    if not env.downstream.spills[0] or not env.downstream.refills[0]:
        env.error(f"class 0 saw {env.downstream.spills[0]} spills and {env.downstream.refills[0]} refills,"
                  f" so the boundary was not crossed both ways")
    await env.read_pages(pages[:8] + pages[-8:])
    await env.finish()


@cocotb.test()
async def test_m2_pool_empty_traffic_continues(dut):
    env, rng = await started(dut, pages=16, blocks=(2, 0, 0, 0))
    await env.reg_write("IRQ_ENABLE", IRQ_POOL_EMPTY)
    await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 1)) for page in (0, 1)])
    victim = 2
    refused = env.write_line(line_addr(victim, 0), line_of_size(rng, 2), identifier=1)
    await env.wait([refused])
    if refused.resp != [SLVERR]:
        env.error(f"a write with no block free got {refused.resp}")
    await env.check_registers()

    # Traffic to the refused page and to mapped pages keeps flowing, well past 32 requests in flight. Writes
    # to mapped pages rewrite line 0 in place, because with no block left the outcome of other writes would
    # depend on the order in which the controller places writes to different lines of a page.
    issued = []
    for index in range(160):
        page = (victim, 0, 1)[index % 3]
        line = rng.randrange(64) if page != victim else rng.randrange(4)
        if index % 4 == 0:
            line = line if page == victim else 0
            issued.append(env.write_line(line_addr(page, line), line_of_size(rng, 1 if page != victim else 2),
                                         identifier=index % 16))
        else:
            issued.append(env.read(line_addr(page, line), identifier=index % 16))
    await env.wait(issued)
    await env.check_registers()
    await env.clear_error_log()

    # Blocks pushed by software let the next overflow through
    await env.give_blocks(0, 2, first=2)
    retry = env.write_line(line_addr(victim, 0), line_of_size(rng, 2), identifier=1)
    await env.wait([retry])
    if retry.resp != [OKAY]:
        env.error(f"the overflow after a push got {retry.resp}")
    await env.read_back([line_addr(page, 0) for page in range(3)])
    await env.finish()


@cocotb.test()
async def test_low_water(dut):
    env, rng = await started(dut, pages=32, blocks=(12, 4, 4, 4), low_water=(6, 0, 0, 0))
    await env.reg_write("IRQ_ENABLE", low_water_bit(0))
    await env.reg_write("IRQ_STATUS", 0x3F)
    await env.check_registers()
    for page in range(8):
        await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 1))])
        await env.settle()
        await env.check_registers()
    await env.give_blocks(0, 8, first=12)
    await env.settle()
    await env.reg_write("IRQ_STATUS", 0x3F)
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def test_push_refused(dut):
    env, rng = await started(dut, pages=8, blocks=(4, 4, 4, 4), spare=2)
    cases = ((0, 1 << 31), (0, 0xFFFFFFFF), (1, class_blocks(1, 1, 20)[0] + 1), (2, class_blocks(2, 1, 20)[0] + 2),
             (3, class_blocks(3, 1, 20)[0] + 4))
    for cls, block in cases:
        error, _ = await env.reg_write(class_register("FL_PUSH", cls), block)
        await env.check_error_log()
        await env.clear_error_log()
    # Each list takes two more, then refuses
    for cls in range(4):
        await env.give_blocks(cls, 2, first=40)
        error, _ = await env.reg_write(class_register("FL_PUSH", cls), class_blocks(cls, 1, 50)[0])
        await env.check_error_log()
        await env.clear_error_log()
    await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 4)) for page in range(4)])
    await env.finish()


@cocotb.test()
async def test_push_waits_while_spill_in_flight(dut):
    env, rng = await started(dut, pages=8, blocks=(0, 0, 0, 0), spare=64)
    env.hold_downstream(["b"])
    waited = None
    blocks = class_blocks(0, 40)
    for index, block in enumerate(blocks):
        env.universe.add((block, 0))
        push = cocotb.start_soon(env.reg_write(class_register("FL_PUSH", 0), block))
        for _ in range(300):
            await env.cycles(1)
            if push.done():
                break
        if not push.done():
            waited = index
            env.hold_downstream(["b"], held=False)
            await push
            break
    if waited is None:
        env.hold_downstream(["b"], held=False)
        env.error("40 pushes with the downstream B held never waited")
    else:
        env.log.info("push %d waited for the spill", waited)
        if waited < 16:
            env.error(f"push {waited} waited, before the 16-entry cache could be full")
    await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 1)) for page in range(8)])
    await env.finish()
