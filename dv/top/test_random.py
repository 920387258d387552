import random

import cocotb

import evr_model
from evr_env import Env, LoopCheck, bring_up, commit

SEEDS = (11, 23, 37)
LATENCY_LIMIT = 10


def loop_env(dut):
    env = Env(dut)
    # vout equal to the dac code keeps over- and under-voltage quiet whatever
    # the scripted error, and the widest tolerance keeps the cross-check quiet
    env.vout_source = lambda env: env.dac_code
    return env


def quiet_writes(env):
    m = env.map
    return [(m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG")))]


async def regulate(dut, writes=()):
    env = loop_env(dut)
    await env.start()
    await env.release_resets()
    await bring_up(env, quiet_writes(env) + list(writes))
    return env


def check_loop(env, dut, since=0):
    check = LoopCheck(env, evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre), since)
    check.run()
    dut._log.info(f"{len(check.results)} updates checked, integrator writers {check.writers}, "
                  f"{check.trimmed_updates} with a nonzero balance trim")
    assert not check.mismatches and not check.apb_mismatches, \
        f"{len(check.mismatches)} command and {len(check.apb_mismatches)} register mismatches\n{check.report()}"
    return check


def check_latency(env):
    """Edge 0 to the PWM register load, the edge before dpwm_load is seen."""
    loads = sorted(env.loads)
    worst = 0
    index = 0
    for edge0 in env.updates:
        while index < len(loads) and loads[index] <= edge0:
            index += 1
        if index == len(loads):
            break
        latency = loads[index] - edge0
        worst = max(worst, latency)
        assert latency <= LATENCY_LIMIT, f"update at edge {edge0}: PWM load {latency} edges later"
    return worst


def bank_address(env, word):
    count = env.phases
    return env.map.bank_addr(count - 1, word)


@cocotb.test()
async def test_compensator_scripted(dut):
    """Steps, ramps, alternation and both rails through the error ADC pins."""
    env = await regulate(dut)
    script = []
    for level in (20, -20, 5, 0, 60, -60):
        script += [level] * 24
    script += [n - 40 for n in range(80)]
    script += [(-1) ** n * 35 for n in range(40)]
    script += [255] * 60 + [-256] * 60 + [0] * 40
    script += [255, -256] * 10 + [3] * 20
    env.err_script.extend(script)
    await env.clocks(16 * (len(script) + 10))
    check = check_loop(env, dut)
    seen = [observed[0] for _, observed in check.results if observed]
    assert max(seen) >= 26000 and min(seen) == 0, "the script did not reach both output clamps"
    worst = check_latency(env)
    dut._log.info(f"worst edge-0 to PWM load latency {worst} edges")


@cocotb.test()
async def test_clamps_and_crossed_limits(dut):
    """Integrator, output and duty clamps with normal and crossed limits."""
    env = await regulate(dut)
    m = env.map
    rng = random.Random(5)
    settings = [
        {"IMAX": 5000, "IMIN": (-3000) & 0x3FFFF, "UMAX": 30000, "UMIN": 1000, "DUTY": (20000 << 16) | 3000},
        {"IMAX": 2000, "IMIN": 9000, "UMAX": 4000, "UMIN": 12000, "DUTY": (2500 << 16) | 9000},
        {"IMAX": 131071, "IMIN": 0x20000, "UMAX": 65535, "UMIN": 0, "DUTY": (65535 << 16)},
    ]
    for setting in settings:
        await commit(env, [
            (bank_address(env, "IMAX"), setting["IMAX"]),
            (bank_address(env, "IMIN"), setting["IMIN"]),
            (bank_address(env, "UMAX"), setting["UMAX"]),
            (bank_address(env, "UMIN"), setting["UMIN"]),
            (m.addr("DUTY_LIMIT"), setting["DUTY"]),
        ])
        env.err_script.extend(rng.choice((-200, -30, 0, 40, 255)) for _ in range(60))
        await env.clocks(16 * 62)
    check_loop(env, dut)


@cocotb.test()
async def test_feed_forward_vin_steps(dut):
    """Feed-forward factor from the previous update's Vin code, with steps,
    the floor of the table and feed-forward off."""
    env = await regulate(dut)
    m = env.map
    rng = random.Random(9)
    for vin in (600, 500, 700, 460, 900, 1023, 455, 600):
        env.vin_code = vin
        env.err_script.extend(rng.randint(-15, 15) for _ in range(20))
        await env.clocks(16 * 20)
    await commit(env, [(m.addr("FF"), m.put("FF", "VIN_NOM", 480, m.reset("FF")))])
    for vin in (480, 1000, 470):
        env.vin_code = vin
        env.err_script.extend(rng.randint(-15, 15) for _ in range(20))
        await env.clocks(16 * 20)
    await commit(env, [(m.addr("FF"), m.put("FF", "EN", 0, m.reset("FF")))])
    for vin in (470, 900):
        env.vin_code = vin
        env.err_script.extend(rng.randint(-15, 15) for _ in range(20))
        await env.clocks(16 * 20)
    check_loop(env, dut)


def random_coefficient(rng, word):
    ranges = {
        "KP": (0, 40000), "KI": (0, 60000), "KD": (0, 131071), "ALPHA": (0, 131071), "KAW": (0, 20000),
        "IMAX": (0, 40000), "IMIN": (-20000, 2000), "UMAX": (10000, 65535), "UMIN": (0, 3000),
    }
    low, high = ranges[word]
    return rng.randint(low, high) & 0x3FFFF


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_random_traffic(dut, seed):
    """Random register traffic, error sequences, Vin steps and reference moves
    on a fixed seed; every command and every predictable read is checked."""
    env = await regulate(dut)
    m = env.map
    rng = random.Random(seed)
    mapped = sorted(m.spec)
    error = 0

    def next_error(_env):
        nonlocal error
        roll = rng.random()
        if roll < 0.02:
            error = rng.choice((255, -256))
        elif roll < 0.06:
            error = rng.randint(-256, 255)
        else:
            error = max(-256, min(255, error + rng.randint(-4, 4)))
        return error

    env.err_default = next_error
    updates = 1200
    end = env.clock + 16 * updates
    while env.clock < end:
        action = rng.random()
        if action < 0.35:
            await env.read(rng.choice(mapped))
        elif action < 0.45:
            await env.read(rng.choice((rng.randrange(0, 4096, 4), rng.randrange(4096) | 1)))
        elif action < 0.65:
            word = rng.choice(("KP", "KI", "KD", "ALPHA", "KAW", "IMAX", "IMIN", "UMAX", "UMIN"))
            await env.write(bank_address(env, word), random_coefficient(rng, word))
        elif action < 0.72:
            await env.write(m.addr("VID"), rng.randint(1300, 1700))
        elif action < 0.76:
            await env.write(m.addr("DVID_SLEW"), rng.randint(1000, (1 << 18) - 1))
        elif action < 0.775:
            await env.write(m.addr("COMMIT"), 1)
        elif action < 0.84:
            await env.write(m.addr("LOADLINE"), rng.randint(0, 256))
        elif action < 0.88:
            env.vin_code = rng.randint(460, 1023)
        elif action < 0.91:
            await env.write(m.addr("DUTY_LIMIT"), (rng.randint(20000, 65535) << 16) | rng.randint(0, 4000))
        else:
            await env.clocks(rng.randint(1, 40))
    await env.clocks(40)
    check = check_loop(env, dut)
    assert len(check.results) >= updates, "fewer updates than planned"
    check_latency(env)


def rising_edges(env, since):
    """Clocks in which pwm_o[k] is first seen high, per phase."""
    rises = [[] for _ in range(env.phases)]
    previous = 0
    for entry in env.pin_trace:
        clock, pwm = entry[0], entry[1]
        if clock >= since:
            for k in range(env.phases):
                if pwm >> k & 1 and not previous >> k & 1:
                    rises[k].append(clock)
        previous = pwm
    return rises


async def check_offsets(env, dut, installed, period):
    m = env.map
    await env.clocks(16 * 6 + 4 * period)
    since = env.clock
    await env.clocks(6 * period)
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "MASK", status) == installed, f"STATUS {status:#x}"
    assert m.get("STATUS", "COUNT", status) == bin(installed).count("1"), f"STATUS {status:#x}"
    offsets = evr_model.slot_offsets(installed, period, env.phases)
    rises = rising_edges(env, since)
    first = min(offsets)
    for k in range(env.phases):
        if not installed >> k & 1:
            assert not rises[k], f"phase {k} outside the mask {installed:#x} switched"
            continue
        assert not env.unknown, f"outputs unknown from clock {env.unknown[0][0]}: {env.unknown[0][1]}"
        assert len(rises[k]) >= 4, f"phase {k}: {len(rises[k])} pulses in {6 * period} clocks"
        for rise in rises[k]:
            reference = min(rises[first], key=lambda other: abs(other - rise))
            relative = (rise - reference - offsets[k]) % period
            assert relative == 0, f"phase {k} rises at {rise}, {relative} clocks off its offset {offsets[k]} " \
                                  f"from phase {first} (period {period}, mask {installed:#x})"
    recent = [tag for edge, tag in env.iph.starts if edge > since]
    active = [k for k in range(env.phases) if installed >> k & 1]
    for before, after in zip(recent, recent[1:]):
        assert after == active[(active.index(before) + 1) % len(active)], \
            f"current conversions {recent[:12]} not round-robin over {active}"
    dut._log.info(f"mask {installed:#x}, period {period}: offsets {offsets} seen")


@cocotb.test()
async def test_phase_offsets(dut):
    """At fixed phases every active phase starts its period at its slot's
    offset (s x P x R[count]) >> 16, the current converter serves the active
    phases round-robin in index order, and phases outside the mask stay off."""
    env = await regulating_constant(dut)
    m = env.map
    await check_offsets(env, dut, 0xFF, m.get("PWM_PERIOD", "PWM_PERIOD", m.reset("PWM_PERIOD")))
    # each phase count selects its own bank, so the coefficients switch with it
    env.err_default = lambda env: (-1) ** (env.clock // 16) * 3
    writes = []
    for bank, kp, kd in ((4, 9000, 50000), (1, 30000, 20000), (6, 12000, 70000)):
        writes += [(m.bank_addr(bank, "KP"), kp), (m.bank_addr(bank, "KD"), kd)]
    await commit(env, writes)
    for installed, period in ((0b10110101, 300), (0b01001000, 416), (0b11111110, 250)):
        word = m.put("PHASE_CFG", "INSTALLED", installed, m.reset("PHASE_CFG"))
        await commit(env, [(m.addr("PHASE_CFG"), word), (m.addr("PWM_PERIOD"), period)])
        await check_offsets(env, dut, installed, period)
    check = check_loop(env, dut)
    assert check.recompute_edges, "no continuity recompute seen across the bank changes"
    dut._log.info(f"continuity recompute at edges {check.recompute_edges}")


async def regulating_constant(dut):
    """REGULATE with a zero error and the integrator held at its start value,
    so the command is constant at about a quarter of the period."""
    env = loop_env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    # the start value reaches the integrator on the update after the landing,
    # which has to come before the enable
    await commit(env, [(m.addr("INTEG_START"), 13000)])
    await env.clocks(2 * 16)
    await bring_up(env, quiet_writes(env))
    return env


@cocotb.test()
async def test_balance_trim(dut):
    """Phase commands against the balance rule: equal to the main command with
    PHASE_CFG.BALANCE clear, and trimmed per phase from unequal currents with
    it set, at the reset gain and limit and at a faster gain."""
    env = await regulating_constant(dut)
    m = env.map
    env.iph_codes = [40, 90, 10, 60, 40, 120, 0, 55]
    env.err_default = lambda env: (-1) ** (env.clock // 64) * 4
    cleared = m.put("PHASE_CFG", "BALANCE", 0, m.reset("PHASE_CFG"))
    await commit(env, [(m.addr("PHASE_CFG"), cleared)])
    since = env.clock + 2 * 16
    await env.clocks(16 * 60)
    check = check_loop(env, dut)
    off = [entry for entry in check.trim_results if entry[0] > since]
    assert off and all(duties == [duty] * env.phases for _, duty, duties, _ in off), \
        "a phase command differs from the main command with BALANCE clear"

    await commit(env, [(m.addr("PHASE_CFG"), m.reset("PHASE_CFG"))])
    await env.clocks(16 * 80)
    faster = m.put("BAL", "GAIN", 6, m.put("BAL", "LIMIT", 61, m.reset("BAL")))
    await commit(env, [(m.addr("BAL"), faster)])
    await env.clocks(16 * 80)
    check = check_loop(env, dut)
    assert check.trimmed_updates > 40, f"trims nonzero on only {check.trimmed_updates} updates"


@cocotb.test()
async def test_commit_while_regulating(dut):
    """New coefficients committed while regulating reach the compensator one
    update after the landing, with the integrator recomputed in between so
    that the command does not step."""
    env = await regulating_constant(dut)
    m = env.map
    env.err_default = lambda env: 3 if env.clock // 256 % 2 else 5
    rng = random.Random(17)
    for _ in range(4):
        await env.clocks(16 * 30)
        await commit(env, [
            (bank_address(env, "KP"), rng.randint(1500, 6000)),
            (bank_address(env, "KI"), rng.randint(2000, 12000)),
            (bank_address(env, "KD"), rng.randint(10000, 40000)),
        ])
    await env.clocks(16 * 30)
    check = check_loop(env, dut)
    # the commits of the bring-up land before the loop runs, so only the last
    # four landings recompute while regulating
    assert [edge + 16 for edge in check.landing_edges[-4:]] == check.recompute_edges[-4:], \
        f"landings {check.landing_edges}, recompute {check.recompute_edges}"


@cocotb.test()
async def test_commit_on_bank_switch(dut):
    """A commit that lands on the update that announces a bank switch: both
    reach the applied registers on the next update, from the new active set
    of the new bank, and the command stays continuous."""
    env = await regulating_constant(dut)
    m = env.map
    env.err_default = lambda env: 4
    await env.clocks(16 * 10)
    installed = 0b01111111
    await commit(env, [(m.addr("PHASE_CFG"), m.put("PHASE_CFG", "INSTALLED", installed, m.reset("PHASE_CFG")))])
    landed = env.updates[-1]
    # the installed mask is applied one update after the landing and staged
    # one update later, so a commit requested in the frame after the applied
    # load lands on the announce
    await env.until(lambda: env.updates[-1] >= landed + 16, 64, "the applied load")
    await env.clocks(1)
    await env.write_ok(m.bank_addr(6, "KP"), 5000)
    await env.write_ok(m.bank_addr(6, "KI"), 9000)
    await env.write_ok(m.addr("COMMIT"), 1)
    await env.clocks(16 * 20)
    check = check_loop(env, dut)
    announces = [edge for edge, rule, _, _ in check.phase_rules if rule == "fixed"]
    both = sorted(set(announces) & set(check.landing_edges))
    dut._log.info(f"announces {announces}, landings {check.landing_edges}, recompute {check.recompute_edges}")
    assert both, f"no landing on an announce: announces {announces}, landings {check.landing_edges}"
    assert both[-1] + 16 in check.recompute_edges
