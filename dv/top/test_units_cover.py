import random

import cocotb

from evr_env import commit, fast_reader
from test_random import check_loop, regulating_constant
from top_checks import MAP

FRAME = 16
BOUND_W = 18
COUNTS = ("VIOLATIONS", "REJECTIONS", "ROLLBACKS", "LOCKS")


async def read_counts(env):
    return {name: await env.read_ok(MAP.addr(name)) for name in COUNTS}


@cocotb.test()
async def test_vote_with_both_bounds_beyond_the_command(dut):
    """Bounds deposited after edge 6 with L above the main command and U
    below it, while the pair registered at edge 6 was accepted: the vote at
    edge 7 finds the command outside, passes the midpoint of the channel
    commands and counts one violation, with no rejection or rollback."""
    env = await regulating_constant(dut)
    rng = random.Random(111)
    env.err_default = lambda env: rng.randint(-2, 2)
    vote = dut.g_rpr.u_rpr.u_vote
    lower = dut.g_rpr.u_rpr.u_lower
    upper = dut.g_rpr.u_rpr.u_upper
    voted = {}

    def record(env, clock):
        if env.read_net("rpr_vld_s7") == 1:
            voted[clock] = env.read_net("rpr_duty_s7")
    env.hooks.append(record)
    await env.clocks(FRAME * 20)
    before = await read_counts(env)
    await env.until(lambda: env.updates[-1] == env.clock + 1, FRAME * 2, "an update strobe")
    edge0 = env.clock + 1
    seen = {}

    def deposit(env):
        main = fast_reader(dut.pid_duty_s6)()
        duty_lo = fast_reader(lower.duty_o)()
        duty_up = fast_reader(upper.duty_o)()
        seen.update(main=main, mid=(duty_lo + duty_up) >> 1)
        vote.bound_lo.value = (main + 200) & ((1 << BOUND_W) - 1)
        vote.bound_up.value = (main - 200) & ((1 << BOUND_W) - 1)
    # the clock after edge 6, before the vote at edge 7
    env.at(edge0 + 6, deposit)
    await env.clocks(FRAME * 6)
    after = await read_counts(env)
    strobe = edge0 + 7
    assert strobe in voted, f"no voted command in clock {strobe}: {sorted(voted)[-4:]}"
    dut._log.info(f"main {seen['main']}, midpoint {seen['mid']}, voted {voted[strobe]}, counts {before} -> {after}")
    assert voted[strobe] == seen["mid"], f"voted {voted[strobe]}, the midpoint {seen['mid']} expected"
    assert after["VIOLATIONS"] == before["VIOLATIONS"] + 1, f"counts {before} -> {after}"
    assert {name: after[name] - before[name] for name in COUNTS[1:]} == {name: 0 for name in COUNTS[1:]}
    assert env.fault_n == 1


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
