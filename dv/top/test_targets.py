import cocotb

import evr_model
from evr_env import Env, LoopCheck, bring_up, commit
from pins import CLOCK_PS, VOUT_LSB
from plant import CLOCK_PERIOD, BuckPlant, Waveform, load_step
from plant_rig import MAP, MAX_SLEW, MINIMAL, Rig, clocks_for, microseconds
from plant_rig import write_result as write_bench_result

BENCH = "targets_min" if MINIMAL else "targets"
MAKE_TARGET = f"make test BENCH={BENCH}"

# registers and reset values, from the register map
CTRL = MAP.addr("CTRL")
COMMIT = MAP.addr("COMMIT")
SS_SLEW = MAP.addr("SS_SLEW")
SD_SLEW = MAP.addr("SD_SLEW")
VID_RESET = MAP.reset("VID")
SS_SLEW_RESET = MAP.reset("SS_SLEW")
OV_LIMIT_RESET = MAP.get("OV", "LIMIT", MAP.reset("OV"))
PGOOD_WINDOW_RESET = MAP.get("PGOOD", "WINDOW", MAP.reset("PGOOD"))
PGOOD_DELAY_RESET = MAP.get("PGOOD", "DELAY", MAP.reset("PGOOD"))
PWM_PERIOD_RESET = MAP.get("PWM_PERIOD", "PWM_PERIOD", MAP.reset("PWM_PERIOD"))
MIN_ON_RESET = MAP.get("PWM_MIN", "MIN_ON", MAP.reset("PWM_MIN"))
MIN_OFF_RESET = MAP.get("PWM_MIN", "MIN_OFF", MAP.reset("PWM_MIN"))
FRAME = MAP.const("FRAME_LEN")

# targets from the requirements
LOAD_STEP_LIMIT = 45e-3
SETTLE_TIME = 30e-6
SETTLE_BAND = 0.01
LATENCY_LIMIT = 10
# the vote adds one edge to the default build
BUILD_LATENCY = 8 if MINIMAL else 9

SETPOINT = VID_RESET * VOUT_LSB


def write_result(name, figures):
    return write_bench_result(BENCH, name, figures)


def period_findings(monitor, since):
    """At most one pulse per period, each rising at its period start.

    With eight fixed phases slot k is phase k and its period starts when the
    counter equals k x P / 8.  The counter phase is taken from the rises
    themselves, as the most common remainder of (rise - offset) modulo P.
    A rise may wait up to MIN_OFF clocks after its period start.
    """
    period = PWM_PERIOD_RESET
    offsets = [(k * period * ((65536 + 7) // 8)) >> 16 for k in range(monitor.phases)]
    pulses = monitor.all_pulses(since)
    remainders = {}
    for pulse in pulses:
        remainder = (pulse.rise - offsets[pulse.phase]) % period
        remainders[remainder] = remainders.get(remainder, 0) + 1
    if not remainders:
        return []
    origin = max(remainders, key=remainders.get)

    findings = []
    for phase in monitor.pulses:
        phase = [pulse for pulse in phase if pulse.rise >= since]
        for before, after in zip(phase, phase[1:]):
            if after.rise - before.rise < period - MIN_OFF_RESET:
                findings.append(f"two pulses {after.rise - before.rise} clocks apart: {before} {after}")
    for pulse in pulses:
        late = (pulse.rise - offsets[pulse.phase] - origin) % period
        if late > MIN_OFF_RESET:
            findings.append(f"rise {late} clocks after its period start: {pulse}")
    return findings


def expected_soft_start_codes(slew, target):
    """DAC code on each soft-start update: R steps by the slew and lands on the target."""
    codes = []
    reference = 0
    while reference != target << 16:
        reference = min(reference + slew, target << 16)
        codes.append(reference >> 16)
    return codes


def latency_figures(board, recorder, since):
    """Clocks from the edge that samples the error valid to the PWM load edge."""
    loads = recorder.load_clocks
    latencies = []
    missing = []
    position = 0
    for clock, _, _ in board.error_adc.returns:
        if clock < since:
            continue
        while position < len(loads) and loads[position] <= clock:
            position += 1
        if position < len(loads) and loads[position] < clock + FRAME:
            # the valid is high in clock d and sampled at edge d + 1;
            # the load strobe is first high in clock m, after load edge m
            latencies.append(loads[position] - (clock + 1))
        else:
            missing.append(clock)
    return latencies, missing


def window_filled(returns, since):
    """Clock of the Vout return that completes DELAY consecutive in-window samples."""
    count = 0
    for clock, code, _ in returns:
        if clock < since:
            continue
        if abs(code - VID_RESET) <= PGOOD_WINDOW_RESET:
            count += 1
            if count == PGOOD_DELAY_RESET:
                return clock
        else:
            count = 0
    return None


async def soft_start(rig):
    await rig.write(CTRL, 1)
    reached = await rig.run_until(lambda: rig.recorder.pgood == 1, 240e-6)
    return reached


@cocotb.test()
async def test_soft_start(dut):
    """Soft start from 0 V to 0.75 V at the reset configuration."""
    plant = BuckPlant(vout=0.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    enable_clock = rig.board.clock
    reached = await soft_start(rig)
    await rig.run(10e-6)
    recorder = rig.recorder
    board = rig.board
    status = await rig.status_report()
    dut._log.info(f"after soft start: {status}")

    # reference against its own model, one DAC sample per update
    samples = [code for clock, code in board.dac_samples if clock >= enable_clock]
    first = next((i for i, code in enumerate(samples) if code), None)
    assert first is not None, "DAC code never left zero"
    expected = expected_soft_start_codes(SS_SLEW_RESET, VID_RESET)
    start = next(i for i, code in enumerate(expected) if code)
    seen = samples[first:first + len(expected) - start]
    mismatches = [
        (i, want, got) for i, (want, got) in enumerate(zip(expected[start:], seen)) if want != got
    ]
    drops = [
        (clock, before, after)
        for (_, before), (clock, after) in zip(board.dac_samples, board.dac_samples[1:])
        if clock >= enable_clock and after < before
    ]
    assert not drops, f"DAC code fell (clock, before, after): {drops[:5]}; {status}"
    assert not mismatches, f"soft-start DAC codes differ (update, expected, seen): {mismatches[:5]}"
    assert samples[-1] == VID_RESET

    # no overshoot past the OV limit
    ov_limit = OV_LIMIT_RESET * VOUT_LSB
    assert recorder.vout_max < ov_limit, f"Vout peaked at {recorder.vout_max:.4f} V at clock {recorder.vout_max_clock}"
    assert not recorder.fault_low, f"fault_n_o low from clock {recorder.fault_low[0]}"

    # power good counts in-window Vout samples taken in REGULATE only; the
    # reference lands on the target within one update of REGULATE, so the
    # count may start one sample either side of the first target code
    assert reached, "pgood_o never rose"
    pgood_clock = next(clock for clock, level in recorder.pgood_edges if level)
    target_clock = next(clock for clock, code in board.dac_samples if code == VID_RESET)
    earliest = window_filled(board.vout_adc.returns, target_clock - FRAME)
    latest = window_filled(board.vout_adc.returns, target_clock + FRAME)
    assert latest is not None, "Vout never held in the power-good window"
    assert earliest < pgood_clock <= latest + 2, (
        f"pgood_o rose at clock {pgood_clock}, expected after {earliest} and by {latest + 2}"
    )
    assert [level for _, level in recorder.pgood_edges] == [1], "pgood_o dropped"

    findings = rig.check_interface()
    ramp_us = (target_clock - enable_clock) * CLOCK_PERIOD * 1e6
    figures = {
        "make_target": MAKE_TARGET,
        "vout_peak_v": round(recorder.vout_max, 6),
        "ov_limit_v": ov_limit,
        "enable_to_target_us": round(ramp_us, 3),
        "target_to_pgood_us": round((pgood_clock - target_clock) * CLOCK_PERIOD * 1e6, 3),
    }
    write_result("soft_start", figures)
    dut._log.info(f"soft start: {figures}")
    assert not findings, "\n".join(findings[:10])


@cocotb.test()
async def test_load_step(dut):
    """0 to 150 A at 1 A/ns: within 45 mV, and within 1% after 30 us."""
    plant = BuckPlant(vout=0.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    reached = await soft_start(rig)
    assert reached, f"pgood_o never rose; {await rig.status_report()}"
    await rig.run(20e-6)

    step_time = (rig.board.clock + 100) * CLOCK_PERIOD
    plant.load_wave = load_step(step_time, 0.0, 150.0, 1.0)
    step_clock = clocks_for(step_time)
    settle_clock = step_clock + clocks_for(SETTLE_TIME)
    rig.recorder.watch_step(step_clock, settle_clock)
    await rig.run(SETTLE_TIME + 30e-6)

    recorder = rig.recorder
    peak = recorder.window_peak
    settled = recorder.settle_peak
    figures = {
        "make_target": MAKE_TARGET,
        "load_step_a": 150.0,
        "slew_a_per_ns": 1.0,
        "peak_deviation_mv": round(peak * 1e3, 3),
        "peak_after_us": round((recorder.window_peak_clock - step_clock) * CLOCK_PERIOD * 1e6, 3),
        "deviation_after_30us_mv": round(settled * 1e3, 3),
        "limit_mv": LOAD_STEP_LIMIT * 1e3,
        "settle_band_mv": SETTLE_BAND * SETPOINT * 1e3,
        "load_current_end_a": round(plant.load_current, 3),
        "inductor_current_end_a": round(plant.total_current, 3),
        "target_met": peak <= LOAD_STEP_LIMIT and settled <= SETTLE_BAND * SETPOINT,
    }
    path = write_result("load_step", figures)
    dut._log.info(f"load step: {figures} written to {path}")

    findings = rig.check_interface()
    assert not recorder.fault_low, f"fault_n_o low from clock {recorder.fault_low[0]}; {await rig.status_report()}"
    assert peak <= LOAD_STEP_LIMIT, f"output moved {peak * 1e3:.2f} mV from the setpoint"
    assert settled <= SETTLE_BAND * SETPOINT, (
        f"output {settled * 1e3:.2f} mV away at clock {recorder.settle_peak_clock}, 30 us after the step"
    )
    assert not findings, "\n".join(findings[:10])


@cocotb.test()
async def test_update_latency(dut):
    """Error valid to PWM register load on every update, at most ten clocks."""
    plant = BuckPlant(vout=0.0, load=load_step(60e-6, 0.0, 100.0, 1.0))
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.write(SS_SLEW, 8 * SS_SLEW_RESET)
    await rig.write(COMMIT, 1)
    await rig.run(1e-6)
    await rig.write(CTRL, 1)
    await rig.run(80e-6)

    recorder = rig.recorder
    first_load = recorder.load_clocks[0] if recorder.load_clocks else None
    assert first_load is not None, "dpwm_load never seen high"
    latencies, missing = latency_figures(rig.board, recorder, first_load)
    figures = {
        "make_target": MAKE_TARGET,
        "updates": len(latencies),
        "latency_min_clocks": min(latencies) if latencies else None,
        "latency_max_clocks": max(latencies) if latencies else None,
        "limit_clocks": LATENCY_LIMIT,
        "updates_without_load": len(missing),
    }
    write_result("latency", figures)
    dut._log.info(f"latency: {figures}")
    assert latencies, "no update measured"
    assert not missing, f"no PWM load within a frame of the error valid at clocks {missing[:5]}"
    assert max(latencies) <= LATENCY_LIMIT, f"latency up to {max(latencies)} clocks"
    assert len(set(latencies)) == 1, f"latency varies: {sorted(set(latencies))}"
    assert latencies[0] == BUILD_LATENCY, f"latency {latencies[0]} clocks, the build takes {BUILD_LATENCY}"
    findings = rig.check_interface()
    assert not findings, "\n".join(findings[:10] + [await rig.status_report()])


@cocotb.test()
async def test_pulse_rules(dut):
    """Minimum on and off times, one pulse per period, no PWM on a disabled phase."""
    plant = BuckPlant(vout=0.0, load=load_step(50e-6, 0.0, 150.0, 1.0, hold=20e-6))
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.write(SS_SLEW, 8 * SS_SLEW_RESET)
    await rig.write(SD_SLEW, 8 * SS_SLEW_RESET)
    await rig.write(COMMIT, 1)
    await rig.run(1e-6)
    enable_clock = rig.board.clock
    await rig.write(CTRL, 1)
    await rig.run(100e-6)

    # soft stop ends in OFF with every phase tri-stated
    stop_clock = rig.board.clock
    await rig.write(CTRL, 0)
    await rig.run(40e-6)
    quiet_clock = rig.board.clock - clocks_for(10e-6)

    monitor = rig.board.monitor
    status = await rig.status_report()
    dut._log.info(f"after soft stop: {status}")
    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {status}"
    pulses = monitor.all_pulses(enable_clock)
    assert pulses, "no pulses"

    # every phase switches in regulation; a period may lack its pulse only
    # where the duty word is below MIN_ON, as on the load release
    regulated = (enable_clock + clocks_for(40e-6), stop_clock)
    periods = (regulated[1] - regulated[0]) / PWM_PERIOD_RESET
    for phase in range(plant.phases):
        count = sum(1 for p in monitor.pulses[phase] if regulated[0] <= p.rise < regulated[1])
        assert count >= 0.8 * periods, f"phase {phase}: {count} pulses in {periods:.1f} periods"
    late = [p for p in pulses if p.fall >= quiet_clock]
    assert not late, f"pulses after soft stop: {late[:3]}"
    assert int(dut.pwm_en_o.value) == 0, "a phase still enabled after soft stop"
    assert rig.board.monitor.rise_clock == [None] * plant.phases, "pwm_o still high after soft stop"

    on_times = [pulse.on_ps for pulse in pulses]
    findings = rig.check_pulses(since=enable_clock) + period_findings(rig.board.monitor, enable_clock)
    figures = {
        "make_target": MAKE_TARGET,
        "pulses": len(pulses),
        "on_time_min_ps": min(on_times),
        "on_time_max_ps": max(on_times),
        "min_on_ps": MIN_ON_RESET * CLOCK_PS,
        "min_off_ps": MIN_OFF_RESET * CLOCK_PS,
        "rule_findings": len(findings),
    }
    write_result("pulses", figures)
    dut._log.info(f"pulses: {figures}")
    summary = [f"{len(findings)} findings in all", await rig.status_report()]
    assert not findings, "\n".join(findings[:10] + summary)


# saturation and recovery, on the plant with every command against the model

class IntegratorWatch:
    """pid_integ in every clock against the integrator limits in force."""

    def __init__(self, imin, imax):
        self.low = imin << 16
        self.high = imax << 16
        self.outside = []
        self.peak = None
        self.trough = None

    def __call__(self, env, clock):
        value = env.read_net("pid_integ", 36)
        if value is None:
            self.outside.append((clock, None))
            return
        self.peak = value if self.peak is None else max(self.peak, value)
        self.trough = value if self.trough is None else min(self.trough, value)
        if not self.low <= value <= self.high and len(self.outside) < 20:
            self.outside.append((clock, value))


async def plant_env(dut, plant, writes):
    env = Env(dut)
    env.attach_plant(plant)
    limits = evr_model.RegisterFile().applied.bank()
    watch = IntegratorWatch(limits.imin, limits.imax)
    await env.start()
    await env.release_resets()
    # the check starts at the release, because the registers may start from a
    # random state and pulse a converter before the reset
    env.check_since = env.pin_history["rst_n"][-1][0]
    await bring_up(env, [(MAP.addr("ADC_CFG"), MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG")))]
                   + list(writes))
    env.hooks.append(watch)
    return env, watch


def command_check(env, dut):
    check = LoopCheck(env, evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre), env.check_since)
    check.run()
    assert not check.mismatches and not check.apb_mismatches, \
        f"{len(check.mismatches)} command and {len(check.apb_mismatches)} register mismatches\n{check.report()}"
    return check


def recovery(env, start, end, target, band):
    """Clock between start and end from which the output stays within band of
    target until end, or None."""
    trace = env.vout_trace
    end = min(end, len(trace))
    last_out = None
    for clock in range(start, end):
        if abs(trace[clock] - target) > band:
            last_out = clock
    if last_out is None:
        return start
    return last_out + 1 if last_out + 1 < end else None


def vout_profile(env, step):
    """The output every step seconds, in mV, for the record."""
    stride = clocks_for(step)
    return [round(value * 1e3, 1) for value in env.vout_trace[::stride]]


@cocotb.test()
async def test_saturation_overload(dut):
    """A 0 to 60 A step at 1 A/ns against an output clamp at 1.35 times the
    nominal duty holds the command at UMAX while the inductors catch up, and
    the release holds it at UMIN. The output returns to the band, every
    command matches the model and the integrator stays within its clamp in
    every clock."""
    umax = 4500
    plant = BuckPlant(vout=0.0, load=Waveform.steps(0.0, [(150e-6, 60.0, 1e9), (230e-6, 0.0, 1e9)]))
    bank = MAP.bank_addr(7, "UMAX")
    env, watch = await plant_env(dut, plant, [(bank, umax)])
    await env.until(lambda: env.clock * CLOCK_PERIOD > 320e-6, clocks_for(400e-6), "the end of the run")
    report = [await env.read_ok(MAP.addr(name)) for name in ("STATUS", "FAULT", "PHASE_FAULT")]

    check = command_check(env, dut)
    band = SETTLE_BAND * SETPOINT
    after_step = recovery(env, clocks_for(150e-6), clocks_for(230e-6), SETPOINT, band)
    after_release = recovery(env, clocks_for(230e-6), env.clock, SETPOINT, band)
    figures = {
        "make_target": MAKE_TARGET,
        "umax": umax,
        "updates_checked": len(check.results),
        "updates_at_umax": sum(1 for _, side in check.saturated if side > 0),
        "updates_at_umin": sum(1 for _, side in check.saturated if side < 0),
        "integrator_peak": watch.peak,
        "integrator_trough": watch.trough,
        "integrator_outside_clamp": len(watch.outside),
        "back_in_band_after_step_us": microseconds(after_step - clocks_for(150e-6)) if after_step else None,
        "back_in_band_after_release_us": microseconds(after_release - clocks_for(230e-6)) if after_release else None,
        "status_fault_phase_fault": [hex(value) for value in report],
        "run_states": env.run_trace[-6:],
        "vout_every_5us_mv": vout_profile(env, 5e-6),
    }
    write_result("saturation_overload", figures)
    dut._log.info(f"saturation overload: {figures}")
    assert env.fault_n == 1, f"a fault latched: {figures['status_fault_phase_fault']}"
    assert not watch.outside, f"pid_integ outside its clamp: {watch.outside[:5]}"
    assert figures["updates_at_umax"] and figures["updates_at_umin"], "the commands did not reach both output limits"
    assert after_step is not None, "output never returned to the band under load"
    assert after_release is not None, "output never returned to the band after the release"


@cocotb.test()
async def test_saturation_dvid_step(dut):
    """A DVID step down from 0.75 V to 0.5 V and back at the fastest slew drives
    the command to UMIN; the output follows back into the band, every command
    matches the model and the integrator stays within its clamp."""
    low_vid = 1000
    plant = BuckPlant(vout=0.0, load=10.0)
    uv = MAP.put("UV", "LIMIT", 600, MAP.reset("UV"))
    env, watch = await plant_env(dut, plant, [(MAP.addr("DVID_SLEW"), MAX_SLEW), (MAP.addr("UV"), uv)])
    await env.clocks(clocks_for(20e-6))
    down = env.clock
    await commit(env, [(MAP.addr("VID"), low_vid)])
    await env.clocks(clocks_for(60e-6))
    up = env.clock
    await commit(env, [(MAP.addr("VID"), VID_RESET)])
    await env.clocks(clocks_for(60e-6))
    report = [await env.read_ok(MAP.addr(name)) for name in ("STATUS", "FAULT", "PHASE_FAULT")]

    check = command_check(env, dut)
    band = SETTLE_BAND * SETPOINT
    low_target = low_vid * VOUT_LSB
    at_low = recovery(env, down, up, low_target, SETTLE_BAND * low_target)
    at_high = recovery(env, up, env.clock, SETPOINT, band)
    figures = {
        "make_target": MAKE_TARGET,
        "updates_checked": len(check.results),
        "updates_at_umin": sum(1 for _, side in check.saturated if side < 0),
        "integrator_peak": watch.peak,
        "integrator_trough": watch.trough,
        "integrator_outside_clamp": len(watch.outside),
        "in_band_after_down_us": microseconds(at_low - down) if at_low else None,
        "in_band_after_up_us": microseconds(at_high - up) if at_high else None,
        "status_fault_phase_fault": [hex(value) for value in report],
        "run_states": env.run_trace[-6:],
        "vout_every_5us_mv": vout_profile(env, 5e-6),
    }
    write_result("saturation_dvid", figures)
    dut._log.info(f"saturation dvid: {figures}")
    assert env.fault_n == 1, f"a fault latched: {figures['status_fault_phase_fault']}"
    assert not watch.outside, f"pid_integ outside its clamp: {watch.outside[:5]}"
    assert figures["updates_at_umin"], "the down step never held the command at its lower limit"
    assert at_low is not None, "output never settled at 0.5 V"
    assert at_high is not None, "output never returned to 0.75 V"
