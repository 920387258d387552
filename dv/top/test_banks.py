import cocotb

from plant import BuckPlant, load_step
from plant_rig import MAP, MINIMAL, SETPOINT, Rig, clocks_for, microseconds, phase_cfg, write_result

BENCH = "banks_min" if MINIMAL else "banks"
MAKE_TARGET = f"make test BENCH={BENCH}"

# the load-step limits of the requirements, applied to a step sized to the count
LOAD_STEP_LIMIT = 45e-3
SETTLE_TIME = 30e-6
SETTLE_BAND = 0.01
STEP_SLEW = 1.0
AMPS_PER_PHASE = 30.0
SETTLE_BEFORE_STEP = 40e-6


async def fixed_count_step(dut, count):
    """A 0 to 30 A x count step at 1 A/ns on count fixed phases with the reset
    configuration otherwise, so the bank of that count carries the loop."""
    plant = BuckPlant(vout=0.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    # the soft-start slew scales with the count, so the charging current of
    # the output capacitor (15 A per phase) stays below the phase OCP level
    await rig.commit([
        (MAP.addr("SS_SLEW"), count * MAP.reset("SS_SLEW")),
        (MAP.addr("PHASE_CFG"), phase_cfg(installed=(1 << count) - 1, manage=0)),
    ])
    assert await rig.soft_start(limit_seconds=400e-6), f"pgood_o never rose; {await rig.status_report()}"
    since = rig.clock
    await rig.run(SETTLE_BEFORE_STEP)
    status = await rig.read(MAP.addr("STATUS"))

    step_high = AMPS_PER_PHASE * count
    step_time = (rig.clock + 100) * 3e-9
    plant.load_wave = load_step(step_time, 0.0, step_high, STEP_SLEW)
    step_clock = clocks_for(step_time)
    recorder = rig.recorder
    recorder.watch_step(step_clock, step_clock + clocks_for(SETTLE_TIME))
    await rig.run(SETTLE_TIME + 20e-6)
    end_status = await rig.read(MAP.addr("STATUS"))
    violations = await rig.read(MAP.addr("VIOLATIONS"))
    rejections = await rig.read(MAP.addr("REJECTIONS"))
    report = await rig.status_report()

    findings = rig.check_pulses(since)
    figures = {
        "make_target": MAKE_TARGET,
        "phases": count,
        "bank": count - 1,
        "load_step_a": step_high,
        "slew_a_per_ns": STEP_SLEW,
        "peak_deviation_mv": round(recorder.window_peak * 1e3, 3),
        "peak_after_us": microseconds(recorder.window_peak_clock - step_clock) if recorder.window_peak_clock else None,
        "deviation_after_30us_mv": round(recorder.settle_peak * 1e3, 3),
        "limit_mv": LOAD_STEP_LIMIT * 1e3,
        "settle_band_mv": SETTLE_BAND * SETPOINT * 1e3,
        "violations": violations,
        "rejections": rejections,
        "rule_findings": len(findings),
        "target_met": recorder.window_peak <= LOAD_STEP_LIMIT and recorder.settle_peak <= SETTLE_BAND * SETPOINT,
    }
    write_result(BENCH, f"step_{count}_phases", figures)
    dut._log.info(f"{count} phases: {figures}")

    assert MAP.get("STATUS", "COUNT", status) == count, f"count before the step: {report}"
    assert MAP.get("STATUS", "COUNT", end_status) == count, f"count after the step: {report}"
    assert not recorder.fault_low, f"fault_n_o low from clock {recorder.fault_low[0]}; {report}"
    assert violations == 0 and rejections == 0, f"{violations} violations, {rejections} rejections; {report}"
    assert not findings, "\n".join(findings[:10])
    assert recorder.window_peak <= LOAD_STEP_LIMIT, \
        f"{count} phases, {step_high:.0f} A step: output moved {recorder.window_peak * 1e3:.2f} mV"
    assert recorder.settle_peak <= SETTLE_BAND * SETPOINT, \
        f"{count} phases: output {recorder.settle_peak * 1e3:.2f} mV away at clock {recorder.settle_peak_clock}, " \
        f"30 us after the step"


@cocotb.test()
async def test_step_one_phase(dut):
    """0 to 30 A at 1 A/ns on one fixed phase, bank 0."""
    await fixed_count_step(dut, 1)


@cocotb.test()
async def test_step_two_phases(dut):
    """0 to 60 A at 1 A/ns on two fixed phases, bank 1."""
    await fixed_count_step(dut, 2)


@cocotb.test()
async def test_step_four_phases(dut):
    """0 to 120 A at 1 A/ns on four fixed phases, bank 3."""
    await fixed_count_step(dut, 4)


@cocotb.test()
async def test_step_eight_phases(dut):
    """0 to 240 A at 1 A/ns on eight fixed phases, bank 7."""
    await fixed_count_step(dut, 8)
