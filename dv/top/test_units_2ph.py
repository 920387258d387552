import cocotb

import evr_model
from evr_env import Env, bring_up
from top_checks import MAP, PhaseCheck, PinRules

PHASES = 2
FRAME = MAP.const("FRAME_LEN")



def two_phase_check(env):
    model = evr_model.Controller(phases=PHASES, has_rpr=env.has_rpr, has_tre=env.has_tre)
    model.run_at = env.run_at
    check = PhaseCheck(env, model)
    check.run()
    check.assert_clean()
    return check


@cocotb.test()
async def test_two_phase_management_and_fault(dut):
    """The two-phase build with phase management: a total current that
    sheds to one phase and adds the second again, then a phase OCP on the
    active phase, which the idle one replaces. Every command, presented set
    and register read follows the model at two phases."""
    env = Env(dut, phases=PHASES)
    env.vout_source = lambda env: env.dac_code
    env.iph_codes = [5] * PHASES
    rules = PinRules()
    env.hooks.append(rules)
    await env.start()
    await env.release_resets()
    m = env.map
    word = m.put("PHASE_CFG", "MANAGE", 1, m.reset("PHASE_CFG"))
    timing = m.put("PH_TIMING", "DWELL", 4, m.reset("PH_TIMING"))
    quiet = m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))
    await bring_up(env, [(m.addr("ADC_CFG"), quiet), (m.addr("PHASE_CFG"), word), (m.addr("PH_TIMING"), timing)])
    counts = []
    for codes in ([5, 5], [300, 300], [5, 5]):
        env.iph_codes = list(codes)
        for _ in range(40):
            counts.append(m.get("STATUS", "COUNT", await env.read_ok(m.addr("STATUS"))))
            await env.clocks(FRAME)
    limit = m.get("OCP_PHASE", "LIMIT", m.reset("OCP_PHASE"))
    active = m.get("STATUS", "MASK", await env.read_ok(m.addr("STATUS")))
    victim = active.bit_length() - 1
    env.iph_codes[victim] = limit + 20
    await env.clocks(FRAME * 8)
    env.iph_codes[victim] = 0
    await env.clocks(FRAME * 20)
    after = m.get("STATUS", "MASK", await env.read_ok(m.addr("STATUS")))
    faulted = await env.read_ok(m.addr("PHASE_FAULT"))
    check = two_phase_check(env)
    moves = sorted({rule for _, rule, _, _ in check.phase_rules})
    dut._log.info(f"counts {sorted(set(counts))}, rules {moves}, mask {active:#x} -> {after:#x}, faults {faulted:#x}")
    assert {1, 2} <= set(counts) and {"add", "drop", "replace"} <= set(moves), \
        f"counts {sorted(set(counts))}, rules {moves}"
    assert faulted == 1 << victim and after == active ^ 0x3, f"mask {active:#x} -> {after:#x}, faults {faulted:#x}"
    assert not rules.findings, "\n".join(rules.findings[:10])
