import functools
import os
import random

import cocotb

from coo_model.axi import SLVERR
from coo_model.mcc import (CLASSES, CMD_FLUSH, COMP_EN, ENABLE, ENTRY_BYTES, INFLATION_BYTES, INFLATION_SLOTS,
                           IRQ_ERROR, IRQ_POOL_EMPTY, LINES, SEGMENT_BYTES, TOP_CLASS, class_bytes, split)
from mcc_env import MccEnv, TestFailure
from mcc_traffic import any_line, issue_random, line_addr, line_of_size, random_line, read_shape, write_beats

SCALE = max(1, int(os.environ.get("COO_STRESS_SCALE", "1")))
IDENTIFIERS = list(range(256))


def stress(test):
    """A cocotb test that prints the command repeating it when it fails."""

    @functools.wraps(test)
    async def run(dut):
        env = await MccEnv.create(dut, watchdog=20000)
        try:
            await test(env, random.Random(env.rng.random()))
        except (TestFailure, AssertionError):
            scale = f" STRESS_SCALE={SCALE} SUITE_TIMEOUT={600 * SCALE}" if SCALE > 1 else ""
            print(f"REPRODUCE {env.reproduce(test.__name__)}{scale}", flush=True)
            raise

    return cocotb.test()(run)


# TRAFFIC
async def run_traffic(env, rng, count, issue, in_flight=24, gap=0.3):
    """count requests from issue(), at most in_flight open, then wait for every answer. issue() returns None
    when it has nothing to send yet."""
    issued = []
    while len(issued) < count:
        while len(env.upstream.pending) >= in_flight:
            await env.cycles(1)
        transaction = issue()
        if transaction is None:
            await env.cycles(1)
            continue
        issued.append(transaction)
        if rng.random() < gap:
            await env.cycles(rng.randrange(4))
    await env.wait(issued)
    return issued


def busy_pages(env):
    """Pages with a write still open."""
    return {transaction.request.addr >> 12 for transaction in env.upstream.pending if transaction.kind == "write"}


def sized_line(env, rng, weights):
    size = rng.choices(range(5), weights)[0]
    return line_of_size(rng, size, env.model.compression)


def partial_write(env, rng, addr, density, identifier, lock=0):
    shape = read_shape(rng, addr)
    offset, length, size, burst = shape
    return env.write(offset, write_beats(rng, shape, density), identifier, length=length, size=size, burst=burst,
                     lock=lock)


async def restart(env, **options):
    """A new table and new free lists. The caches are flushed first with ENABLE cleared, because numbers
    still cached would otherwise stay on the lists that the new counts replace."""
    await env.reg_write("CTRL", COMP_EN)
    await env.command(CMD_FLUSH)
    await env.setup(**options)


async def rest_check(env, image=True):
    env.set_upstream_pauses(0)
    env.set_downstream_pauses(0)
    await env.settle()
    await env.check_registers()
    if image:
        await env.flush_and_check()


# PLACEMENT NEAR THE LIMITS
def placement(entry, line, size):
    """Case of a write of the size to the line, and the bytes left above the packed area and slots after it."""
    if not entry.mapped:
        return ("repack", None) if size else ("zero", None)
    taken = entry.inflations
    if entry.inflation_slot(line) is not None or size <= entry.slot[line]:
        return "in_place", entry.size - entry.packed_bytes - INFLATION_BYTES * taken
    room = entry.size - entry.packed_bytes - INFLATION_BYTES * (taken + 1)
    if taken < INFLATION_SLOTS and room >= 0:
        return "inflation", room
    return "repack", None


def edge_score(entry, line, size):
    """How close a write takes its page to an inflation or class limit."""
    case, room = placement(entry, line, size)
    if case == "inflation":
        return 2 + entry.inflations / 2 + (1 if room < INFLATION_BYTES else 0)
    if case == "repack":
        stored = list(entry.stored) if entry.mapped else [0] * LINES
        stored[line] = size
        packed = SEGMENT_BYTES * sum(stored)
        for cls in range(TOP_CLASS):
            if 0 <= class_bytes(cls) - packed < INFLATION_BYTES or 0 < packed - class_bytes(cls) <= INFLATION_BYTES:
                return 3
        return 1
    return 1 if case == "in_place" else 0


def edge_write(env, rng, pages, identifiers):
    """A full-line write chosen among a few candidates for the page limit it comes closest to. Writes to one
    page are kept one at a time, so the model places them in the controller's order."""
    free = [page for page in pages if page not in busy_pages(env)]
    if not free:
        return None
    page = rng.choice(free)
    entry = env.model.entry(page)
    best = None
    for _ in range(6):
        line = rng.randrange(LINES)
        size = rng.choices(range(5), (1, 3, 3, 2, 3))[0]
        score = edge_score(entry, line, size) + rng.random()
        if best is None or score > best[0]:
            best = (score, line, size)
    _, line, size = best
    return env.write_line(line_addr(page, line), line_of_size(rng, size, env.model.compression),
                          rng.choice(identifiers))


def repack_classes(env):
    """(old, new) classes of every repack seen at the handshakes from now on."""
    seen = set()
    previous = env.extra_handshake

    def watch(transaction):
        if transaction.kind == "write" and getattr(transaction, "case", None) in (
                "repack_first", "repack", "repack_class_change"):
            seen.add(env.model.last_repack)
        if previous is not None:
            previous(transaction)

    env.extra_handshake = watch
    return seen


@stress
async def test_repack_every_class(env, rng):
    pages = list(range(10))
    await env.setup(pages=16, blocks=(48, 32, 24, 16))
    seen = repack_classes(env)

    # Small lines map every page, two pages fill up to class 3, and zero and mixed lines make the others grow
    # and shrink, so every class is left and entered
    phases = (((3, 4, 2, 1, 0), pages, 0.7), ((0, 0, 0, 1, 6), pages[:2], 0.9), ((1, 1, 2, 3, 6), pages[2:], 0.7),
              ((6, 3, 1, 0, 0), pages, 0.7), ((1, 2, 2, 3, 4), pages, 0.7))
    for _ in range(SCALE):
        for weights, chosen, write_share in phases:
            def issue():
                addr = line_addr(rng.choice(chosen), rng.randrange(LINES))
                if rng.random() < write_share:
                    return env.write_line(addr, sized_line(env, rng, weights), rng.choice(IDENTIFIERS))
                return env.read(addr, rng.choice(IDENTIFIERS))

            await run_traffic(env, rng, 160, issue, in_flight=rng.choice((4, 16, 32)))
        await rest_check(env)

    # Scarce lists of classes 0 and 1 send repacks to a larger class. Repacks of different pages take blocks
    # in a free order, so writes go one at a time here while reads run alongside.
    await restart(env, pages=16, blocks=(3, 2, 24, 16))
    for _ in range(60 * SCALE):
        page = rng.choice(pages)
        reads = [env.read(line_addr(page, rng.randrange(LINES)), rng.choice(IDENTIFIERS)) for _ in range(3)]
        write = env.write_line(line_addr(page, rng.randrange(LINES)), sized_line(env, rng, (2, 4, 3, 1, 2)),
                               rng.choice(IDENTIFIERS))
        await env.wait(reads + [write])
    await rest_check(env)
    await env.read_pages(pages[:4])

    targets = {new for _, new in seen}
    sources = {old for old, _ in seen}
    env.log.info("repacks seen (old class, new class): %s", sorted(seen, key=str))
    missing = [f"into class {cls}" for cls in range(CLASSES) if cls not in targets]
    missing += [f"out of class {cls}" for cls in range(TOP_CLASS) if cls not in sources]
    if missing:
        env.error(f"no repack {', '.join(missing)}, so the stimulus did not reach every class")
    await env.finish()


@stress
async def test_inflation_limits(env, rng):
    pages = list(range(8))
    await env.setup(pages=12, blocks=(48, 32, 24, 16))
    seen = repack_classes(env)
    cases = {}
    previous = env.extra_handshake

    def count(transaction):
        if transaction.kind == "write":
            case = getattr(transaction, "case", None)
            entry = env.model.entry(split(transaction.request.addr)[0])
            if case == "inflation":
                cases[(entry.cls, entry.inflations - 1)] = cases.get((entry.cls, entry.inflations - 1), 0) + 1
            cases[case] = cases.get(case, 0) + 1
        previous(transaction)

    env.extra_handshake = count

    # A write that finds every page busy is retried, so that reads do not take its share
    choice = {"write": None}

    def issue():
        if choice["write"] is None:
            choice["write"] = rng.random() < 0.75
        if choice["write"]:
            transaction = edge_write(env, rng, pages, IDENTIFIERS)
        else:
            transaction = env.read(line_addr(rng.choice(pages), rng.randrange(LINES)), rng.choice(IDENTIFIERS))
        if transaction is not None:
            choice["write"] = None
        return transaction

    # Without class 0 blocks the small pages take class 1, where all eight inflation slots fit. No list
    # of a needed class ever runs empty, so the class a repack takes does not depend on the order of repacks.
    for blocks in ((48, 32, 24, 16), (0, 48, 24, 16)):
        if blocks[0] == 0:
            await restart(env, pages=12, blocks=blocks)
        for _ in range(SCALE):
            await run_traffic(env, rng, 250, issue, in_flight=16)
            await rest_check(env)
        await env.read_pages(pages[:2])
    env.log.info("write cases %s, repacks %s", sorted(cases.items(), key=str), sorted(seen, key=str))
    last = [key for key in cases if isinstance(key, tuple) and key[1] == INFLATION_SLOTS - 1]
    if not last:
        env.error("no write took the last inflation slot of a page")
    await env.finish()


# PARTIAL WRITES
@stress
async def test_sparse_partial_writes(env, rng):
    pages = list(range(6))
    await env.setup(pages=8, blocks=(48, 32, 24, 16), compression=rng.random() < 0.9)
    env.set_upstream_pauses(0.2, 3)
    env.set_downstream_pauses(0.2, 4)

    # Strobes from none at all to a few bytes, over lines of every size
    for density in (0.02, 0.1, 0.3, 0.0):
        def issue():
            addr = line_addr(rng.choice(pages), rng.randrange(16))
            identifier = rng.choice(IDENTIFIERS[:32])
            choice = rng.random()
            if choice < 0.2:
                return env.write_line(addr, any_line(rng), identifier)
            if choice < 0.7:
                return partial_write(env, rng, addr, density, identifier)
            shape = read_shape(rng, addr)
            return env.read(shape[0], identifier, length=shape[1], size=shape[2], burst=shape[3])

        await run_traffic(env, rng, 150 * SCALE, issue)
    await rest_check(env)
    await env.read_pages(pages)
    await env.finish()


# ONE PAGE FROM MANY IDS
@stress
async def test_one_page_many_ids(env, rng):
    await env.setup(pages=4, blocks=(16, 16, 16, 16))
    env.set_downstream_pauses(0.3, 5)
    page = 1
    for burst_index in range(8 * SCALE):
        # A handful of lines, so reads and writes of one line are in flight together. Some are exclusive.
        lines = rng.sample(range(LINES), rng.choice((1, 2, 4)))
        identifiers = rng.sample(IDENTIFIERS, rng.choice((8, 32, 64)))
        issued = []
        for _ in range(rng.randrange(24, 48)):
            while len(env.upstream.pending) >= 32:
                await env.cycles(1)
            addr = line_addr(page, rng.choice(lines))
            identifier = rng.choice(identifiers)
            lock = int(rng.random() < 0.1)
            choice = rng.random()
            if choice < 0.3:
                issued.append(env.write_line(addr, any_line(rng), identifier))
            elif choice < 0.5:
                issued.append(partial_write(env, rng, addr, rng.choice((0.05, 0.5, 1.0)), identifier, lock))
            else:
                shape = read_shape(rng, addr)
                issued.append(env.read(shape[0], identifier, length=shape[1], size=shape[2], burst=shape[3],
                                       lock=lock))
        await env.wait(issued)
        if burst_index % 4 == 3:
            await rest_check(env)
    await rest_check(env)
    await env.read_pages([page])
    await env.finish()


# METADATA CACHE THRASHING
THRASH_PAGES = 1200  # more than twice the 512 entries of the metadata cache


@stress
async def test_metadata_thrash(env, rng):
    await env.setup(pages=THRASH_PAGES, blocks=(320, 96, 32, 16))
    env.set_downstream_pauses(0.2, 4)
    hot = list(range(8))
    mapped = []

    # Scattered first writes map pages all over the table
    def scatter():
        page = rng.randrange(THRASH_PAGES)
        if rng.random() < 0.6:
            mapped.append(page)
            return env.write_line(line_addr(page, rng.randrange(LINES)), sized_line(env, rng, (0, 4, 3, 1, 1)),
                                  rng.choice(IDENTIFIERS))
        return env.read(line_addr(page, rng.randrange(LINES)), rng.choice(IDENTIFIERS))

    await run_traffic(env, rng, 250 * SCALE, scatter, in_flight=32)
    fills = env.downstream.md_fills
    writebacks = env.downstream.md_writebacks

    # Reads stride through the whole table while mapped and hot pages are rewritten, so dirty entries are
    # evicted and filled again under traffic
    targets = sorted(set(mapped))
    stride = {"page": 0}

    def sweep():
        choice = rng.random()
        if choice < 0.75:
            stride["page"] = (stride["page"] + 7) % THRASH_PAGES
            return env.read(line_addr(stride["page"], rng.randrange(LINES)), rng.choice(IDENTIFIERS), length=0)
        page = rng.choice(hot) if choice < 0.85 else rng.choice(targets)
        addr = line_addr(page, rng.randrange(LINES))
        if rng.random() < 0.7:
            return env.write_line(addr, sized_line(env, rng, (2, 3, 1, 0, 0)), rng.choice(IDENTIFIERS))
        return env.read(addr, rng.choice(IDENTIFIERS))

    await run_traffic(env, rng, 900 * SCALE, sweep, in_flight=32, gap=0.1)
    await rest_check(env)
    env.result("thrash_sweep_md_fills", env.downstream.md_fills - fills, "bursts")
    env.result("thrash_sweep_md_writebacks", env.downstream.md_writebacks - writebacks, "bursts")
    if env.downstream.md_writebacks == writebacks or env.downstream.md_fills == fills:
        env.error(f"the sweep made {env.downstream.md_fills - fills} fills and"
                  f" {env.downstream.md_writebacks - writebacks} write-backs, so no dirty entry was evicted")
    await env.read_back([line_addr(page, line) for page in targets[:40] for line in (0, 31, 63)])
    await env.finish()


# FREE LISTS CROSSING THEIR TRANSFER POINTS
@stress
async def test_free_list_churn(env, rng):
    pages = list(range(12))
    marks = (24, 24, 4, 4)
    await env.setup(pages=16, blocks=(40, 40, 26, 26), low_water=marks, spare=64)
    await env.reg_write("IRQ_ENABLE", 0x3F)
    env.set_downstream_pauses(0.3, 8, channels=("b", "r"))
    pushed = [0] * CLASSES

    # Pages grow into class 1 and shrink back in waves, so each list is popped and pushed past its cache
    # size. A shrinking page keeps its class until zero lines and new small lines use up its inflation
    # slots and it repacks.
    for wave in range(4 * SCALE):
        growing = wave % 2 == 0

        def issue():
            page = rng.choice(pages)
            if rng.random() < 0.2:
                return env.read(line_addr(page, rng.randrange(LINES)), rng.choice(IDENTIFIERS))
            if growing:
                return env.write_line(line_addr(page, rng.randrange(12)), sized_line(env, rng, (0, 1, 1, 2, 6)),
                                      rng.choice(IDENTIFIERS))
            if rng.random() < 0.5:
                return env.write_line(line_addr(page, rng.randrange(12)), bytes(64), rng.choice(IDENTIFIERS))
            return env.write_line(line_addr(page, rng.randrange(12, LINES)), line_of_size(rng, 1),
                                  rng.choice(IDENTIFIERS))

        task = cocotb.start_soon(run_traffic(env, rng, 240, issue, in_flight=24))

        # Software frees blocks while traffic runs, which meets spills in flight
        cls = rng.randrange(2)
        for _ in range(rng.randrange(2, 6)):
            await env.cycles(rng.randrange(20, 200))
            await env.give_blocks(cls, 1, first=200 + pushed[cls])
            pushed[cls] += 1
        await task
        await rest_check(env, image=wave % 2 == 1)
        await env.reg_write("IRQ_STATUS", 0x3F)
    env.result("churn_spills", sum(env.downstream.spills), "transfers")
    env.result("churn_refills", sum(env.downstream.refills), "transfers")
    for cls in (0, 1):
        if not env.downstream.spills[cls] or not env.downstream.refills[cls]:
            env.error(f"class {cls} saw {env.downstream.spills[cls]} spills and {env.downstream.refills[cls]}"
                      f" refills, so the list did not cross its transfer points both ways")
    await env.read_pages(pages[:4])
    await env.finish()


# FLUSH WITH ENABLE CLEARED UNDER TRAFFIC
@stress
async def test_flush_with_enable_cleared_under_traffic(env, rng):
    pages = list(range(12))
    await env.setup(pages=16, blocks=(48, 32, 24, 16))
    env.set_downstream_pauses(0.2, 4)
    state = {"stop": False}

    async def traffic():
        issued = []
        while not state["stop"]:
            if len(env.upstream.pending) < 24:
                issued.append(issue_random(env, rng, pages, IDENTIFIERS[:64], write_share=0.6, full_share=0.6,
                                           odd_share=0.02, out_of_range=16))
            await env.cycles(rng.randrange(1, 3))
        await env.wait(issued)

    task = cocotb.start_soon(traffic())
    for _ in range(4 * SCALE):
        await env.cycles(rng.randrange(200, 1500))

        # Requests keep coming, and those after the CTRL write get SLVERR while the image is checked
        await env.reg_write("CTRL", COMP_EN)
        await env.cycles(rng.randrange(0, 60))
        await env.flush_and_check(traffic=True)
        await env.check_registers()
        await env.reg_write("CTRL", ENABLE | COMP_EN)
    state["stop"] = True
    await task
    await rest_check(env)
    await env.read_pages(pages[:4])
    await env.finish()


# NO BLOCK LEFT
def gated_write(env, rng, pages, weights, density=1.0):
    """A write to a page with no write open, or None when every page has one. With no block free, the
    order of writes to one page decides which of them is refused, so they go one at a time."""
    free = [page for page in pages if page not in busy_pages(env)]
    if not free:
        return None
    addr = line_addr(rng.choice(free), rng.randrange(LINES))
    if density < 1.0 and rng.random() < 0.3:
        return partial_write(env, rng, addr, density, rng.choice(IDENTIFIERS))
    return env.write_line(addr, sized_line(env, rng, weights), rng.choice(IDENTIFIERS))


@stress
async def test_pool_empty_under_traffic(env, rng):
    pages = list(range(16))
    await env.setup(pages=20, blocks=(6, 4, 2, 1))
    await env.reg_write("IRQ_ENABLE", IRQ_ERROR | IRQ_POOL_EMPTY)

    # First writes one at a time until every block is owned, so the last blocks go in request order
    for _ in range(60):
        if not env.model.total_free():
            break
        page = rng.choice([page for page in pages if not env.model.entry(page).mapped] or pages)
        await env.wait([env.write_line(line_addr(page, rng.randrange(LINES)), sized_line(env, rng, (0, 4, 3, 2, 2)),
                                       rng.choice(IDENTIFIERS))])
    if env.model.total_free():
        env.error(f"{env.model.total_free()} blocks still free after 60 first writes")

    # Every repack is now refused whatever the order of pages, while in-place and inflation writes go on
    choice = {"write": None}

    def issue():
        if choice["write"] is None:
            choice["write"] = rng.random() < 0.6
        if choice["write"]:
            transaction = gated_write(env, rng, pages, (2, 3, 2, 1, 2), density=0.2)
        else:
            transaction = env.read(line_addr(rng.choice(pages), rng.randrange(LINES)), rng.choice(IDENTIFIERS))
        if transaction is not None:
            choice["write"] = None
        return transaction

    refused = env.model.cnt_pool_empty
    await run_traffic(env, rng, 300 * SCALE, issue, in_flight=24)
    if env.model.cnt_pool_empty == refused:
        env.error("no write was refused for want of a block")

    # The controller may refuse writes of different pages in another order than their requests, so the
    # first logged address is only required to be a line of a served page
    first = env.model.errors[0] if env.model.errors else None
    if first is not None and first.kind == "POOL_EMPTY":
        first.addresses = (0, env.model.page_count << 12)
    await rest_check(env)
    await env.clear_error_log()

    # Blocks pushed by software let the refused writes through
    for cls in range(CLASSES):
        await env.give_blocks(cls, 12, first=64)
    await run_traffic(env, rng, 200 * SCALE, issue, in_flight=24)
    await rest_check(env)
    await env.read_pages(pages[:4])
    await env.finish()


# HIGH ADDRESSES
SERVED_PAGES = (1 << 28) - 16  # every page the upstream address reaches, but the top 16


@stress
async def test_high_addresses(env, rng):
    # The table, three stacks and the blocks sit where their addresses carry into bit 32 or reach the top of
    # the 40-bit space. The table is too large to format, so it starts as the zeros of fresh memory.
    env.md_base = 0x7F_FFFF_FF00
    env.fl_base = [0x9F_FFFF_FFE0, 0xC0_0000_0000, 0xDF_FFFF_FFE0, 0xEF_FFFF_FFE0]
    env.block_base = [0xFF_0000_0000, 0xFF_4000_0000, 0xFF_8000_0000, 0xFF_FFFF_0000]
    pages = [0, 3, 4, 5, 1 << 20, (1 << 26) + 1, (1 << 27) - 1, SERVED_PAGES - 2, SERVED_PAGES - 1]
    env.checked_pages = set(pages)
    await env.setup(pages=SERVED_PAGES, blocks=(32, 24, 16, 16), format=False)
    env.set_downstream_pauses(0.2, 4)
    for _ in range(2 * SCALE):
        await run_traffic(env, rng, 200, lambda: issue_random(env, rng, pages, IDENTIFIERS[:16], write_share=0.6,
                                                              full_share=0.6, odd_share=0.05,
                                                              out_of_range=SERVED_PAGES), in_flight=24)
        await rest_check(env)
    await env.read_pages([0, 4, SERVED_PAGES - 1])
    await env.finish()


@stress
async def test_repack_into_block_below_the_address_top(env, rng):
    # The one class 3 block ends one block below 2^40, and no smaller block exists, so the first write
    # maps the page there
    env.block_base = [0x00_4000_0000, 0x00_5000_0000, 0x00_6000_0000, 0xFF_FFFF_E000]
    await env.setup(pages=4, blocks=(0, 0, 0, 1))
    await env.wait([env.write_line(line_addr(0, line), line_of_size(rng, size))
                    for line, size in ((0, 4), (1, 2), (63, 1))])
    await env.read_back([line_addr(0, line) for line in (0, 1, 2, 63)])
    await env.finish()


@stress
async def test_table_and_stacks_end_at_the_address_top(env, rng):
    # First the last entry of the table, then the last word of each stack in turn, is the last word below 2^40
    pages = 16
    used = [0, 1, 2, 3, 14, 15]  # few enough that no list of a needed class runs empty
    spare = 8
    blocks = (16, 16, 8, 8)  # every stack a multiple of 32 bytes, as its base is 32-byte aligned
    stack_bytes = [4 * (count + spare) for count in blocks]
    top = 1 << 40
    for round_index in range(1 + CLASSES):
        if round_index == 0:
            env.md_base = top - 64 * pages
            env.fl_base = [top - 0x10000 * (cls + 1) for cls in range(CLASSES)]
        else:
            env.md_base = top - 0x100000
            env.fl_base = [top - 0x10000 * (cls + 1) for cls in range(CLASSES)]
            env.fl_base[round_index - 1] = top - stack_bytes[round_index - 1]
            await restart(env, pages=pages, blocks=blocks, spare=spare)
        if round_index == 0:
            await env.setup(pages=pages, blocks=blocks, spare=spare)
        await run_traffic(env, rng, 80 * SCALE,
                          lambda: issue_random(env, rng, used, IDENTIFIERS[:16], write_share=0.6), in_flight=24)
        await rest_check(env)
        await env.read_pages([pages - 1])
    await env.finish()


# DOWNSTREAM STALLS AND ERRORS
def stored_lines(env, page):
    entry = env.model.entry(page)
    return [line for line in range(LINES) if entry.mapped and entry.stored[line]
            and line_addr(page, line) not in env.model.undefined]


def expect_error(env, probe):
    if any(resp != SLVERR for resp in probe.resp):
        env.error(f"{probe.describe()} met an injected error and got {probe.resp}")


async def md_fill_probe(env, rng, page):
    """The first request to a page whose entry is not cached meets an error on the fill."""
    entry_addr = env.model.md_base + ENTRY_BYTES * page
    fault = env.inject("read", entry_addr, entry_addr + ENTRY_BYTES)
    env.model.faults.add(("md_fill", page))
    addr = line_addr(page, rng.randrange(LINES))
    if rng.random() < 0.5:
        probe = env.read(addr, rng.choice(IDENTIFIERS))
    else:
        probe = env.write_line(addr, any_line(rng), rng.choice(IDENTIFIERS))
    await env.wait([probe])
    expect_error(env, probe)
    env.require_hits(fault)
    env.clear_faults()


async def repack_probe(env, rng, page):
    """Raw lines fill the inflation slots of a quiet page until one overflows it, and the gather read of the
    old block in that repack fails."""
    for _ in range(INFLATION_SLOTS + 2):
        entry = env.model.entry(page)
        line = rng.choice([line for line in range(LINES) if not entry.stored[line]] or range(LINES))
        data = random_line(rng)
        case, _ = env.predict(line_addr(page, line), data)
        if case in ("repack", "repack_class_change"):
            break
        await env.wait([env.write_line(line_addr(page, line), data, rng.choice(IDENTIFIERS))])
    else:
        env.error(f"page {page} took {INFLATION_SLOTS + 2} raw lines without a repack")
        return
    low = entry.block << 9
    high = low + class_bytes(entry.cls)
    fault = env.inject("read", low, high)
    env.model.faults.add(("repack_read", page, None))
    probe = env.write_line(line_addr(page, line), data, rng.choice(IDENTIFIERS))
    await env.wait([probe])
    env.model.errors[-1].addresses = (low, high)
    expect_error(env, probe)
    env.require_hits(fault)
    env.clear_faults()


async def error_probe(env, rng, page, kind):
    """A read, an in-place write or a repack of a quiet page meets an injected downstream error."""
    if kind == "repack":
        await repack_probe(env, rng, page)
        return
    entry = env.model.entry(page)
    line = rng.choice(stored_lines(env, page))
    low = entry.address(line)
    high = low + SEGMENT_BYTES * entry.stored[line]
    addr = line_addr(page, line)
    if kind == "read":
        fault = env.inject("read", low & ~31, high)
        env.model.faults.add(("data_read", page, line))
        probe = env.read(addr + rng.randrange(64) // 32 * 32, rng.choice(IDENTIFIERS), length=0)
    else:
        fault = env.inject("write", low & ~31, (high + 31) & ~31)
        env.model.faults.add(("data_write", page, line))
        probe = env.write_line(addr, line_of_size(rng, rng.randint(1, entry.stored[line]), env.model.compression),
                               rng.choice(IDENTIFIERS))
    await env.wait([probe])
    expect_error(env, probe)
    env.require_hits(fault)
    env.clear_faults()


@stress
async def test_stalls_and_errors_under_traffic(env, rng):
    busy = list(range(8))
    quiet = list(range(8, 12))
    await env.setup(pages=16, blocks=(48, 32, 24, 16))
    await env.reg_write("IRQ_ENABLE", IRQ_ERROR | IRQ_POOL_EMPTY)
    await run_traffic(env, rng, 120, lambda: env.write_line(line_addr(rng.choice(quiet), rng.randrange(24)),
                                                            sized_line(env, rng, (0, 3, 3, 2, 2)),
                                                            rng.choice(IDENTIFIERS)), in_flight=1)
    await rest_check(env)

    for _ in range(2 * SCALE):
        # No entry is cached after a reset, so the first request to a quiet page fills its entry
        await env.reset()
        await env.setup_again()
        await env.reg_write("IRQ_ENABLE", IRQ_ERROR | IRQ_POOL_EMPTY)
        state = {"stop": False}

        async def traffic():
            issued = []
            while not state["stop"]:
                if len(env.upstream.pending) < 24:
                    issued.append(issue_random(env, rng, busy, IDENTIFIERS[:128], write_share=0.5))
                await env.cycles(rng.randrange(1, 3))
            await env.wait(issued)

        async def stalls():
            while not state["stop"]:
                channels = rng.sample(("aw", "w", "b", "ar", "r"), rng.randint(1, 3))
                env.hold_downstream(channels)
                await env.cycles(rng.choice((20, 200, 1500)))
                env.hold_downstream(channels, held=False)
                await env.cycles(rng.randrange(50, 400))

        traffic_task = cocotb.start_soon(traffic())
        stall_task = cocotb.start_soon(stalls())

        # The quiet pages get no other traffic, so their layout and block numbers are those of the last image
        await env.cycles(rng.randrange(100, 600))
        await md_fill_probe(env, rng, rng.choice(quiet))
        await env.check_error_log()
        await env.clear_error_log()
        for kind in rng.sample(("read", "write", "repack"), 3):
            await env.cycles(rng.randrange(100, 600))
            await error_probe(env, rng, rng.choice([page for page in quiet if stored_lines(env, page)]), kind)
            await env.check_error_log()
            await env.clear_error_log()
        state["stop"] = True
        await traffic_task
        await stall_task
        env.hold_downstream(("aw", "w", "b", "ar", "r"), held=False)

        # Lines left undefined by a failed write are written again
        again = [env.write_line(addr, line_of_size(rng, 1, env.model.compression)) for addr in
                 sorted(addr for addr in env.model.undefined)]
        await env.wait(again)
        await rest_check(env)
    await env.read_pages(quiet)
    await env.finish()
