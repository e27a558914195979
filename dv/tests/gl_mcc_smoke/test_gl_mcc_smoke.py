import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

import llc_env
from coo_model.axi import SLVERR
from coo_model.mcc import REGISTERS
from llc_env import sample
from mcc_env import MccEnv
from mcc_traffic import line_addr, line_of_size

# Control outputs, each with the VALID that qualifies it in the second test, or None when checked at every edge
CONTROL_OUTPUTS = {
    "s_axi_awready": None,
    "s_axi_wready": None,
    "s_axi_bid": "s_axi_bvalid",
    "s_axi_bresp": "s_axi_bvalid",
    "s_axi_bvalid": None,
    "s_axi_arready": None,
    "s_axi_rid": "s_axi_rvalid",
    "s_axi_rresp": "s_axi_rvalid",
    "s_axi_rlast": "s_axi_rvalid",
    "s_axi_rvalid": None,
    "m_axi_awid": "m_axi_awvalid",
    "m_axi_awvalid": None,
    "m_axi_wlast": "m_axi_wvalid",
    "m_axi_wvalid": None,
    "m_axi_bready": None,
    "m_axi_arid": "m_axi_arvalid",
    "m_axi_arvalid": None,
    "m_axi_rready": None,
    "s_apb_prdata": None,
    "s_apb_pready": None,
    "s_apb_pslverr": None,
    "irq": None,
}
IDLE_CYCLES = 300


class NetlistEnv(MccEnv):
    probes_internal = False

    @classmethod
    async def create(cls, dut, every_edge=True, **options):
        env = cls(dut, **options)
        env.unknown = []
        env.checked_cycles = 0

        # The clock starts low, so that its first edge samples the reset the constructor drove. Starting
        # high would put that edge in the same step, and the netlist could miss it. Reset is not driven
        # at once, because the memory model takes its reset from the change of rst_n.
        Clock(dut.clk, llc_env.CLOCK_PS, unit="ps").start(start_high=False)
        cocotb.start_soon(env._run())
        cocotb.start_soon(watch_controls(env, every_edge))
        await env.reset()
        return env


async def watch_controls(env, every_edge):
    """Control outputs must be 0 or 1 at every edge that samples rst_n high.

    With every_edge cleared, an ID, RESP or LAST output is checked only while its VALID is high."""
    dut = env.dut
    signals = [(name, getattr(dut, name), None if every_edge or valid is None else getattr(dut, valid))
               for name, valid in CONTROL_OUTPUTS.items()]
    reported = set()
    while True:
        await RisingEdge(dut.clk)
        if sample(dut.rst_n) != 1:
            continue
        env.checked_cycles += 1
        for name, signal, valid in signals:
            if valid is not None and sample(valid) != 1:
                continue
            if sample(signal) is None and name not in reported:
                reported.add(name)
                env.unknown.append(f"cycle {env.cycle}: {name} is {signal.value} after reset")


@cocotb.test()
async def test_controls_known_from_reset(dut):
    env = await NetlistEnv.create(dut)

    # IDLE PAST THE METADATA CACHE WALK
    await env.cycles(IDLE_CYCLES)

    # RESET VALUES
    for register in REGISTERS:
        if register.access != "WO":
            await env.reg_read(register.offset)
    await env.reg_read(0xFFC)

    # REQUESTS WHILE DISABLED
    issued = [env.read(line_addr(0, 1), identifier=3), env.write_line(line_addr(1, 2), bytes(range(64)), identifier=5)]
    for transaction in issued:
        while not transaction.on_done.is_set() and env.cycle < IDLE_CYCLES + 2000:
            await env.cycles(1)
    if any(not transaction.on_done.is_set() or transaction.resp[-1] != SLVERR for transaction in issued):
        env.error("a request with ENABLE at 0 was not answered SLVERR")

    env.result("control_outputs_checked", len(CONTROL_OUTPUTS), "ports")
    env.result("cycles_checked_after_reset", env.checked_cycles, "cycles")
    for message in env.unknown:
        env.error(message)
    env.final()


@cocotb.test()
async def test_short_traffic(dut):
    env = await NetlistEnv.create(dut, every_edge=False)
    rng = random.Random(env.rng.random())
    await env.setup(pages=4)

    # COMPRESSIBLE, RAW AND ZERO LINES
    lines = {
        line_addr(0, 0): line_of_size(rng, 1),
        line_addr(0, 1): line_of_size(rng, 2),
        line_addr(0, 2): line_of_size(rng, 3),
        line_addr(0, 3): bytes(64),
        line_addr(1, 0): line_of_size(rng, 4),
        line_addr(1, 7): line_of_size(rng, 4),
        line_addr(1, 8): line_of_size(rng, 1),
        line_addr(2, 5): bytes(64),
    }
    await env.wait([env.write_line(addr, data, identifier=index % 4) for index, (addr, data) in enumerate(lines.items())])

    # REWRITES
    await env.wait([env.write_line(line_addr(0, 1), line_of_size(rng, 4), identifier=1),
                    env.write_line(line_addr(1, 7), bytes(64), identifier=2)])

    # READ-BACK
    await env.read_back(list(lines) + [line_addr(0, 9), line_addr(3, 0)], identifier=6)

    # FLUSH AND MEMORY IMAGE
    await env.finish()
    for message in env.unknown:
        env.error(message)
    env.check()
