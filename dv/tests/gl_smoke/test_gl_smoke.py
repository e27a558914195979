"""Smoke test of the synthesized netlist at the layout's set count, started from unknown values."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

import llc_env
from coo_model.compression import RAW_SIZE, compress
from llc_env import LlcEnv, sample
from set_layout import FragmentedSet, fragmented_plan, grow_write
from traffic import address, compressible_line, random_line

SETS = 1 << int(os.environ["COO_SET_W"])
RAW_HIT_LIMIT = 10
COMPRESSED_HIT_LIMIT = 12
# Control outputs, each with the inputs or outputs that must all be 1 for it to be checked
CONTROL_OUTPUTS = {
    "s_axi_awready": (),
    "s_axi_wready": (),
    "s_axi_bvalid": (),
    "s_axi_bid": ("s_axi_bvalid",),
    "s_axi_bresp": ("s_axi_bvalid",),
    "s_axi_arready": (),
    "s_axi_rvalid": (),
    "s_axi_rid": ("s_axi_rvalid",),
    "s_axi_rresp": ("s_axi_rvalid",),
    "s_axi_rlast": ("s_axi_rvalid",),
    "m_axi_awvalid": (),
    **{f"m_axi_aw{field}": ("m_axi_awvalid",) for field in ("id", "len", "size", "burst", "lock", "cache", "prot")},
    "m_axi_wvalid": (),
    "m_axi_wlast": ("m_axi_wvalid",),
    "m_axi_bready": (),
    "m_axi_arvalid": (),
    **{f"m_axi_ar{field}": ("m_axi_arvalid",) for field in ("id", "len", "size", "burst", "lock", "cache", "prot")},
    "m_axi_rready": (),
    "s_apb_pready": (),
    "s_apb_pslverr": (),
    "s_apb_prdata": ("s_apb_psel", "s_apb_pready"),
    "irq": (),
}


# The initialization walk takes one cycle per set, so the environment waits for this many.
llc_env.INIT_CYCLES = SETS


class NetlistEnv(LlcEnv):
    @classmethod
    async def create(cls, dut, **options):
        env = cls(dut, **options)
        env.known_checks = {name: 0 for name in CONTROL_OUTPUTS}
        env.checked_cycles = 0
        env.unknown = []

        # The clock starts low, so that its first edge samples the reset the constructor drove.
        # Starting high would put that edge in the same step, and the netlist could miss it.
        Clock(dut.clk, llc_env.CLOCK_PS, unit="ps").start(start_high=False)
        cocotb.start_soon(env._run())
        cocotb.start_soon(watch_controls(env))
        await env.reset()
        return env

    def check(self, final=False):
        # Unknown outputs are held back until the end or another error, so that the traffic goes on and
        # every unknown output is named.
        if self.errors or final:
            self.errors += self.unknown
            self.unknown = []
        super().check()


async def watch_controls(env):
    """From the second edge of reset on, a control output must be 0 or 1 at every edge where its qualifiers are 1."""
    dut = env.dut
    signals = [(name, getattr(dut, name), [getattr(dut, qualifier) for qualifier in qualifiers])
               for name, qualifiers in CONTROL_OUTPUTS.items()]
    reported = set()
    reset_edges = 0
    while True:
        await RisingEdge(dut.clk)
        if not sample(dut.rst_n):
            reset_edges += 1
            if reset_edges < 2:
                continue
        env.checked_cycles += 1
        for name, signal, qualifiers in signals:
            if any(sample(qualifier) != 1 for qualifier in qualifiers):
                continue
            env.known_checks[name] += 1
            if sample(signal) is not None:
                continue
            condition = f" with {' and '.join(CONTROL_OUTPUTS[name])} high" if qualifiers else ""
            if name == "s_apb_prdata":
                condition += " in the access phase" if sample(dut.s_apb_penable) else " in the setup phase"
            if (name, condition) not in reported:
                reported.add((name, condition))
                message = f"cycle {env.cycle}: {name} is unknown ({signal.value}){condition}"
                env.log.error(message)
                env.unknown.append(message)


def report_controls(env):
    """An output whose qualifiers never rose was not checked, which fails the test."""
    for name, count in env.known_checks.items():
        if not count:
            env.error(f"{name} was never checked, because {' and '.join(CONTROL_OUTPUTS[name])} never rose")
    counts = ", ".join(f"{name} {count}" for name, count in env.known_checks.items())
    env.log.info("edges checked per output: %s", counts)
    env.result("control_outputs_checked", len(CONTROL_OUTPUTS), "ports")
    env.result("cycles_checked_from_reset", env.checked_cycles, "cycles")
    qualified = [count for name, count in env.known_checks.items() if CONTROL_OUTPUTS[name]]
    env.result("fewest_qualified_checks", min(qualified), "cycles")


def fills(env, line):
    return env.downstream.fill_count.get(line, 0)


@cocotb.test()
async def test_netlist_smoke(dut):
    env = await NetlistEnv.create(dut, watchdog=6000)
    rng = random.Random(env.rng.random())
    touched = []

    # READ MISSES AND HITS
    reads = [address(0x100 + index, 3 + 5 * index) for index in range(4)]
    for line in reads:
        env.preload(line, random_line(rng))
    await env.wait([env.read(line, identifier=index) for index, line in enumerate(reads)])
    await env.wait([env.read(line + 32, identifier=index, length=0) for index, line in enumerate(reads)])
    for line in reads:
        if fills(env, line) != 1:
            env.error(f"line {line:#x} was filled {fills(env, line)} times, expected once")
    touched += reads

    # FULL AND PARTIAL WRITES
    writes = [address(0x200 + index, 40 + index, index) for index in range(4)]
    await env.wait([env.write_line(line, random_line(rng), identifier=index) for index, line in enumerate(writes)])
    await env.wait([env.write_partial(writes[0] + 8, rng.getrandbits(256), identifier=5)])
    touched += writes

    # COMPRESSED HIT
    compressed = address(0x300, 60)
    data = compressible_line(rng)
    while compress(data)[0] in (0, RAW_SIZE):
        data = compressible_line(rng)
    await env.wait([env.write_line(compressed, data, identifier=6)])
    raw_hit = env.read(reads[0], identifier=6)
    await env.wait([raw_hit])
    hit = env.read(compressed, identifier=6)
    await env.wait([hit])
    if fills(env, compressed) or env.model.hit_class(compressed) != "compressed":
        env.error(f"line {compressed:#x} was not a compressed hit")
    if raw_hit.latency > RAW_HIT_LIMIT or hit.latency > COMPRESSED_HIT_LIMIT:
        env.error(f"hit latencies {raw_hit.latency} (raw) and {hit.latency} (compressed) cycles are over the limits")
    env.result("netlist_raw_hit_latency", raw_hit.latency, "cycles")
    env.result("netlist_compressed_hit_latency", hit.latency, "cycles")
    touched.append(compressed)

    # MISS WITH A DIRTY EVICTION
    # Sixteen raw dirty lines fill a set, so the next fill into it must write one of them back.
    full_set = 80
    dirty = [address(0x400 + index // 4, full_set, index % 4) for index in range(16)]
    for index, line in enumerate(dirty):
        await env.wait([env.write_line(line, random_line(rng), identifier=index % 4)])
    newcomer = address(0x500, full_set)
    env.preload(newcomer, random_line(rng))
    await env.wait([env.read(newcomer, identifier=7)])
    # The victim leaves after the fill has returned its data, so its write-back is looked for later.
    await env.cycles(200)
    evicted = [line for line in dirty if env.downstream.writeback_count.get(line)]
    if fills(env, newcomer) != 1 or not evicted:
        env.error(f"the miss to {newcomer:#x} caused {fills(env, newcomer)} fills and {len(evicted)} write-backs")
    for line in evicted:
        if env.memory_line(line) != env.model.line(line):
            env.error(f"memory holds stale data for the evicted line {line:#x}")
    env.model.forget_residency(evicted)
    touched += dirty + [newcomer]

    # COMPACTION
    set_index = 200
    plan, holes, grow = fragmented_plan(set_index, 0x600)
    fragmented = FragmentedSet(set_index, plan, holes)
    await fragmented.build(env, rng)
    if fragmented.layout.store(grow, RAW_SIZE) != "compact":
        raise AssertionError("the layout does not force a compaction")
    before = await env.reg_read("CNT_COMPACTIONS")
    await env.wait([grow_write(env, rng, grow, RAW_SIZE, identifier=1)])
    await env.cycles(60)
    count = await env.reg_read("CNT_COMPACTIONS") - before
    if count != 1:
        env.error(f"CNT_COMPACTIONS advanced by {count} on a growing write that must compact, expected 1")
    touched += fragmented.lines

    # READ-BACK
    await env.read_back(touched, identifier=9)
    await env.drain()
    report_controls(env)
    env.check(final=True)
