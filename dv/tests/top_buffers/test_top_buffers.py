"""Line buffers at their limits: MSHRs, the W buffer and the write-back buffer under back-pressure."""

import random

import cocotb

import cover_points
from coo_model.registers import MAINT_BUSY, maint_command
from llc_env import LlcEnv
from traffic import address, mixed_line, random_line, sblock_lines


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


async def until(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            env.error(f"{what} did not happen within {limit} cycles")
            env.check()
        await env.cycles(1)


def check_memory(env, lines, when):
    for line in lines:
        if env.memory_line(line) != env.model.line(line):
            env.error(f"{when}, memory holds {env.memory_line(line).hex()} at {line:#x},"
                      f" expected {env.model.line(line).hex()}")


# EVERY LINE BUFFER FULL
@cocotb.test()
async def test_line_buffers_full(dut):
    env, rng = await start(dut, watchdog=10000)
    sets = list(range(400, 416))
    maint_set = 420

    # Every super-block of the 16 sets has one dirty line, so each eviction takes one write-back.
    dirty = [address(0x10 + tag, set_index) for set_index in sets for tag in range(8)]
    await env.wait([env.write_line(line, random_line(rng), identifier=index % 8) for index, line in enumerate(dirty)])
    # Every super-block of the maintenance set is dirty in all four lines, so a clean needs the whole pool.
    pool_lines = [line for tag in range(0x30, 0x38) for line in sblock_lines(tag, maint_set)]
    await env.wait([env.write_line(line, mixed_line(rng), identifier=index % 8)
                    for index, line in enumerate(pool_lines)])

    env.set_upstream_pauses(0.3, 6)
    env.set_downstream_pauses(0.3, 4, channels=("ar", "aw", "w"))
    env.hold_downstream(["r", "b"])

    # 32 misses to new super-blocks, two in each set, wait for fill data.
    misses = []
    for index in range(32):
        line = address(0x40 + index // 16, sets[index % 16], rng.randrange(4))
        env.preload(line, random_line(rng))
        misses.append(env.read(line, identifier=index % 24))
    await until(env, lambda: all(t.handshake_cycle is not None for t in misses), 2000, "acceptance of 32 misses")
    await until(env, lambda: len(env.downstream.fills) == 12, 2000, "12 fills on the bus")
    await env.cycles(300)
    fills_held = len(env.downstream.fills)
    env.result("buffers_fills_outstanding_with_32_misses", fills_held, "fills")
    if fills_held != 12:
        env.error(f"{fills_held} fills outstanding with 32 misses waiting, expected the limit of 12")

    # Full-line writes to 16 of the missing lines wait for their MSHRs and hold their W data.
    writes = [env.write_line(misses[index].request.line, random_line(rng), identifier=0x80 + index % 4)
              for index in range(16)]
    extra = env.write_line(address(0x50, 430), random_line(rng), identifier=0x90)
    await env.cycles(600)
    held = sum(t.last_w_cycle is not None and not t.done for t in writes + [extra])
    env.result("buffers_w_lines_held", held, "lines")
    env.log.info("%d writes hold their W data, the 17th write %s its W beats", held,
                 "has delivered" if extra.last_w_cycle is not None else "still holds")
    if held < 16:
        env.error(f"only {held} writes to lines with a live MSHR had their W data accepted, expected 16")

    # Fill data return while B stays held. Each INSTALL evicts one dirty line into its reservation, and
    # the clean of a super-block with four dirty lines takes the whole eviction pool.
    env.hold_downstream(["r"], held=False)
    await until(env, lambda: len(env.downstream.writebacks) >= 12, 3000, "12 write-backs waiting for B")
    await env.reg_write("MAINT_CMD", maint_command(maint_set, 0, False))
    await until(env, lambda: len(env.downstream.writebacks) >= 16, 3000, "16 write-backs waiting for B")
    await env.cycles(200)
    env.result("buffers_writebacks_outstanding", len(env.downstream.writebacks), "write-backs")
    if not await env.reg_read("MAINT_STATUS") & MAINT_BUSY:
        env.error("BUSY cleared while the clean's write-backs wait for B")

    env.set_downstream_pauses(0.3, 6, channels=("ar", "r", "aw", "w", "b"))
    await env.wait_maint()
    await env.wait(misses + writes + [extra])
    env.set_upstream_pauses(0.0)
    env.set_downstream_pauses(0.0)
    env.result("buffers_writebacks_outstanding_max", env.downstream.max_writebacks, "write-backs")
    env.result("buffers_fills_outstanding_max", env.downstream.max_fills, "fills")
    touched = dirty + pool_lines + [t.request.line for t in misses + [extra]]
    await env.read_back(touched)
    for set_index in sets + [maint_set, 430]:
        await env.maint_set(set_index, True)
    check_memory(env, touched, "after flushing every set")
    await finish(env)
