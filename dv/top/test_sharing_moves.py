import cocotb

from plant import Waveform
from plant_rig import MAP, ph_timing, phase_cfg, write_result
from test_sharing import SETTLE, mismatched_rig, plateaus, share_check

BENCH = "sharing_moves"
MAKE_TARGET = f"make test BENCH={BENCH}"


@cocotb.test()
async def test_shares_through_adds_and_drops(dut):
    """Phase management on the mismatched board, with the load held at a
    level inside each count from 1 to 8 and back: after each add and drop
    every active phase settles to the average within a trim step and the
    ripple allowance by the end of the level."""
    levels = plateaus()
    start = 40e-6
    points = [(0.0, levels[0][1])]
    for index, (_, load) in enumerate(levels):
        begin = start + index * SETTLE
        points += [(begin, load), (begin + SETTLE - 2e-6, load)]
    plant_load = Waveform(points)
    writes = [
        (MAP.addr("PHASE_CFG"), phase_cfg()),
        (MAP.addr("PH_TIMING"), ph_timing()),
    ]
    plant, rig, recorder = await mismatched_rig(dut, plant_load, writes)
    results = []
    failures = []
    for index, (count, load) in enumerate(levels):
        end_time = start + (index + 1) * SETTLE - 2e-6
        await rig.run(end_time - rig.clock * 3e-9)
        status = await rig.read(MAP.addr("STATUS"))
        mask = MAP.get("STATUS", "MASK", status)
        active = [k for k in range(8) if mask >> k & 1]
        mean, rows = share_check(plant, recorder, active, load, rig.clock)
        results.append({"load_a": round(load, 1), "count": len(active), "expected_count": count,
                        "mean_a": round(mean, 2), "phases": rows})
        if len(active) != count:
            failures.append(f"at {load:.0f} A the count is {len(active)}, expected {count}")
        failures += [f"at {load:.0f} A on {len(active)} phases: phase {row['phase']} is {row['from_mean']} A "
                     f"from the average, allowed {row['allowed']} A" for row in rows
                     if abs(row["from_mean"]) > row["allowed"]]
        # the figures of every level so far, so a run cut short keeps them
        write_result(BENCH, "adds_and_drops", {"make_target": MAKE_TARGET, "levels": results,
                                               "peak_phase_a": [round(value, 1) for value in recorder.peak]})
    report = await rig.status_report()
    write_result(BENCH, "adds_and_drops", {"make_target": MAKE_TARGET, "levels": results,
                                           "peak_phase_a": [round(value, 1) for value in recorder.peak]})
    dut._log.info(f"shares through the counts: {results}")
    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert not failures, "\n".join(failures[:12])
