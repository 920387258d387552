import random

import cocotb

import evr_model
from evr_env import commit
from test_random import check_loop, regulating_constant
from top_checks import MAP, PhaseCheck
from twins import resolve

FRAME = 16
COUNTS = ("VIOLATIONS", "REJECTIONS", "ROLLBACKS", "LOCKS")
VOTER_STATE = [f"g_rpr.u_rpr.u_vote.u_state.u_copy{k}.q" for k in range(3)]
REJECTION_RUN_LSB = 15
REJECTION_RUN_W = 9
REJECTION_RUN_MAX = (1 << REJECTION_RUN_W) - 1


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


def rejection_runs(dut):
    return [int(resolve(dut, name).value) >> REJECTION_RUN_LSB & REJECTION_RUN_MAX for name in VOTER_STATE]


@cocotb.test()
async def test_rejection_run_saturates(dut):
    """A WIDTH of 0 makes every pair wide, so every vote is rejected and passes
    the main command. FAULT.RPR is raised once, when the run reaches
    REJECT + 1, and cleared. The run then saturates at 511 and FAULT.RPR
    stays clear through 600 more rejections, where a run that wrapped would
    reach REJECT + 1 again. Every voted command follows the model."""
    env = await regulating_constant(dut)
    rng = random.Random(127)
    fault = MAP.addr("FAULT")
    rpr_bit = 1 << MAP.lsb("FAULT", "RPR")
    reject = MAP.get("RPR_CFG", "REJECT", MAP.reset("RPR_CFG"))
    assert await env.read_ok(fault) == 0
    env.err_default = lambda env: rng.randint(-3, 3)
    guard = MAP.put("RPR_GUARD", "WIDTH", 0, MAP.reset("RPR_GUARD"))
    await commit(env, [(MAP.addr("RPR_GUARD"), guard)])
    for _ in range(4 * (reject + 4)):
        if await env.read_ok(fault) & rpr_bit:
            break
        await env.clocks(FRAME // 2)
    raised = await env.read_ok(fault)
    first = rejection_runs(dut)
    assert raised == rpr_bit, f"FAULT {raised:#x} after {first} rejections, FAULT.RPR alone expected"
    assert all(reject + 1 <= run <= reject + 3 for run in first), f"rejection runs {first} at FAULT.RPR"
    await env.write_ok(fault, rpr_bit)
    assert await env.read_ok(fault) == 0
    seen = []
    for _ in range(12):
        await env.clocks(FRAME * 50)
        seen.append(await env.read_ok(fault))
    runs = rejection_runs(dut)
    dut._log.info(f"rejection runs {first} at FAULT.RPR, {runs} 600 updates later, FAULT reads {seen}")
    model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre, shadow=True)
    model.run_at = env.run_at
    check = PhaseCheck(env, model)
    check.run()
    check.assert_clean()
    rejected = sum(1 for _, case in check.votes if case == "reject")
    assert rejected > REJECTION_RUN_MAX + reject + 1, f"the model rejected {rejected} votes"
    assert runs == [REJECTION_RUN_MAX] * 3, f"rejection runs {runs} after {rejected} rejections"
    assert not any(seen), f"FAULT reads {seen} after FAULT.RPR was cleared"
