import random

import cocotb

import evr_model
from evr_env import commit
from test_random import check_loop, regulating_constant

FRAME = 16


def phase_cfg(m, installed, balance=1, diode=0):
    word = m.put("PHASE_CFG", "INSTALLED", installed, m.reset("PHASE_CFG"))
    word = m.put("PHASE_CFG", "MANAGE", 0, word)
    word = m.put("PHASE_CFG", "BALANCE", balance, word)
    return m.put("PHASE_CFG", "DIODE", diode, word)


@cocotb.test()
async def test_random_trim_traffic(dut):
    """Unequal and changing phase currents of both signs, BAL gains from 0
    to 10 and limits past 61, BALANCE cleared and set, and phases added and
    dropped at fixed counts; every trimmed phase command against the model,
    so an added phase starts at zero trim."""
    env = await regulating_constant(dut)
    m = env.map
    rng = random.Random(101)
    env.err_default = lambda env: (-1) ** (env.clock // 48) * 3
    for _ in range(14):
        roll = rng.random()
        if roll < 0.3:
            installed = rng.choice((0xFF, 0x7F, 0xF0, 0x0F, 0x81, 0xAA, 0x01))
            await commit(env, [(m.addr("PHASE_CFG"), phase_cfg(m, installed, balance=rng.random() < 0.85))])
        elif roll < 0.6:
            word = m.put("BAL", "GAIN", rng.randrange(0, 11), m.put("BAL", "LIMIT", rng.randrange(0, 64), 0))
            await commit(env, [(m.addr("BAL"), word)])
        spread = rng.choice((5, 40, 120))
        base = rng.randrange(-40, 150)
        env.iph_codes = [max(-300, min(340, base + rng.randrange(-spread, spread + 1))) for _ in range(env.phases)]
        await env.clocks(FRAME * rng.randrange(20, 60))
    check = check_loop(env, dut)
    assert check.trimmed_updates > 100, f"trims nonzero on only {check.trimmed_updates} updates"


def flag_at(values, clock):
    state = 0
    for when, value in values:
        if when > clock:
            break
        state = value
    return state


@cocotb.test()
async def test_cycle_limits_and_diode(dut):
    """bal_end and bal_off against the latest sample of each active phase in
    every clock away from a new sample or a change of limits: above
    OCP_PHASE.CBC, below -OCP_NEG, and with DIODE set below DE, both signed,
    whatever BALANCE holds."""
    env = await regulating_constant(dut)
    m = env.map
    rng = random.Random(103)
    trace = []

    def record(env, clock):
        trace.append((clock, env.read_net("bal_end"), env.read_net("bal_off")))
    env.hooks.append(record)
    settings = []
    for step in range(10):
        cbc = rng.choice((60, 200, 300))
        negative = rng.choice((20, 100))
        de = rng.choice((0, 5, -30 & 0x3FF))
        diode = rng.randrange(2)
        balance = rng.randrange(2)
        ocp_phase = m.put("OCP_PHASE", "CBC", cbc, m.reset("OCP_PHASE"))
        await commit(env, [(m.addr("OCP_PHASE"), ocp_phase), (m.addr("OCP_NEG"), negative), (m.addr("DE"), de),
                           (m.addr("PHASE_CFG"), phase_cfg(m, 0xFF, balance=balance, diode=diode))])
        # the applied words load at the edge 0 after the landing
        await env.clocks(FRAME * 2)
        start = env.clock
        for _ in range(6):
            env.iph_codes = [rng.choice((cbc - 1, cbc, cbc + 1, -negative - 1, -negative, 3, -10, -40, 120))
                             for _ in range(env.phases)]
            await env.clocks(FRAME * 2)
        settings.append((start, env.clock, cbc, negative, de, diode))

    samples = {k: [] for k in range(env.phases)}
    for edge, code, tag, asked in env.iph.valids:
        if asked is not None and tag == asked:
            samples[tag].append((edge, code - 1024 if code >= 512 else code))
    checked = 0
    errors = []
    for start, end, cbc, negative, de, diode in settings:
        signed_de = de - 1024 if de >= 512 else de
        for clock, end_word, off_word in trace:
            if not start + FRAME <= clock < end:
                continue
            for k in range(env.phases):
                history = [(edge, code) for edge, code in samples[k] if edge <= clock]
                if not history or clock - history[-1][0] <= 2:
                    continue
                code = history[-1][1]
                end_flag = int(code > cbc)
                off_flag = int(code < -negative or (diode and code < signed_de))
                checked += 1
                seen = (end_word >> k & 1, off_word >> k & 1)
                if seen != (end_flag, off_flag):
                    errors.append(f"clock {clock} phase {k} sample {code}: end, off {seen}, expected "
                                  f"{(end_flag, off_flag)} (CBC {cbc}, OCP_NEG {negative}, DE {signed_de}, "
                                  f"DIODE {diode})")
    assert not errors, "\n".join(errors[:10])
    assert checked > 2000, f"only {checked} flag values checked"
    ends = sum(1 for _, end_word, _ in trace if end_word)
    offs = sum(1 for _, _, off_word in trace if off_word)
    assert ends and offs, f"end flags in {ends} clocks, off flags in {offs}"
    dut._log.info(f"{checked} flag values checked")
    assert env.run_state == evr_model.RUN_REGULATE
