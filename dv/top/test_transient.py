import cocotb

import evr_model
from evr_env import Env, LoopCheck, bring_up
from plant import BuckPlant, Waveform, load_step
from plant_rig import MAP, SETPOINT, Rig, clocks_for, microseconds, write_result
from test_pwm_ends import PinTrace

BENCH = "transient"

# targets from the requirements
LOAD_STEP_LIMIT = 45e-3
SETTLE_TIME = 30e-6
SETTLE_BAND = 0.01
STEP_HIGH = 150.0
STEP_SLEW = 1.0


def tre_enabled(word=None):
    word = MAP.reset("TRE_CFG") if word is None else word
    return MAP.put("TRE_CFG", "EN", 1, word)


def phase_cfg(manage):
    return MAP.put("PHASE_CFG", "MANAGE", manage, MAP.reset("PHASE_CFG"))


def transient_warned(warn):
    return bool(warn >> MAP.lsb("WARN", "TRANSIENT") & 1)


async def load_step_run(dut, name, manage, before_step=None, bench=BENCH):
    plant = BuckPlant(vout=0.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    writes = [
        (MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW")),
        (MAP.addr("TRE_CFG"), tre_enabled()),
        (MAP.addr("PHASE_CFG"), phase_cfg(manage)),
    ]
    if manage:
        # a 20 us dwell sheds to one phase within the bench time
        writes.append((MAP.addr("PH_TIMING"), MAP.put("PH_TIMING", "DWELL", 416, MAP.reset("PH_TIMING"))))
    await rig.commit(writes)
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    await rig.run(20e-6 if not manage else 180e-6)
    status = await rig.read(MAP.addr("STATUS"))
    count_before = MAP.get("STATUS", "COUNT", status)
    await rig.write(MAP.addr("WARN"), 0xFFFFFFFF)
    if before_step is not None:
        await before_step(rig)

    step_time = (rig.clock + 100) * 3e-9
    plant.load_wave = load_step(step_time, 0.0, STEP_HIGH, STEP_SLEW)
    step_clock = clocks_for(step_time)
    rig.recorder.watch_step(step_clock, step_clock + clocks_for(SETTLE_TIME))
    await rig.run(SETTLE_TIME + 20e-6)
    warn = await rig.read(MAP.addr("WARN"))
    status = await rig.read(MAP.addr("STATUS"))
    report = await rig.status_report()

    recorder = rig.recorder
    all_on = next((clock for clock, mask in recorder.enable_changes if clock >= step_clock and mask == 0xFF), None)
    figures = {
        "make_target": f"make test BENCH={bench}",
        "count_before_step": count_before,
        "count_after": MAP.get("STATUS", "COUNT", status),
        "load_step_a": STEP_HIGH,
        "slew_a_per_ns": STEP_SLEW,
        "peak_deviation_mv": round(recorder.window_peak * 1e3, 3),
        "peak_after_us": microseconds(recorder.window_peak_clock - step_clock) if recorder.window_peak_clock else None,
        "deviation_after_30us_mv": round(recorder.settle_peak * 1e3, 3),
        "limit_mv": LOAD_STEP_LIMIT * 1e3,
        "settle_band_mv": SETTLE_BAND * SETPOINT * 1e3,
        "all_stages_enabled_after_us": microseconds(all_on - step_clock) if all_on else None,
        "transient_warned": transient_warned(warn),
        "target_met": recorder.window_peak <= LOAD_STEP_LIMIT and recorder.settle_peak <= SETTLE_BAND * SETPOINT,
    }
    write_result(bench, name, figures)
    dut._log.info(f"{name}: {figures}")

    findings = rig.check_pulses(step_clock - clocks_for(10e-6))
    assert not recorder.fault_low, f"fault_n_o low from clock {recorder.fault_low[0]}; {report}"
    assert recorder.window_peak <= LOAD_STEP_LIMIT, f"output moved {recorder.window_peak * 1e3:.2f} mV"
    assert recorder.settle_peak <= SETTLE_BAND * SETPOINT, \
        f"output {recorder.settle_peak * 1e3:.2f} mV away at clock {recorder.settle_peak_clock}, 30 us after the step"
    assert not findings, "\n".join(findings[:10])
    return figures


@cocotb.test()
async def test_load_step_from_eight_phases(dut):
    """0 to 150 A at 1 A/ns with the transient engine on and eight fixed
    phases: within 45 mV, and within 1% after 30 us."""
    await load_step_run(dut, "load_step_eight", manage=0)


@cocotb.test()
async def test_load_step_from_one_phase(dut):
    """The same step after phase management has shed to one phase: the apply
    event brings in every healthy phase at once."""
    figures = await load_step_run(dut, "load_step_one", manage=1)
    assert figures["count_before_step"] == 1, f"not shed to one phase before the step: {figures}"
    assert figures["transient_warned"], f"no transient event on the step: {figures}"
    assert figures["all_stages_enabled_after_us"] is not None, "all phases never enabled after the step"


@cocotb.test()
async def test_commit_during_override(dut):
    """A commit written during an all-on override waits and lands at the
    hand-back update. Every command, the hand-back preset and the recompute
    after the landing are checked against the model."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    m = env.map
    await env.start()
    await env.release_resets()
    timing = MAP.put("TRE_TIME", "APPLY", 1200, MAP.reset("TRE_TIME"))
    await bring_up(env, [
        (m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))),
        (m.addr("TRE_CFG"), tre_enabled()),
        (m.addr("TRE_TIME"), timing),
    ])
    env.err_default = lambda env: 2
    await env.clocks(40 * 16)

    # the load rises with the undershoot, so the preset has a charge to follow
    rise = env.clock + 16
    env.iph_source = lambda env, phase: 40 if env.clock < rise else 40 + min(120, (env.clock - rise) // 8)
    env.err_script.extend([70, 80, 60, 50, 40, 30, 25, 20, 15, 12, 10, 9] + [4] * 8)
    await env.write_ok(m.bank_addr(7, "KP"), 2600)
    await env.until(lambda: env.transient_at(env.clock) == 1, 10 * 16, "tre_active")
    await env.write_ok(m.addr("COMMIT"), 1)
    pending_during = []
    while env.transient_at(env.clock) == 1:
        pending_during.append(await env.read_ok(m.addr("COMMIT")))
    await env.clocks(6 * 16)
    assert pending_during and all(pending_during), f"COMMIT.PENDING during the override: {pending_during}"
    assert await env.read_ok(m.addr("COMMIT")) == 0, "the commit never landed"

    check = LoopCheck(env, evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre))
    check.run()
    dut._log.info(f"{len(check.results)} updates, writers {check.writers}, hand-back at {check.handback_edges}, "
                  f"recompute at {check.recompute_edges}")
    assert not check.mismatches and not check.apb_mismatches, \
        f"{len(check.mismatches)} command and {len(check.apb_mismatches)} register mismatches\n{check.report()}"
    assert len(check.handback_edges) == 1, f"hand-backs at {check.handback_edges}"
    handback = check.handback_edges[0]
    assert handback in check.landing_edges, f"landings at {check.landing_edges}, hand-back at {handback}"
    assert handback + 16 in check.recompute_edges, f"recompute at {check.recompute_edges}, hand-back at {handback}"


def rise_clocks(env, phase, first, last):
    """Clocks in [first, last] at which one phase's pwm_o rises."""
    rises, level = [], 0
    for clock, pwm, *_ in env.pin_trace:
        bit = pwm >> phase & 1
        if bit and not level and first <= clock <= last:
            rises.append(clock)
        level = bit
    return rises


def pin_at(env, pin, phase, clock):
    """One phase's bit of pwm_o (pin 1) or pwm_en_o (pin 2) in a clock, from the pin trace."""
    level = 0
    for entry in env.pin_trace:
        if entry[0] > clock:
            break
        level = entry[pin] >> phase & 1
    return level


def high_runs(env, phase, first, last):
    """Lengths in clocks of the pulses of one phase that rise and fall inside
    [first, last]."""
    runs, rise, level = [], None, 0
    for clock, pwm, *_ in env.pin_trace:
        bit = pwm >> phase & 1
        if bit and not level and first <= clock <= last:
            rise = clock
        elif level and not bit and rise is not None and clock <= last:
            runs.append(clock - rise)
            rise = None
        level = bit
    return runs


@cocotb.test()
async def test_allon_limited_phase_keeps_running(dut):
    """DR-21: under a long all-on override one phase's current sits between
    OCP_PHASE.CBC and OCP_PHASE.LIMIT for about 30 of its samples. Once its
    end flag is high the phase stays low with its stage enabled while the
    other phases keep firing, and neither its PHASE_FAULT nor any other fault
    latches."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    m = env.map
    await env.start()
    await env.release_resets()
    await bring_up(env, [
        (m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))),
        (m.addr("TRE_CFG"), tre_enabled()),
        (m.addr("TRE_TIME"), MAP.put("TRE_TIME", "APPLY", 1200, MAP.reset("TRE_TIME"))),
    ])
    env.err_default = lambda env: 2
    await env.clocks(20 * 16)
    await env.write_ok(m.addr("WARN"), 0xFFFFFFFF)
    start = env.clock

    model = evr_model.RegisterFile()
    cfg = model.applied
    cbc = cfg.get("OCP_PHASE", "CBC")
    limit = cfg.get("OCP_PHASE", "LIMIT")
    limited = (cbc + limit) // 2
    assert cbc < limit, f"reset CBC {cbc} not below the phase OCP limit {limit}"
    assert evr_model.Balance.end_flag(limited, cfg), "the model does not limit the stimulus"

    env.iph_source = lambda env, phase: limited if phase == 3 and env.transient_at(env.clock) else 40
    env.err_script.extend([70] + [60] * 30 + [4] * 8)
    await env.until(lambda: env.transient_at(env.clock) == 1, 10 * 16, "tre_active")
    applied = env.clock
    await env.until(lambda: env.transient_at(env.clock) == 0, 1300, "the end of the override")
    released = env.clock
    await env.clocks(8 * 16)

    protection = evr_model.Protection()
    protection.run = evr_model.RUN_REGULATE
    samples = [code for edge, code, tag, asked in env.iph.valids if edge > start and tag == 3]
    over = [code for code in samples if code == limited]
    verdicts = [protection.on_iph(3, code, cfg) for code in samples]
    assert len(over) >= 15, f"only {len(over)} samples of phase 3 between the levels"
    assert not any(verdicts), "the model removes the phase for this stimulus"

    # the flag follows the first sample above CBC after a few clocks of pipeline
    first_over = min(edge for edge, code, tag, asked in env.iph.valids if edge > applied and tag == 3 and code == limited)
    held_from = first_over + 8
    rises = rise_clocks(env, 3, held_from, released - 2)
    window = range(held_from, released - 2)
    other_high = sum(pin_at(env, 1, 2, clock) for clock in window)
    dut._log.info(f"all-on from clock {applied} to {released}, {len(over)} samples at {limited} from {first_over}, "
                  f"phase 3 rises {rises[:12]}, phase 2 high in {other_high} of {len(window)} clocks")
    assert not rises, f"phase 3 rose at {rises[:8]} with its end flag high under all-on"
    assert other_high == len(window), f"phase 2 high in {other_high} of {len(window)} clocks under all-on"
    assert all(pin_at(env, 2, 3, clock) for clock in window), "phase 3 tri-stated while held low under all-on"
    assert env.fault_n == 1 and all(entry[3] == 1 for entry in env.pin_trace if entry[0] > start), \
        "fault_n_o fell under the limited all-on"
    assert await env.read_ok(m.addr("PHASE_FAULT")) == 0
    assert await env.read_ok(m.addr("FAULT")) == 0
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "RUN", status) == evr_model.RUN_REGULATE, f"STATUS {status:#x}"
    assert m.get("STATUS", "MASK", status) == 0xFF, f"STATUS {status:#x}"


@cocotb.test()
async def test_step_to_rated_load(dut):
    """DR-21 on the plant: with the transient engine on and eight fixed phases,
    a step from 150 A to the rated 300 A at 1 A/ns fires all-on while every
    phase already carries about 19 A. No phase may reach its phase OCP count,
    so no fault latches and the rail keeps regulating."""
    plant = BuckPlant(vout=0.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.commit([
        (MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW")),
        (MAP.addr("TRE_CFG"), tre_enabled()),
        (MAP.addr("PHASE_CFG"), phase_cfg(0)),
    ])
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    ramp_start = (rig.clock + 100) * 3e-9
    step_time = ramp_start + 25e-6
    plant.load_wave = Waveform.steps(0.0, [(ramp_start, 150.0, 0.02e9), (step_time, 300.0, STEP_SLEW * 1e9)])
    await rig.run(step_time - rig.clock * 3e-9 - 1e-6)
    await rig.write(MAP.addr("WARN"), 0xFFFFFFFF)

    peak = {"current": 0.0, "phase": None}

    def watch(board):
        for phase, current in enumerate(plant.current):
            if current > peak["current"]:
                peak["current"], peak["phase"] = current, phase
    rig.board.observers.append(watch)
    step_clock = clocks_for(step_time)
    await rig.run(20e-6)
    warn = await rig.read(MAP.addr("WARN"))
    report = await rig.status_report()
    dut._log.info(f"step from 150 A to 300 A at clock {step_clock}: peak phase current {peak['current']:.1f} A "
                  f"on phase {peak['phase']}, "
                  f"transient event {transient_warned(warn)}, fault_n_o low from {rig.recorder.fault_low[:1]}; {report}")
    assert transient_warned(warn), f"no transient event on the step; {report}"
    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert await rig.read(MAP.addr("PHASE_FAULT")) == 0, report
    assert await rig.read(MAP.addr("FAULT")) == 0, report
    assert rig.clock > step_clock


LONG_MIN_ON = 40
ABOVE_CBC = 400


@cocotb.test()
async def test_long_fired_pulse_ends(dut):
    """An all-on of up to 4095 clocks with MIN_ON 40 and the error held at
    200 codes. The samples of phase 1 rise above OCP_PHASE.CBC when its fired
    pulse has been high for about 300 clocks, and those of phase 0 when its
    pulse has been high for about 1040 clocks. The end flag is high in the
    clock after the edge that registers the sample and is seen at the next
    edge, so the clock after that is the last high clock. The error then
    returns to 0 and all-on ends when the pulses still running have been
    high for about 2060 clocks. Each of them ends at the later of the clock
    after tre_active falls and MIN_ON clocks high."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    m = env.map
    trace = PinTrace(env)
    env.hooks.append(trace)
    await env.start()
    await env.release_resets()
    await bring_up(env, [
        (m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))),
        (m.addr("TRE_CFG"), tre_enabled()),
        (m.addr("TRE_TIME"), MAP.put("TRE_TIME", "APPLY", 4095, MAP.reset("TRE_TIME"))),
        (m.addr("PWM_MIN"), MAP.put("PWM_MIN", "MIN_ON", LONG_MIN_ON, MAP.reset("PWM_MIN"))),
    ])
    env.err_default = lambda env: 2
    await env.clocks(20 * 16)
    cfg = evr_model.RegisterFile().applied
    assert evr_model.Balance.end_flag(ABOVE_CBC, cfg), "the model does not limit the stimulus"
    assert ABOVE_CBC <= cfg.get("OCP_PHASE", "LIMIT"), "the stimulus would trip the phase OCP"

    limited = {}
    env.iph_source = lambda env, phase: ABOVE_CBC if limited.get(phase, (0, 0))[0] <= env.clock < \
        limited.get(phase, (0, 0))[1] else 40
    env.err_default = lambda env: 200
    await env.until(lambda: env.transient_at(env.clock) == 1, 10 * 16, "tre_active")
    applied = env.clock
    await env.clocks(4)
    rises = {}
    for phase in range(8):
        pulse = trace.pulse_at(phase, env.clock)
        assert pulse is not None, f"phase {phase} not fired by all-on"
        rises[phase] = pulse[0]

    findings, cases = [], {}

    async def limit(phase, high_clocks):
        since = rises[phase] + high_clocks
        await env.until_clock(since)
        limited[phase] = (since, since + 2 * 16)
        await env.clocks(3 * 16)
        registered = next(edge for edge, code, tag, _ in env.iph.valids
                          if tag == phase and code == ABOVE_CBC and edge > since)
        last = registered + 2
        pulse = trace.pulse_at(phase, rises[phase])
        seen = None if pulse is None or pulse[1] is None else pulse[1] - 1
        cases[f"cbc_phase{phase}"] = {"rise": rises[phase], "sample_registered": registered,
                                      "high_clocks": last - rises[phase] + 1, "last_high": seen, "expected": last}
        if seen != last:
            findings.append(f"phase {phase}: end flag from a sample registered at {registered}, pulse risen at "
                            f"{rises[phase]} ends with last high clock {seen}, expected {last}")

    await limit(1, 300)
    await limit(0, 1040)
    await env.clocks(2 * 16)
    for phase in (0, 1):
        pulse = trace.pulse_at(phase, env.clock)
        assert pulse is not None, f"phase {phase} did not fire again after its flag fell"
        rises[phase] = pulse[0]

    await env.until_clock(rises[2] + 2050)
    env.err_default = lambda env: 0
    await env.until(lambda: env.transient_at(env.clock) == 0, 4 * 16, "the end of all-on")
    ended = env.clock
    await env.clocks(LONG_MIN_ON + 8)
    for phase in range(8):
        pulse = trace.pulse_at(phase, ended - 1)
        if pulse is None:
            continue
        last = max(ended + 1, pulse[0] + LONG_MIN_ON - 1)
        seen = None if pulse[1] is None else pulse[1] - 1
        cases[f"allon_end_phase{phase}"] = {"rise": pulse[0], "high_clocks": ended + 1 - pulse[0] + 1,
                                            "last_high": seen, "expected": last}
        if seen != last:
            findings.append(f"phase {phase}: all-on ends with tre_active low from {ended}, pulse risen at "
                            f"{pulse[0]} ends with last high clock {seen}, expected {last}")
    write_result(BENCH, "long_fired_pulse", {"make_target": f"make test BENCH={BENCH}", "all_on_from": applied,
                                             "cases": cases})
    dut._log.info(f"long fired pulses: {cases}")
    assert any(case["high_clocks"] > 1024 for case in cases.values()), f"no pulse past 1024 clocks: {cases}"
    assert not findings, "\n".join(findings)
