import os
import random

import cocotb

from mcc_env import MccEnv, TestFailure
from mcc_traffic import run_random

SEEDS = [int(text, 0) for text in os.environ.get("COO_RANDOM_SEEDS", "1").split()]
REQUESTS = int(os.environ.get("COO_RANDOM_REQUESTS", "1500"))


def footprint(rng):
    """Pages, IDs, shares and back-pressure of one run, all drawn from its seed."""
    return {
        "pages": rng.choice((2, 4, 8, 24)),
        "ids": rng.choice((1, 4, 16, 64)),
        "write_share": rng.choice((0.3, 0.5, 0.7)),
        "full_share": rng.choice((0.3, 0.6, 0.9)),
        "odd_share": rng.choice((0.0, 0.03)),
        "upstream": rng.choice((0.0, 0.2, 0.5)),
        "downstream": rng.choice((0.0, 0.2, 0.5)),
        "compression": rng.random() < 0.85,
    }


async def run_seed(env, seed):
    rng = random.Random(seed)
    env.rng.seed(seed)
    shape = footprint(rng)
    env.log.info("seed %d: %s", seed, shape)
    pages = list(range(shape["pages"]))
    page_count = shape["pages"] + 4
    await env.setup(pages=page_count, blocks=(64, 48, 32, shape["pages"] + 8), compression=shape["compression"])
    env.set_upstream_pauses(shape["upstream"], 4)
    env.set_downstream_pauses(shape["downstream"], 6)
    identifiers = list(range(0, 256, 256 // shape["ids"]))[: shape["ids"]]
    for chunk in range(3):
        await run_random(env, rng, REQUESTS // 3, pages, identifiers, write_share=shape["write_share"],
                         full_share=shape["full_share"], odd_share=shape["odd_share"], out_of_range=page_count)
        env.set_upstream_pauses(0)
        env.set_downstream_pauses(0)
        await env.settle()
        await env.check_registers()
        await env.flush_and_check()
        env.set_upstream_pauses(shape["upstream"], 4)
        env.set_downstream_pauses(shape["downstream"], 6)
    env.set_upstream_pauses(0)
    env.set_downstream_pauses(0)
    await env.read_pages(pages)


@cocotb.test()
async def test_random_seeds(dut):
    env = await MccEnv.create(dut, watchdog=20000)
    for index, seed in enumerate(SEEDS):
        if index:
            await env.reset()
        try:
            await run_seed(env, seed)
            env.check()
        except (TestFailure, AssertionError):
            print(f"REPRODUCE make VENV=<venv> test-mcc_random RANDOM_SEEDS={seed} RANDOM_REQUESTS={REQUESTS}",
                  flush=True)
            raise
    env.final()
