import random

import cocotb

from evr_env import commit
from test_random import check_loop, regulating_constant
from top_checks import MAP

FRAME = 16
COUNTS = ("VIOLATIONS", "REJECTIONS", "ROLLBACKS", "LOCKS")


async def read_counts(env):
    return {name: await env.read_ok(MAP.addr(name)) for name in COUNTS}


@cocotb.test()
async def test_reanchor_with_crossed_integrator_limits(dut):
    """IMIN committed above IMAX holds the main integrator at IMAX, below
    IMIN, and every re-anchor clamps the channel integrators the same way:
    every command, integrator and voted command follows the model, so no
    vote replaces a command."""
    env = await regulating_constant(dut)
    rng = random.Random(113)
    bank = env.phases - 1
    before = await read_counts(env)
    await commit(env, [(MAP.bank_addr(bank, "IMIN"), 9000), (MAP.bank_addr(bank, "IMAX"), 2000)])
    env.err_default = lambda env: rng.randint(-3, 3)
    await env.clocks(FRAME * 60)
    check = check_loop(env, dut)
    after = await read_counts(env)
    integrators = {integ for (_, _, _, integ), _ in check.results[-40:]}
    dut._log.info(f"integrators {sorted(integrators)[:4]}, counts {before} -> {after}")
    assert 2000 << 16 in integrators, f"the integrator never sat at IMAX: {sorted(integrators)[:6]}"
    assert after == before, f"the shadow counted {before} -> {after} with crossed limits"
