import random

import cocotb

from coo_model.axi import INCR, WRAP
from coo_model.mcc import CLASSES, ENTRY_BYTES, class_bytes, class_register
from mcc_env import MccEnv
from mcc_traffic import line_addr, line_of_size
from test_top_capacity import page_mix

ZERO_LATENCY_LIMIT = 10
ADDED_LATENCY_LIMIT = 14
FOOTPRINT_RATIO = 1.7
MIX_PAGES = 30  # ten of each kind
STREAM_READS = 1024
STREAM_IDS = 32
RATE_MARGIN = 0.02  # filling and draining the pipeline over a run


async def started(dut, pages=8, **options):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    await env.setup(pages=pages, **options)
    return env, rng


def line_read(env, since):
    """The one downstream line read that started at or after the cycle."""
    bursts = [burst for burst in env.block_traffic(since, "read")]
    return bursts


@cocotb.test()
async def test_read_latency(dut):
    env, rng = await started(dut)
    sizes = [line % 5 for line in range(40)]
    await env.wait([env.write_line(line_addr(0, line), line_of_size(rng, size), identifier=line % 4)
                    for line, size in enumerate(sizes)])
    await env.wait([env.write_line(line_addr(0, line), line_of_size(rng, 4)) for line in (41, 42)])
    await env.settle()
    await env.flush_and_check()
    # Warm the entries of the mapped and an unmapped page
    await env.wait([env.read(line_addr(0, 0)), env.read(line_addr(1, 0))])
    await env.settle()

    added = {size: set() for size in range(1, 5)}
    zero = []
    shapes = ((0, 1, INCR), (32, 1, WRAP), (16, 0, INCR), (40, 0, WRAP))
    targets = [(0, line) for line in range(43) if line != 40] + [(1, line) for line in range(0, 64, 8)]
    for repeat in range(2):
        for page, line in targets:
            offset, length, burst = shapes[(line + repeat) % len(shapes)]
            start = env.cycle
            read = env.read(line_addr(page, line) + offset, identifier=(line + repeat) % 8, length=length,
                            burst=burst)
            await env.wait([read])
            await env.settle()
            stored = env.model.entry(page).stored[line] if env.model.entry(page).mapped else 0
            bursts = line_read(env, start)
            if stored == 0:
                zero.append(read.latency)
                if bursts:
                    env.error(f"a read of a zero line (page {page} line {line}) went to memory")
                if read.latency > ZERO_LATENCY_LIMIT:
                    env.error(f"a zero line took {read.latency} cycles, the specification allows"
                              f" {ZERO_LATENCY_LIMIT}")
                continue
            if len(bursts) != 1:
                env.error(f"a read of a stored line (page {page} line {line}) made {len(bursts)} line reads")
                continue
            env.check_line_burst(bursts[0], page, line)
            memory = bursts[0].last - bursts[0].start
            added[stored].add(read.latency - memory)

    env.result("latency_zero_max", max(zero), "cycles")
    for size, values in added.items():
        env.result(f"latency_added_size{size}", ",".join(str(value) for value in sorted(values)), "cycles")
        if len(values) != 1:
            env.error(f"lines of size {size} took {sorted(values)} cycles over memory, not one fixed number")
        if values and max(values) > ADDED_LATENCY_LIMIT:
            env.error(f"lines of size {size} took {max(values)} cycles over memory, the specification allows"
                      f" {ADDED_LATENCY_LIMIT}")
    await env.finish(image=False)


@cocotb.test()
async def test_lookup_per_cycle(dut):
    env, rng = await started(dut, pages=8)
    pages = 4
    await env.wait([env.write_line(line_addr(page, line), line_of_size(rng, 1), identifier=line % 8)
                    for page in range(pages) for line in range(64)])
    await env.settle()
    await env.wait([env.read(line_addr(page, 0)) for page in range(pages)])
    await env.settle()

    reads = [env.read(line_addr(index // 64 % pages, index % 64) + 32 * (index // 256 % 2), identifier=index % STREAM_IDS,
                      length=0) for index in range(STREAM_READS)]
    start_r = env.downstream.busy_cycles
    await env.wait(reads)
    first = min(read.handshake_cycle for read in reads)
    last = max(read.handshake_cycle for read in reads)
    accepted = STREAM_READS / (last - first + 1)
    window = [burst for burst in env.downstream.history if burst.region[0] == "block" and first <= burst.start <= last]
    downstream = len(window) / (last - first + 1)
    env.result("lookups_per_cycle", f"{accepted:.3f}", "requests/cycle")
    env.result("downstream_reads_per_cycle", f"{downstream:.3f}", "bursts/cycle")
    env.result("downstream_r_beats", env.downstream.busy_cycles - start_r, "beats")
    if accepted < 1 - RATE_MARGIN:
        env.error(f"{STREAM_READS} cached reads were accepted at {accepted:.3f} per cycle")
    if downstream < 1 - RATE_MARGIN:
        env.error(f"one-beat line reads went downstream at {downstream:.3f} per cycle against a memory that"
                  f" answers every cycle")
    await env.finish(image=False)


@cocotb.test()
async def test_m1_footprint_mix(dut):
    env, rng = await started(dut, pages=MIX_PAGES, blocks=(MIX_PAGES, MIX_PAGES, MIX_PAGES, MIX_PAGES // 2))
    contents = page_mix(rng, MIX_PAGES)
    for page, lines in enumerate(contents):
        issued = [env.write_line(line_addr(page, line), data, identifier=line % 8) for line, data in enumerate(lines)]
        await env.wait(issued)
    await env.settle()
    blocks = [await env.reg_read(class_register("CNT_MAPPED", cls)) for cls in range(CLASSES)]
    in_use = sum(count * class_bytes(cls) for cls, count in enumerate(blocks)) + ENTRY_BYTES * MIX_PAGES
    ratio = MIX_PAGES * 4096 / in_use
    for cls in range(CLASSES):
        env.result(f"footprint_blocks_class{cls}", blocks[cls], "blocks")
    env.result("footprint_bytes", in_use, "bytes")
    env.result("footprint_ratio", f"{ratio:.3f}", "x")
    if ratio < FOOTPRINT_RATIO:
        env.error(f"memory in use is 1/{ratio:.3f} of uncompressed, the target is 1/{FOOTPRINT_RATIO}")
    sample = [line_addr(rng.randrange(MIX_PAGES), rng.randrange(64)) for _ in range(64)]
    await env.read_back(sample)
    await env.finish()
