import random

import cocotb

import evr_model
from evr_env import Env, bring_up
from top_checks import MAP, PhaseCheck, PinRules

# converter latencies chosen so that conversions started just before a core
# reset return in reset, at the release edge and in the first clock after it
LATENCIES = {"VIN": 3, "VOUT": 5, "ERR": 9, "TEMP": 10, "IPH": 10}
LIVE = ("ERR", "VIN", "VOUT", "TEMP", "IOUT")
ODD_CODES = {"ERR": 77, "VOUT": 3333, "VIN": 1001, "TEMP": 999, "IPH": 300}


def quiet():
    return [(MAP.addr("ADC_CFG"), MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG")))]


def make_env(dut, latencies=None):
    env = Env(dut, latencies=latencies)
    env.vout_source = lambda env: env.dac_code
    rng = random.Random(5)
    env.err_default = lambda env: rng.randint(-6, 6)
    env.rules = PinRules()
    env.hooks.append(env.rules)
    return env


def forget_in_flight(env):
    """Conversions started before a core reset may still return, but the
    block has no start behind them any longer, so the model must not take
    them as samples."""
    for adc in env.adcs:
        adc.pending = type(adc.pending)((due, code, tag, None) for due, code, tag, _ in adc.pending)


def inject_strobes(env, adc_names, clock, injected):
    """A valid strobe with an odd code on each named converter in the given
    clock, where no scripted return is due."""
    adcs = {adc.name: adc for adc in env.adcs}
    for name in adc_names:
        adc = adcs[name]
        if any(entry[0] == clock for entry in adc.pending):
            continue
        adc.inject(clock, ODD_CODES[name], tag=2)
        injected.append((clock, name))


async def wait_for_error_start(env):
    known = len(env.errors_fed)
    await env.until(lambda: len(env.errors_fed) > known, 20, "an error conversion start")
    return env.errors_fed[-1][0] - 1


@cocotb.test()
async def test_adc_strobes_around_core_reset(dut):
    """rst_n during regulation with conversions in flight, and valid strobes
    with no start behind them on every converter while the core is in reset,
    at the release edge and in the first clock after it. None is taken: every
    live register reads its reset value in the first clocks after the
    release, no update starts without an error conversion of its own, no ADC
    check fires, and the loop is exact against a model started at the
    release."""
    env = make_env(dut, LATENCIES)
    await env.start()
    await env.release_resets()
    await bring_up(env, quiet())
    await env.clocks(16 * 20)

    start = await wait_for_error_start(env)
    low = start + 3
    high = start + 8
    released = high + 2
    env.set_at(low, "rst_n", 0)
    env.set_at(high, "rst_n", 1)
    env.at(low, forget_in_flight)
    injected = []
    for clock in range(low + 1, released + 1):
        env.at(clock, lambda env, clock=clock: inject_strobes(env, ("ERR", "VOUT", "VIN", "TEMP", "IPH"), clock,
                                                              injected))

    # no current start is issued while no phase is active, so current
    # strobes stay unasked until the phase manager presents its first set
    def unasked_current(env, clock):
        if not any(start > released for start, _ in env.iph.starts):
            inject_strobes(env, ("IPH",), clock, injected)

    for clock in range(released + 1, released + 60, 3):
        env.at(clock, lambda env, clock=clock: unasked_current(env, clock))
    names = LIVE + ("IPH2",)
    addresses = [MAP.addr(name) for name in LIVE] + [MAP.iph_addr(2)]
    reads = {name: env.apb.submit(False, address, access_clock=released + 2 * index)
             for index, (name, address) in enumerate(zip(names, addresses))}
    await reads["IPH2"].done.wait()
    await env.clocks(16 * 6)

    await bring_up(env, quiet())
    await env.clocks(16 * 40)
    faults = await env.read_ok(MAP.addr("FAULT"))
    causes = await env.read_ok(MAP.addr("ADC_CAUSE"))
    warn = await env.read_ok(MAP.addr("WARN"))

    check = PhaseCheck(env, since_edge=released)
    check.run()
    seen = {name: (transfer.pslverr, transfer.prdata) for name, transfer in reads.items()}
    late_currents = [clock for clock, name in injected if name == "IPH" and clock > released]
    dut._log.info(f"reads after the release at edge {released}: {seen}; unasked strobes {injected}")
    assert all(value == (0, 0) for value in seen.values()), f"live registers after the release: {seen}"
    assert len(late_currents) >= 3, f"current strobes after the release: {late_currents}"
    fed = {due for clock, _, due in env.errors_fed if clock > released and due is not None}
    updates = {edge for edge in env.updates if edge > released}
    assert updates <= fed, f"updates without an error conversion of their own: {sorted(updates - fed)[:5]}"
    assert faults == 0 and causes == 0, f"FAULT {faults:#x}, ADC_CAUSE {causes:#x}"
    assert not warn >> MAP.lsb("WARN", "TAG") & 1, f"WARN {warn:#x}"
    check.assert_clean()
    assert not env.rules.findings, "\n".join(env.rules.findings[:10])


@cocotb.test()
async def test_core_reset_with_commit_pending(dut):
    """rst_n while a commit is pending, in the default build during an all-on
    override that holds it: the commit is dropped, the override and its
    hand-back are cleared, the first access after the release reads COMMIT
    clear and the bank word at its reset value, and the loop restarts exact
    from the reset state."""
    env = make_env(dut)
    handbacks = []
    if env.has_tre:
        env.hooks.append(lambda env, clock: handbacks.append(clock) if env.read_net("tre_handback") == 1 else None)
    await env.start()
    await env.release_resets()
    writes = quiet()
    if env.has_tre:
        writes += [(MAP.addr("TRE_CFG"), MAP.put("TRE_CFG", "EN", 1, MAP.reset("TRE_CFG"))),
                   (MAP.addr("TRE_TIME"), MAP.put("TRE_TIME", "APPLY", 1500, MAP.reset("TRE_TIME")))]
    await bring_up(env, writes)
    await env.clocks(16 * 20)
    kp = MAP.bank_addr(7, "KP")

    await env.write_ok(kp, 3000)
    if env.has_tre:
        env.err_script.extend([70, 60, 50] + [30] * 80)
        await env.until(lambda: env.transient_at(env.clock) == 1, 10 * 16, "tre_active")
        await env.write_ok(MAP.addr("COMMIT"), 1)
        await env.clocks(16 * 3)
    else:
        # just after an edge 0, so that the commit waits most of a frame
        await env.until(lambda: env.updates[-1] == env.clock + 1, 20, "an update")
        commit = env.apb.submit(True, MAP.addr("COMMIT"), 1, access_clock=env.clock + 2)
        await commit.done.wait()
    pending = await env.read(MAP.addr("COMMIT"))
    low = env.clock + 2
    landing = env.updates[-1] + 16
    env.set_at(low, "rst_n", 0)
    env.at(low, forget_in_flight)
    high = low + 4
    released = high + 2
    env.set_at(high, "rst_n", 1)
    after = [env.apb.submit(False, address, access_clock=released + 2 * index)
             for index, address in enumerate((MAP.addr("COMMIT"), kp, MAP.addr("STATUS")))]
    await after[-1].done.wait()
    active_in_reset = [env.transient_at(clock) for clock in range(low, released + 1)] if env.has_tre else []
    await bring_up(env, quiet())
    await env.clocks(16 * 30)

    check = PhaseCheck(env, since_edge=released)
    check.run()
    status = after[2].prdata
    dut._log.info(f"COMMIT before the reset {pending.prdata}, after {after[0].prdata}, KP {after[1].prdata}, "
                  f"STATUS {status:#x}, hand-backs {handbacks}")
    assert pending.prdata == 1 and (env.has_tre or low < landing), "no commit pending when the reset came"
    assert after[0].pslverr == 0 and after[0].prdata == 0, f"{after[0]} in the first clock after the release"
    assert after[1].prdata == MAP.register_at(kp).reset, f"{after[1]}: the shadow bank word kept its write"
    assert MAP.get("STATUS", "RUN", status) == evr_model.RUN_OFF
    assert not MAP.get("STATUS", "OVERRIDE", status) and not any(active_in_reset), \
        f"override in or after the reset: STATUS {status:#x}, tre_active {active_in_reset}"
    assert not [clock for clock in handbacks if clock >= low], f"hand-back after the reset at {handbacks}"
    assert check.writers.get("hand-back") is None, check.writers
    check.assert_clean()
    assert not env.rules.findings, "\n".join(env.rules.findings[:10])


@cocotb.test()
async def test_bus_reset_with_commit_pending(dut):
    """presetn alone while a shadow write waits for its commit, and again while
    a commit is pending. The waiting write survives the bus reset, the pending
    commit lands as it would without it, transfers during the bus reset do
    nothing, and the first access after it is served."""
    env = make_env(dut)
    await env.start()
    await env.release_resets()
    writes = quiet()
    if env.has_tre:
        writes += [(MAP.addr("TRE_CFG"), MAP.put("TRE_CFG", "EN", 1, MAP.reset("TRE_CFG"))),
                   (MAP.addr("TRE_TIME"), MAP.put("TRE_TIME", "APPLY", 1500, MAP.reset("TRE_TIME")))]
    await bring_up(env, writes)
    await env.clocks(16 * 10)
    loadline = MAP.addr("LOADLINE")
    kp = MAP.bank_addr(7, "KP")

    # a waiting shadow write across a bus reset
    await env.write_ok(loadline, 20)
    low = env.clock + 4
    env.set_at(low, "presetn", 0)
    env.set_at(low + 12, "presetn", 1)
    in_reset = env.apb.submit(True, loadline, 40, access_clock=low + 6)
    first = env.apb.submit(False, loadline, access_clock=low + 14)
    await first.done.wait()
    assert in_reset.pslverr == 0 and first.pslverr == 0 and first.prdata == 20, f"{in_reset}, {first}"

    # a pending commit across a bus reset
    if env.has_tre:
        env.err_script.extend([70, 60, 50] + [30] * 40)
        await env.until(lambda: env.transient_at(env.clock) == 1, 10 * 16, "tre_active")
        await env.write_ok(kp, 2600)
        commit = await env.write_ok(MAP.addr("COMMIT"), 1)
    else:
        await env.write_ok(kp, 2600)
        await env.until(lambda: env.updates[-1] == env.clock + 1, 20, "an update")
        commit = env.apb.submit(True, MAP.addr("COMMIT"), 1, access_clock=env.clock + 2)
        await commit.done.wait()
    low = max(commit.edge, env.clock + 1)
    env.set_at(low, "presetn", 0)
    high = low + 40 if not env.has_tre else low + 200
    env.set_at(high, "presetn", 1)
    refused = env.apb.submit(True, kp, 1111, access_clock=low + 3)
    first = env.apb.submit(False, kp, access_clock=high + 2)
    await first.done.wait()
    await env.clocks(16 * 60)
    pending = await env.read_ok(MAP.addr("COMMIT"))

    check = PhaseCheck(env)
    check.run()
    landed = [edge for edge in check.landing_edges if edge > commit.edge]
    dut._log.info(f"commit at edge {commit.edge}, bus reset {low} to {high}, landings {landed}, {refused}, {first}")
    assert refused.pslverr == 0 and refused.prdata == 0, f"{refused} while the bus side was in reset"
    assert first.pslverr == 0 and first.prdata == 2600, f"{first} in the first clock after the bus reset"
    assert pending == 0 and landed, f"the commit did not land: COMMIT {pending}, landings {check.landing_edges}"
    assert env.run_state == evr_model.RUN_REGULATE
    check.assert_clean()
    assert not env.rules.findings, "\n".join(env.rules.findings[:10])
