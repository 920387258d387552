import json
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from plant import BuckPlant, load_step
from plant_rig import (
    FRAME,
    MAP,
    MINIMAL,
    PERIOD_RESET,
    RESULTS_ROOT,
    SETPOINT,
    Rig,
    clocks_for,
    microseconds,
    phase_cfg,
    write_result,
)

BENCH = "step_sweep_min" if MINIMAL else "step_sweep"
MAKE_TARGET = f"make test BENCH={BENCH}"

LOAD_STEP_LIMIT = 45e-3
SETTLE_TIME = 30e-6
SETTLE_BAND = 0.01
STEP_SLEW = 1.0
AFTER_SETTLE_TIME = 10e-6
PHASES = 8

# the output must stay within 1 mV of the setpoint for 10 us before a step
SETTLED_BAND = 1e-3
SETTLED_WINDOW = 10e-6

# the step waits at least 40 us after power good, so the levels at the step
# times of the banks and targets benches (20 and 40 us) are on record
MIN_WAIT = 40e-6
WAIT_LIMIT = 400e-6
CHECK_STEP = 1e-6

# Instants in clocks after a rise of phase 0, which is the start of the counter
# cycle. A spacing of one slot and one clock places instant k at k clocks
# after the start of slot k mod 8, so every clock of the slot is sampled once.
# Each step runs in eight parts of six or seven instants, which the bench runs
# side by side, and the rest part joins their figures once they have run.
SLOT_CLOCKS = PERIOD_RESET // PHASES
INSTANTS = tuple((SLOT_CLOCKS + 1) * k % PERIOD_RESET for k in range(SLOT_CLOCKS))
PARTS = 8


def part_instants(part):
    count = len(INSTANTS)
    return INSTANTS[part * count // PARTS:(part + 1) * count // PARTS]


def eight_fixed_phases():
    return [
        (MAP.addr("SS_SLEW"), PHASES * MAP.reset("SS_SLEW")),
        (MAP.addr("PHASE_CFG"), phase_cfg(installed=(1 << PHASES) - 1, manage=0)),
    ]


# the 240 A step has eight fixed phases, as in the banks bench, and the 150 A
# step the reset configuration, as in the targets bench
STEPS = (
    ("240a", 240.0, eight_fixed_phases),
    ("150a", 150.0, list),
)

VALID_PINS = ("adc_err_valid_i", "adc_vout_valid_i", "adc_vin_valid_i", "adc_iph_valid_i", "adc_temp_valid_i")


async def fresh_rig(dut, previous):
    """A new plant at 0 V behind a core and bus reset. After the first run the
    clock and the bus master are kept, because both run for the whole test."""
    rig = Rig(dut, BuckPlant(vout=0.0), keep_vout=True)
    if previous is None:
        await rig.bring_up()
        return rig

    previous.board.stop()
    rig.apb = previous.apb
    for name in VALID_PINS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    dut.presetn.value = 0
    await RisingEdge(dut.clk)
    rig.board.start()
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    dut.presetn.value = 1
    await ClockCycles(dut.clk, 10)
    return rig


def worst_deviation(recorder, start, end):
    values = recorder.vout_between(start, end)
    return max((abs(value - SETPOINT) for value in values), default=None)


def mean_level(recorder, start, end):
    values = recorder.vout_between(start, end)
    return round((sum(values) / len(values) - SETPOINT) * 1e3, 3)


def most_common_residue(clocks, modulus):
    residues = Counter(clock % modulus for clock in clocks)
    return residues.most_common(1)[0][0] if residues else None


async def step_at(rig, instant, high, writes):
    """Soft start, wait until settled, then a 0 to high step at the instant."""
    if writes:
        await rig.commit(writes)
    pgood = await rig.soft_start(limit_seconds=400e-6)
    assert pgood, f"pgood_o never rose; {await rig.status_report()}"
    recorder = rig.recorder
    pgood_clock = next(clock for clock, level in recorder.pgood_edges if level)

    # settling
    window = clocks_for(SETTLED_WINDOW)
    await rig.run(MIN_WAIT)
    waited = MIN_WAIT
    while waited < WAIT_LIMIT:
        if worst_deviation(recorder, rig.clock - window, rig.clock) <= SETTLED_BAND:
            break
        await rig.run(CHECK_STEP)
        waited += CHECK_STEP

    # counter cycle and frame from the pins
    since = rig.clock - clocks_for(20e-6)
    rises = [pulse.rise for pulse in rig.board.monitor.pulses[0] if pulse.rise >= since]
    cycle_origin = most_common_residue(rises, PERIOD_RESET)
    frame_origin = most_common_residue([clock for clock, _ in rig.board.dac_samples if clock >= since], FRAME)
    assert cycle_origin is not None, "phase 0 gave no pulse in the 20 us before the step"
    earliest = rig.clock + 50
    step_clock = earliest + (cycle_origin + instant - earliest) % PERIOD_RESET

    rig.plant.load_wave = load_step(step_clock * rig.plant.dt, 0.0, high, STEP_SLEW)
    recorder.watch_step(step_clock, step_clock + clocks_for(SETTLE_TIME))
    await rig.run((step_clock - rig.clock) * rig.plant.dt + SETTLE_TIME + AFTER_SETTLE_TIME)

    before = worst_deviation(recorder, step_clock - window, step_clock)
    outside = [
        clock for clock in range(pgood_clock, step_clock)
        if abs(recorder.vout_at(clock) - SETPOINT) > SETTLED_BAND
    ]
    period = PERIOD_RESET
    at_20us = pgood_clock + clocks_for(20e-6)
    at_40us = pgood_clock + clocks_for(40e-6)
    status = await rig.read(MAP.addr("STATUS"))
    figures = {
        "instant_clocks": instant,
        "slot": instant // SLOT_CLOCKS,
        "clocks_after_slot_start": instant % SLOT_CLOCKS,
        "frame_clock": (step_clock - frame_origin) % FRAME,
        "step_after_pgood_us": microseconds(step_clock - pgood_clock),
        "within_1mv_after_pgood_us": microseconds(outside[-1] + 1 - pgood_clock) if outside else 0.0,
        "deviation_before_step_mv": round(before * 1e3, 3),
        "level_before_step_mv": mean_level(recorder, step_clock - window, step_clock),
        "deviation_pgood_20us_mv": round(worst_deviation(recorder, at_20us - period, at_20us) * 1e3, 3),
        "level_pgood_20us_mv": mean_level(recorder, at_20us - period, at_20us),
        "deviation_pgood_40us_mv": round(worst_deviation(recorder, at_40us - period, at_40us) * 1e3, 3),
        "level_pgood_40us_mv": mean_level(recorder, at_40us - period, at_40us),
        "peak_deviation_mv": round(recorder.window_peak * 1e3, 3),
        "peak_after_us": microseconds(recorder.window_peak_clock - step_clock),
        "deviation_after_30us_mv": round(recorder.settle_peak * 1e3, 3),
        "count_after_step": MAP.get("STATUS", "COUNT", status),
        "fault_low_clocks": len(recorder.fault_low),
        "interface_findings": len(rig.check_pulses(pgood_clock)),
    }
    figures["target_met"] = (
        recorder.window_peak <= LOAD_STEP_LIMIT and recorder.settle_peak <= SETTLE_BAND * SETPOINT
    )
    return figures


def summary(high, instants, runs):
    worst = max(runs, key=lambda run: run["peak_deviation_mv"])
    best = min(runs, key=lambda run: run["peak_deviation_mv"])
    worst_settle = max(runs, key=lambda run: run["deviation_after_30us_mv"])
    return {
        "make_target": MAKE_TARGET,
        "load_step_a": high,
        "slew_a_per_ns": STEP_SLEW,
        "phases": PHASES,
        "period_clocks": PERIOD_RESET,
        "frame_clocks": FRAME,
        "instants_clocks": list(instants),
        "instants_measured": len(runs),
        "settled_band_mv": SETTLED_BAND * 1e3,
        "settled_window_us": SETTLED_WINDOW * 1e6,
        "limit_mv": LOAD_STEP_LIMIT * 1e3,
        "settle_band_mv": SETTLE_BAND * SETPOINT * 1e3,
        "worst_peak_mv": worst["peak_deviation_mv"],
        "worst_peak_instant_clocks": worst["instant_clocks"],
        "best_peak_mv": best["peak_deviation_mv"],
        "best_peak_instant_clocks": best["instant_clocks"],
        "worst_deviation_after_30us_mv": worst_settle["deviation_after_30us_mv"],
        "worst_deviation_after_30us_instant_clocks": worst_settle["instant_clocks"],
        "target_met": all(run["target_met"] for run in runs),
        "runs": runs,
    }


async def sweep(dut, high, writes, name, part):
    instants = part_instants(part)
    part_name = f"{name}_part{part}"
    (RESULTS_ROOT / BENCH / f"{part_name}.json").unlink(missing_ok=True)
    runs = []
    rig = None
    for instant in instants:
        rig = await fresh_rig(dut, rig)
        figures = await step_at(rig, instant, high, writes)
        runs.append(figures)
        write_result(BENCH, part_name, summary(high, instants, runs))
        dut._log.info(f"{high:.0f} A at {instant} clocks: {figures}")

    result = summary(high, instants, runs)
    dut._log.info(
        f"{high:.0f} A over {len(runs)} instants: peak {result['best_peak_mv']} to {result['worst_peak_mv']} mV, "
        f"up to {result['worst_deviation_after_30us_mv']} mV after 30 us"
    )
    unsettled = [run["instant_clocks"] for run in runs if run["deviation_before_step_mv"] > SETTLED_BAND * 1e3]
    faulted = [run["instant_clocks"] for run in runs if run["fault_low_clocks"]]
    findings = [run["instant_clocks"] for run in runs if run["interface_findings"]]
    counts = [run["instant_clocks"] for run in runs if run["count_after_step"] != PHASES]
    assert not unsettled, f"output not within 1 mV before the steps at {unsettled}"
    assert not faulted, f"fault_n_o low after the steps at {faulted}"
    assert not findings, f"interface or pulse findings in the runs at {findings}"
    assert not counts, f"phase count changed in the runs at {counts}"
    missed = [(run["instant_clocks"], run["peak_deviation_mv"], run["deviation_after_30us_mv"])
              for run in runs if not run["target_met"]]
    assert not missed, f"{high:.0f} A: limits missed at (instant, peak mV, 30 us mV) {missed}"


def sweep_part(label, high, writes, part):
    async def run(dut):
        await sweep(dut, high, writes(), f"step_{label}", part)

    run.__doc__ = f"0 to {high:.0f} A at 1 A/ns at the instants {list(part_instants(part))} of the counter cycle."
    return cocotb.test(name=f"test_sweep_{label}_part{part}")(run)


def add_sweep_tests():
    for label, high, writes in STEPS:
        for part in range(PARTS):
            test = sweep_part(label, high, writes, part)
            globals()[test.name] = test


add_sweep_tests()


@cocotb.test()
async def test_sweep_join(dut):
    """The figures of every part of both steps, joined over all instants."""
    folder = RESULTS_ROOT / BENCH
    problems = []
    for label, high, _ in STEPS:
        name = f"step_{label}"
        (folder / f"{name}.json").unlink(missing_ok=True)
        runs, complete = [], True
        for part in range(PARTS):
            path = folder / f"{name}_part{part}.json"
            expected = list(part_instants(part))
            try:
                figures = json.loads(path.read_text())
            except (OSError, ValueError) as error:
                problems.append(f"{path.name}: {error}")
                complete = False
                continue
            measured = [run["instant_clocks"] for run in figures["runs"]]
            if figures["instants_clocks"] != expected or measured != expected:
                problems.append(f"{path.name}: measured instants {measured}, expected {expected}")
                complete = False
            runs += figures["runs"]
        if not complete:
            continue

        result = summary(high, INSTANTS, runs)
        result["parts"] = PARTS
        write_result(BENCH, name, result)
        dut._log.info(
            f"{high:.0f} A over {len(runs)} instants: peak {result['best_peak_mv']} mV at "
            f"{result['best_peak_instant_clocks']} to {result['worst_peak_mv']} mV at "
            f"{result['worst_peak_instant_clocks']} clocks, up to {result['worst_deviation_after_30us_mv']} mV "
            f"after 30 us, limits {'met' if result['target_met'] else 'missed'}"
        )
    assert not problems, f"parts missing or incomplete: {problems}"
