import cocotb

from pins import VOUT_LSB
from plant import BuckPlant
from plant_rig import DVID_BOUNDS, MAP, Rig, clocks_for, microseconds, slew_word, write_result

BENCH = "dvid"
MAKE_TARGET = f"make test BENCH={BENCH}"

LOAD = 100.0
START_VID = 1500
STEP = 200
BEFORE_RAMP = 40e-6
WINDOW = 40e-6
SETTLE_BAND = 0.01


async def ramp_run(dut, mv_per_us, up):
    """Eight fixed phases at 100 A with the reset bank, the load line at 0 and
    the transient engine on at its reset levels: a 100 mV ramp from 0.75 V."""
    end_vid = START_VID + (STEP if up else -STEP)
    plant = BuckPlant(vout=0.0, load=LOAD)
    rig = Rig(dut, plant, keep_vout=True)
    await rig.bring_up()
    await rig.commit([
        (MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW")),
        (MAP.addr("TRE_CFG"), MAP.put("TRE_CFG", "EN", 1, MAP.reset("TRE_CFG"))),
    ])
    assert MAP.reset("LOADLINE") == 0 and MAP.get("PHASE_CFG", "MANAGE", MAP.reset("PHASE_CFG")) == 0
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    await rig.run(BEFORE_RAMP)

    word = slew_word(mv_per_us)
    await rig.commit([(MAP.addr("DVID_SLEW"), word), (MAP.addr("VID"), end_vid)])
    ramp_clock = rig.clock
    ramp_time = STEP * VOUT_LSB / (mv_per_us * 1e3)
    await rig.run(ramp_time + WINDOW + 2e-6)
    report = await rig.status_report()
    violations = await rig.read(MAP.addr("VIOLATIONS"))

    landed = next((clock for clock, code in rig.board.dac_samples if clock >= ramp_clock and code == end_vid), None)
    assert landed is not None, f"the DAC code never reached {end_vid}; {report}"
    target = end_vid * VOUT_LSB
    sign = 1.0 if up else -1.0
    trace = rig.recorder.vout_between(ramp_clock, landed + clocks_for(WINDOW))
    reached = next((index for index, value in enumerate(trace) if sign * (value - target) >= 0), None)
    assert reached is not None, f"Vout never reached {target * 1e3:.1f} mV; {report}"
    after = trace[reached:]
    overshoot = max(max(sign * (value - target) for value in after), 0.0)
    counter = max(max(-sign * (value - target) for value in after), 0.0)
    outside = [index for index, value in enumerate(trace) if abs(value - target) > SETTLE_BAND * target]
    landed_index = landed - ramp_clock
    settling = max((outside[-1] - landed_index) * 3e-9, 0.0) if outside else 0.0
    limit_over, limit_counter, limit_settle = DVID_BOUNDS[(mv_per_us, up)]
    name = f"{'up' if up else 'down'}_{mv_per_us}"
    figures = {
        "make_target": MAKE_TARGET,
        "load_a": LOAD,
        "slew_mv_per_us": mv_per_us,
        "slew_word": word,
        "to_mv": target * 1e3,
        "ramp_us": microseconds(landed - ramp_clock),
        "overshoot_mv": round(overshoot * 1e3, 3),
        "counter_swing_mv": round(counter * 1e3, 3),
        "settling_us": round(settling * 1e6, 3),
        "limits_mv_mv_us": (limit_over * 1e3, limit_counter * 1e3, limit_settle * 1e6),
        "violations": violations,
    }
    write_result(BENCH, name, figures)
    dut._log.info(f"DVID {name}: {figures}")

    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    missed = []
    if overshoot > limit_over:
        missed.append(f"overshoot {overshoot * 1e3:.2f} mV against {limit_over * 1e3:.0f} mV")
    if counter > limit_counter:
        missed.append(f"counter-swing {counter * 1e3:.2f} mV against {limit_counter * 1e3:.0f} mV")
    if settling > limit_settle:
        missed.append(f"settling {settling * 1e6:.2f} us against {limit_settle * 1e6:.0f} us")
    assert not missed, f"{name}: " + "; ".join(missed)
    findings = rig.check_pulses(ramp_clock)
    assert not findings, "\n".join(findings[:10])


@cocotb.test()
async def test_up_slowest(dut):
    """0.75 V to 0.85 V at 1 mV/us and 100 A."""
    await ramp_run(dut, 1, up=True)


@cocotb.test()
async def test_down_slowest(dut):
    """0.75 V to 0.65 V at 1 mV/us and 100 A."""
    await ramp_run(dut, 1, up=False)


@cocotb.test()
async def test_up_fastest(dut):
    """0.75 V to 0.85 V at 40 mV/us and 100 A."""
    await ramp_run(dut, 40, up=True)


@cocotb.test()
async def test_down_fastest(dut):
    """0.75 V to 0.65 V at 40 mV/us and 100 A."""
    await ramp_run(dut, 40, up=False)
