import cocotb

from plant import BuckPlant
from plant_rig import MAP, MINIMAL, PERIOD_RESET, Rig, clocks_for, ph_timing, phase_cfg, write_result

BENCH = "phase_rotation_min" if MINIMAL else "phase_rotation"
MAKE_TARGET = f"make test BENCH={BENCH}"

UPDATE_CLOCKS = 16
# a rotation waits until the dwell count reaches ((P + 15) >> 4) + 1, and the dwell count
# is 0 at the edge of a present or swap, so the swap comes that many updates plus one later
WAIT_UPDATES = ((PERIOD_RESET + 15) >> 4) + 2
LOAD = 25.0


@cocotb.test()
async def test_rotation_waits_for_raised_period(dut):
    """With rotation due at every update, a rotation swap comes no sooner than one PWM counter
    cycle after the present of a drop or the previous swap, so every channel that a drop keeps
    starts its raised period before it can be swapped out."""
    plant = BuckPlant(vout=0.0, load=LOAD)
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.commit([
        (MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW")),
        (MAP.addr("PHASE_CFG"), phase_cfg(rotate=1)),
        (MAP.addr("PH_TIMING"), ph_timing(dwell=8, rotate=1)),
    ])
    # switching starts here, so the sheds after soft start are seen as well
    await rig.write(MAP.addr("CTRL"), 1)

    # the presented count and mask, read back to back, and each change with its clock
    changes = []
    last = None
    end = rig.clock + clocks_for(180e-6)
    while rig.clock < end:
        status = await rig.read(MAP.addr("STATUS"))
        now = (MAP.get("STATUS", "COUNT", status), MAP.get("STATUS", "MASK", status))
        if now != last:
            changes.append((rig.clock, now[0], now[1]))
            last = now
    report = await rig.status_report()

    swaps = []
    for (clock_before, count_before, mask_before), (clock, count, mask) in zip(changes, changes[1:]):
        if count == count_before and mask != mask_before:
            swaps.append({"clock": clock, "count": count, "after_change": clock - clock_before})
    drops = sum(1 for before, after in zip(changes, changes[1:]) if after[1] < before[1])
    # a read takes a few clocks, so each change is seen up to one read late
    shortest = min((swap["after_change"] for swap in swaps), default=None)
    figures = {
        "make_target": MAKE_TARGET,
        "load_a": LOAD,
        "drops": drops,
        "swaps": len(swaps),
        "shortest_gap_clocks": shortest,
        "wait_clocks": WAIT_UPDATES * UPDATE_CLOCKS,
    }
    write_result(BENCH, "rotation_wait", figures)
    dut._log.info(f"rotation wait: {figures}")

    assert rig.recorder.pgood == 1, f"pgood_o low at the end; {report}"
    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert drops >= 3 and len(swaps) >= 10, f"too few moves: {drops} drops, {len(swaps)} swaps; {report}"
    early = [swap for swap in swaps if swap["after_change"] < (WAIT_UPDATES - 1) * UPDATE_CLOCKS]
    assert not early, f"swaps sooner than one counter cycle after the previous change: {early[:5]}"
