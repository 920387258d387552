import cocotb

from pins import VOUT_LSB
from plant import BuckPlant
from plant_rig import MAP, MINIMAL, Rig, clocks_for, microseconds, write_result

BENCH = "dvid_min" if MINIMAL else "dvid"
MAKE_TARGET = f"make test BENCH={BENCH}"

LOAD = 100.0
LOW_VID = 1500
HIGH_VID = 1700
UPDATE_SECONDS = 48e-9
BEFORE_RAMP = 40e-6
AFTER_RAMP = 60e-6
SETTLE_BAND = 0.01
SETTLE_TIME = 30e-6
# the bound on the excursion past the target once the reference has landed
# (Reference, DVID ramp end)
EXCURSION_LIMIT = 15e-3


def slew_word(mv_per_us):
    """DVID_SLEW for a slew in mV/us: 0.5 mV codes per update, 16 fraction bits."""
    return round(mv_per_us * 1e-3 / 1e-6 * UPDATE_SECONDS / VOUT_LSB * 65536)


async def ramp_run(dut, mv_per_us, up):
    start_vid, end_vid = (LOW_VID, HIGH_VID) if up else (HIGH_VID, LOW_VID)
    plant = BuckPlant(vout=0.0, load=LOAD)
    rig = Rig(dut, plant, keep_vout=True)
    await rig.bring_up()
    await rig.commit([
        (MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW")),
        (MAP.addr("VID"), start_vid),
    ])
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    await rig.run(BEFORE_RAMP)

    word = slew_word(mv_per_us)
    await rig.commit([(MAP.addr("DVID_SLEW"), word), (MAP.addr("VID"), end_vid)])
    ramp_clock = rig.clock
    ramp_time = abs(end_vid - start_vid) * VOUT_LSB / (mv_per_us * 1e3)
    await rig.run(ramp_time + AFTER_RAMP)
    report = await rig.status_report()

    landed = next((clock for clock, code in rig.board.dac_samples if clock >= ramp_clock and code == end_vid), None)
    assert landed is not None, f"the DAC code never reached {end_vid}; {report}"
    target = end_vid * VOUT_LSB
    after = rig.recorder.vout_between(landed, rig.clock)
    above = max(after) - target
    below = target - min(after)
    settle_from = landed + clocks_for(SETTLE_TIME)
    late = rig.recorder.vout_between(settle_from, rig.clock)
    late_peak = max(abs(value - target) for value in late)
    during = rig.recorder.vout_between(ramp_clock, landed)
    figures = {
        "make_target": MAKE_TARGET,
        "load_a": LOAD,
        "slew_mv_per_us": mv_per_us,
        "slew_word": word,
        "from_mv": start_vid * VOUT_LSB * 1e3,
        "to_mv": end_vid * VOUT_LSB * 1e3,
        "ramp_us": microseconds(landed - ramp_clock),
        "overshoot_mv": round(above * 1e3, 3),
        "undershoot_mv": round(below * 1e3, 3),
        "limit_mv": EXCURSION_LIMIT * 1e3,
        "peak_vout_during_ramp_mv": round(max(during) * 1e3, 2) if during else None,
        "deviation_30us_after_landing_mv": round(late_peak * 1e3, 3),
    }
    name = f"{'up' if up else 'down'}_{mv_per_us}"
    write_result(BENCH, name, figures)
    dut._log.info(f"DVID {name}: {figures}")

    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert above <= EXCURSION_LIMIT, f"{name}: output {above * 1e3:.2f} mV above {target * 1e3:.1f} mV after the ramp"
    assert below <= EXCURSION_LIMIT, f"{name}: output {below * 1e3:.2f} mV below {target * 1e3:.1f} mV after the ramp"
    assert late_peak <= SETTLE_BAND * target, \
        f"{name}: output {late_peak * 1e3:.2f} mV from the target 30 us after the ramp"
    findings = rig.check_pulses(ramp_clock)
    assert not findings, "\n".join(findings[:10])


@cocotb.test()
async def test_up_slowest(dut):
    """0.75 V to 0.85 V at 1 mV/us and 100 A."""
    await ramp_run(dut, 1, up=True)


@cocotb.test()
async def test_down_slowest(dut):
    """0.85 V to 0.75 V at 1 mV/us and 100 A."""
    await ramp_run(dut, 1, up=False)


@cocotb.test()
async def test_up_fastest(dut):
    """0.75 V to 0.85 V at 40 mV/us and 100 A."""
    await ramp_run(dut, 40, up=True)


@cocotb.test()
async def test_down_fastest(dut):
    """0.85 V to 0.75 V at 40 mV/us and 100 A."""
    await ramp_run(dut, 40, up=False)
