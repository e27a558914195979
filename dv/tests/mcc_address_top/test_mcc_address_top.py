import random

import cocotb

from mcc_env import MccEnv
from mcc_traffic import line_addr, line_of_size

TOP_BLOCK = 0xFF_FFFF_F000  # class 3 block 0x7FFF_FFF8, which ends at 2^40


@cocotb.test()
async def test_repack_into_last_block_of_address_space(dut):
    env = await MccEnv.create(dut)
    rng = random.Random(env.rng.random())
    env.block_base = [0x00_4000_0000, 0x00_5000_0000, 0x00_6000_0000, TOP_BLOCK]

    # With no block in classes 0 to 2, the first write maps the page into the only class 3 block
    await env.setup(pages=4, blocks=(0, 0, 0, 1))
    await env.wait([env.write_line(line_addr(0, line), line_of_size(rng, size))
                    for line, size in ((0, 4), (1, 2), (63, 1))])
    await env.read_back([line_addr(0, line) for line in (0, 1, 2, 63)])
    await env.finish()
