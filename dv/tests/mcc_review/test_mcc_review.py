import random

import cocotb
from cocotb.triggers import RisingEdge

from coo_model.axi import BEAT_BYTES
from coo_model.mcc import COMP_EN, ENABLE, TRANSFER_WORDS, class_register, free_list_words
from llc_env import sample
from mcc_env import FL_BASE, MccEnv
from mcc_traffic import line_addr, line_of_size

WARM_PAGES = 10
CACHED_AFTER_SETUP = 8  # one refill beat of the 24 numbers given to class 0
ANSWER_LIMIT = 3000  # cycles a waiting write is given while ENABLE is 0


async def started(dut, blocks):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=16, blocks=blocks)
    await env.settle()
    await env.wait([env.read(line_addr(page, 0)) for page in range(WARM_PAGES)])
    await env.settle()
    return env, rng


async def empty_class0_cache(env, rng):
    # Each first write to an unmapped page pops one class 0 block. The refill that the first pop
    # asks for is held at the downstream AR, so the cache runs dry while memory still holds 16.
    env.hold_downstream(["ar"])
    for page in range(CACHED_AFTER_SETUP):
        await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 4))])


@cocotb.test()
async def test_needed_class_taken_while_its_cache_refills(dut):
    env, rng = await started(dut, blocks=(24, 16, 0, 0))
    await empty_class0_cache(env, rng)

    # Class 0 still has 16 blocks in its stack, so the write must wait for the refill and take class 0.
    write = env.write_line(line_addr(CACHED_AFTER_SETUP, 0), line_of_size(rng, 4))
    await env.cycles(64)
    env.hold_downstream(["ar"], held=False)
    await env.wait([write])
    await env.settle()
    for cls in (0, 1):
        await env.reg_read(class_register("CNT_MAPPED", cls))
    await env.finish(image=False)


@cocotb.test()
async def test_write_waiting_for_refill_answered_with_enable_cleared(dut):
    env, rng = await started(dut, blocks=(24, 0, 0, 0))
    await empty_class0_cache(env, rng)

    waiting = env.write_line(line_addr(CACHED_AFTER_SETUP, 0), line_of_size(rng, 4))
    await env.cycles(64)

    # The held refill reads stack words 8 to 15 and fails, so those 8 numbers are lost and 8 stay in memory.
    # The lost numbers are taken from memory, because the model gave the waiting write the top of its own
    # list, which is one of them.
    fault = env.inject("read", FL_BASE[0] + BEAT_BYTES, count=1)
    env.model.lose_numbers(0, free_list_words(env._ram_read, FL_BASE[0] + BEAT_BYTES, TRANSFER_WORDS))
    await env.reg_write("CTRL", COMP_EN)
    env.hold_downstream(["ar"], held=False)

    start = env.cycle
    while not waiting.on_done.is_set() and env.cycle - start < ANSWER_LIMIT:
        await env.cycles(1)
    if not waiting.on_done.is_set():
        env.error(f"a write accepted with ENABLE 1 has no B {ANSWER_LIMIT} cycles after ENABLE was cleared, while"
                  " its class still has 8 blocks in memory")

    await env.reg_write("CTRL", ENABLE | COMP_EN)
    await env.wait([waiting])
    env.require_hits(fault)
    await env.finish()


@cocotb.test()
async def test_fl_count_written_while_refill_in_flight(dut):
    env, rng = await started(dut, blocks=(24, 0, 0, 0))
    env.hold_downstream(["ar"])
    await env.wait([env.write_line(line_addr(0, 0), line_of_size(rng, 4))])

    # Disabled and not busy, but the held refill of class 0 is in flight, so the count write is refused.
    await env.reg_write("CTRL", COMP_EN)
    if not refill_offered(env, 0):
        env.error("the refill of class 0 is not held at the downstream AR")
    env.model.lists_in_flight.add(0)
    written = 4
    await env.reg_write(class_register("FL_COUNT", 0), written, apply=False)
    env.model.lists_in_flight.discard(0)
    env.hold_downstream(["ar"], held=False)
    await env.settle()

    count = await env.reg_read(class_register("FL_COUNT", 0), check=False)
    cached = await env.reg_read(class_register("FL_CACHED", 0), check=False)
    env.result("fl_count_after_refill", count, "entries")
    env.result("fl_cached_after_refill", cached, "entries")
    cap = env.model.fl_cap[0]
    if count is None or count > cap:
        env.error(f"FL_COUNT0 reads {count:#x} after it was written with {written} while a refill was open, above"
                  f" FL_CAP0 {cap}")
    env.final()


@cocotb.test()
async def test_pool_empty_logs_the_write_address(dut):
    env = await MccEnv.create(dut)
    await env.setup(pages=4, blocks=(0, 0, 0, 0))

    # A narrow write into the second half of a line of an unmapped page, with no block to be had
    addr = line_addr(1, 5, 0x24)
    await env.wait([env.write_partial(addr, int.from_bytes(bytes([0xA5]) * 32, "little"), size=2)])
    await env.check_registers()
    env.final()


@cocotb.test()
async def test_old_blocks_pushed_past_the_cap_stay_free(dut):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=32, blocks=(8, 32, 0, 0), spare=16)
    env.watchdog = 20000
    cap = env.model.fl_cap[0]

    # Software gives class 0 its 24 blocks eight at a time, and pages take them all. FL_CAP0 counts the
    # blocks that pages own as well, as the specification requires.
    pages = list(range(24))
    for round_index in range(3):
        batch = pages[8 * round_index:8 * round_index + 8]
        if round_index:
            await env.give_blocks(0, len(batch), first=8 * round_index)
        await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 4), identifier=page % 8)
                        for page in batch])
    await env.settle()
    if sum(cls == 0 for _, cls in env.universe) > cap:
        env.error(f"the test gave class 0 more blocks than FL_CAP0 {cap}")

    # Nine raw lines overflow class 0, so every page moves to class 1 and frees its class 0 block. The list
    # fills to exactly its cap, and every old block stays free.
    for line in range(1, 9):
        await env.wait([env.write_line(line_addr(page, line), line_of_size(rng, 4), identifier=page % 8)
                        for page in pages])
    await env.settle()
    counts, cached = await env.free_counts()
    env.result("class0_free_after_moves", counts[0] + cached[0], "blocks")
    if env.model.free_count(0) != cap or env.model.dropped:
        env.error(f"the model holds {env.model.free_count(0)} class 0 blocks and dropped {env.model.dropped},"
                  f" expected the list full at {cap}")
    await env.finish()


@cocotb.test()
async def test_md_misses_count_fills_issued(dut):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    same_set = [128 * index for index in range(6)]
    await env.setup(pages=same_set[-1] + 1)

    # Four dirty entries fill set 0. With W held, the first dirty victim's write-back holds the
    # metadata write channel, so the second one stays queued behind it.
    for page in same_set[:4]:
        await env.wait([env.write_line(line_addr(page, 0), line_of_size(rng, 2))])
    await env.settle()
    env.hold_downstream(["w"])
    for page in same_set[4:]:
        await env.wait([env.read(line_addr(page, 0))])

    # The evicted entry of page 128 comes back from the write-back buffer with no memory read.
    fills = env.downstream.md_fills
    await env.wait([env.read(line_addr(same_set[1], 0))])
    env.result("md_fills_for_queued_entry", env.downstream.md_fills - fills, "fills")
    env.hold_downstream(["w"], held=False)
    await env.finish(image=False)


class SpillWatch:
    """Cycles of the count write's completion and of each class 0 spill's first AWVALID, on one clock."""

    def __init__(self, env, count_offset):
        self.env = env
        self.count_offset = count_offset
        self.cycle = 0
        self.spills = []
        self.responses = []
        self.count_writes = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        offered = False
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            valid = sample(dut.m_axi_awvalid) and FL_BASE[0] <= (sample(dut.m_axi_awaddr) or 0) < FL_BASE[1]
            if valid and not offered:
                self.spills.append(self.cycle)
            offered = bool(valid and not sample(dut.m_axi_awready))
            if sample(dut.m_axi_bvalid) and sample(dut.m_axi_bready):
                self.responses.append(self.cycle)
            if sample(dut.s_apb_psel) and sample(dut.s_apb_penable) and sample(dut.s_apb_pready) \
                    and sample(dut.s_apb_pwrite) and sample(dut.s_apb_paddr) == self.count_offset:
                self.count_writes.append(self.cycle)

    def stop(self):
        self.task.cancel()


async def until(env, cycle):
    while env.cycle < cycle:
        await env.cycles(1)


@cocotb.test()
async def test_fl_count_written_as_spill_starts(dut):
    env = await MccEnv.create(dut)
    stacked = 8
    count_offset = class_register("FL_COUNT", 0)
    outcomes = {}
    problems = []  # reported at the end, so that every timing of the sweep runs

    for delay in range(12):
        if delay:
            await env.reset()
        await env.setup(pages=8, blocks=(stacked, 0, 0, 0), spare=64, enable=False)

        # Sixteen pushes fill the cache and start a spill, whose B is held. Eight more fill the cache
        # again, so the next spill starts once that B is released, and the watch sees only that one.
        env.hold_downstream(["b"])
        await env.give_blocks(0, 16, first=stacked)
        await env.cycles(40)
        await env.give_blocks(0, 8, first=stacked + 16)
        await env.cycles(40)
        watch = SpillWatch(env, count_offset)

        # The count is written with the stack that memory holds after the first spill, timed across
        # the start of the second one.
        release = env.cycle + 10
        written = stacked + TRANSFER_WORDS
        refused = []

        async def count_write():
            await until(env, release + delay - 2)
            _, error, _ = await env.apb_access(True, count_offset, written)
            refused.append(error)

        writer = cocotb.start_soon(count_write())
        await until(env, release)
        env.hold_downstream(["b"], held=False)
        await writer
        await env.settle()
        watch.stop()
        if len(watch.spills) != 1 or len(watch.count_writes) != 1 or len(watch.responses) != 2:
            env.error(f"delay {delay}: spills seen at {watch.spills}, B at {watch.responses}, count writes at"
                      f" {watch.count_writes}")
            env.check()
        write = watch.count_writes[0]
        first_b, second_b = watch.responses
        relative = write - watch.spills[0]

        # A write while either spill is in flight is refused and changes nothing. One after the second
        # spill's B is taken, and the numbers that spill wrote above the written count leave the list.
        # Between the two spills, and in the cycle after a B, the write may go either way, and the
        # second spill then starts from the count that memory holds.
        in_flight = write <= first_b or watch.spills[0] <= write <= second_b
        after = write > second_b + 1
        if refused[0] not in (0, 1) or (in_flight and not refused[0]) or (after and refused[0]):
            problems.append(f"count write {relative} cycles from the second spill's AWVALID (B at"
                            f" {first_b - watch.spills[0]} and {second_b - watch.spills[0]}): PSLVERR"
                            f" {refused[0]}")
        spilled = free_list_words(env._ram_read, FL_BASE[0] + 4 * written, TRANSFER_WORDS)
        if not refused[0] and write > second_b:
            env.model.count_written(0, spilled)

        counts, cached = await env.free_counts()
        expected = env.model.free_count(0)
        outcomes[relative] = (counts[0], cached[0])
        env.log.info("count write %d cycles from the second spill's AWVALID (B at %d and %d), PSLVERR %s: FL_COUNT"
                     " %d, FL_CACHED %d", relative, first_b - watch.spills[0], second_b - watch.spills[0],
                     refused[0], counts[0], cached[0])
        if counts[0] + cached[0] != expected:
            problems.append(f"count write {relative} cycles from the second spill's AWVALID, PSLVERR {refused[0]}:"
                            f" FL_COUNT {counts[0]} + FL_CACHED {cached[0]}, expected {expected}")
        await env.flush_and_check()

    for relative, (count, cached) in sorted(outcomes.items()):
        env.result(f"fl_count_write_at_{relative}", count, "entries")
    for problem in problems:
        env.error(problem)
    env.final()


def refill_offered(env, cls):
    """True while the downstream AR of a refill of the class is offered and not taken."""
    dut = env.dut
    addr = sample(dut.m_axi_araddr) or 0
    return bool(sample(dut.m_axi_arvalid)) and FL_BASE[cls] <= addr < FL_BASE[cls + 1] \
        and not sample(dut.m_axi_arready)
