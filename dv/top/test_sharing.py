import cocotb

from plant import BuckPlant, Waveform, load_step, mismatched
from plant_rig import (
    MAP,
    MINIMAL,
    PERIOD_RESET,
    SETPOINT,
    Rig,
    clocks_for,
    count_changes,
    ph_timing,
    phase_cfg,
    write_result,
)
from test_phases import BALANCE_GAIN, RAMP_HIGH, RAMP_LOW

BENCH = "sharing_min" if MINIMAL else "sharing"
MAKE_TARGET = f"make test BENCH={BENCH}"

ITOT_LSB = 0.125
CURRENT_LSB = 0.125
# the share of a phase is its inductor current averaged over this window
WINDOW = 15e-6
# the balance filters pass about 7% of the ripple, and a trim step moves a
# phase by the switch-node step over its DCR
RIPPLE_ALLOWANCE = 0.5
# the integral trim's zero lies near 0.6 kHz with the reset gains, so the
# shares are judged well after its time constant of about 270 us
SETTLE = 500e-6
# from here on every window must hold the shares
HOLD_FROM = 300e-6


def bal_fields():
    word = MAP.reset("BAL")
    limit = min(MAP.get("BAL", "LIMIT", word), 61)
    return limit


class ShareRecorder:
    """Per-clock sums of every inductor current, and the largest current of
    every phase."""

    def __init__(self, plant):
        self.plant = plant
        self.sums = []
        self.first_clock = None
        self.running = [0.0] * plant.phases
        self.peak = [0.0] * plant.phases
        self.peak_clock = [None] * plant.phases

    def __call__(self, board):
        if self.first_clock is None:
            self.first_clock = board.clock
        for phase, current in enumerate(self.plant.current):
            self.running[phase] += current
            if current > self.peak[phase]:
                self.peak[phase] = current
                self.peak_clock[phase] = board.clock
        self.sums.append(tuple(self.running))

    def average(self, phase, start, end):
        first = self.sums[start - self.first_clock - 1][phase]
        last = self.sums[end - self.first_clock - 1][phase]
        return (last - first) / (end - start)


def trim_reach(plant, active, load):
    """Trims, in 1/1024 of the command, that bring every active phase to the
    average: phase k needs the switch-node voltage Vout + I DCR_k less its
    offset, and with trims that sum to zero the command gives their mean."""
    share = load / len(active)
    needed = {k: SETPOINT + share * plant.dcr[k] - plant.switch_offset[k] for k in active}
    mean = sum(needed.values()) / len(needed)
    return {k: 1024.0 * (value - mean) / mean for k, value in needed.items()}


def share_check(plant, recorder, active, load, end):
    """Each active phase's average current against the average of the active
    phases, with the allowance of a trim step and the ripple, and with the
    part beyond the trim's reach where a phase needs more than L."""
    limit = bal_fields()
    start = end - clocks_for(WINDOW)
    averages = {k: recorder.average(k, start, end) for k in active}
    mean = sum(averages.values()) / len(averages)
    reach = trim_reach(plant, active, load)
    rows = []
    for k in active:
        step = SETPOINT / 1024.0 / plant.dcr[k]
        beyond = max(abs(reach[k]) - limit, 0.0) * step
        allowed = step / 2 + RIPPLE_ALLOWANCE + beyond
        rows.append({"phase": k, "amps": round(averages[k], 2), "from_mean": round(averages[k] - mean, 2),
                     "allowed": round(allowed, 2), "trim_needed": round(reach[k], 1)})
    return mean, rows


def plateaus():
    """Load levels that move the count one phase at a time from 1 to 8 and
    back, each in the middle of its count's add and drop levels."""
    adds = [None] + [MAP.get(f"PH_THRESH{n}", "ADD", MAP.reset(f"PH_THRESH{n}")) * ITOT_LSB for n in range(1, 8)]
    drops = [None] + [MAP.get(f"PH_THRESH{n}", "DROP", MAP.reset(f"PH_THRESH{n}")) * ITOT_LSB for n in range(1, 9)]
    rising = [0.5 * (adds[1] + drops[1])] + [0.5 * (adds[n - 1] + adds[n]) for n in range(2, 8)]
    rising.append(adds[7] + 25.0)
    falling = [0.5 * (drops[n] + drops[n + 1]) for n in range(7, 0, -1)]
    return [(n + 1, load) for n, load in enumerate(rising)] + [(n, load) for n, load in zip(range(7, 0, -1), falling)]


async def mismatched_rig(dut, load, writes):
    plant = BuckPlant(vout=0.0, load=load, **mismatched())
    rig = Rig(dut, plant)
    recorder = ShareRecorder(plant)
    rig.board.observers.append(recorder)
    await rig.bring_up()
    await rig.commit([(MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW"))] + list(writes))
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    return plant, rig, recorder


@cocotb.test()
async def test_shares_after_load_step(dut):
    """Eight fixed phases on the mismatched board: at 60 A, and in every
    window from 300 us to 500 us after a step to 240 A at 1 A/ns, every phase
    carries the average within a trim step and the ripple allowance. The
    spread is reported every 100 us after the step."""
    plant, rig, recorder = await mismatched_rig(dut, 60.0, [])
    await rig.run(SETTLE)
    before_mean, before = share_check(plant, recorder, range(8), 60.0, rig.clock)
    step_time = (rig.clock + 100) * 3e-9
    plant.load_wave = load_step(step_time, 60.0, 240.0, 1.0)
    spread = []
    late = []
    for index in range(round(SETTLE / 100e-6)):
        await rig.run(100e-6)
        _, rows = share_check(plant, recorder, range(8), 240.0, rig.clock)
        spread.append(max(abs(row["from_mean"]) for row in rows))
        if (index + 1) * 100e-6 >= HOLD_FROM:
            late.append((index + 1, rows))
    after = rows
    report = await rig.status_report()
    figures = {"make_target": MAKE_TARGET, "settle_us": SETTLE * 1e6, "at_60a": before, "at_240a": after,
               "largest_from_mean_every_100us": spread,
               "peak_phase_a": [round(value, 1) for value in recorder.peak]}
    write_result(BENCH, "after_step", figures)
    dut._log.info(f"shares after a step: {figures}")
    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    judged = [("60 A", before)] + [(f"240 A, {hundreds}00 us after the step", rows) for hundreds, rows in late]
    for what, rows in judged:
        apart = [row for row in rows if abs(row["from_mean"]) > row["allowed"]]
        assert not apart, f"at {what} phases away from the average: {apart}"


@cocotb.test()
async def test_ramp_phase_peaks(dut):
    """The 5 to 300 A ramp of the phase-switch target and back, with phase
    management on the mismatched board: no phase current reaches the
    cycle-by-cycle level OCP_PHASE.CBC, which lies below the phase OCP
    level, and no phase is removed."""
    ramp_time = 480e-6
    start = 200e-6
    plant_load = Waveform([
        (0.0, RAMP_LOW), (start, RAMP_LOW), (start + ramp_time, RAMP_HIGH),
        (start + ramp_time + 20e-6, RAMP_HIGH), (start + 2 * ramp_time + 20e-6, RAMP_LOW),
    ])
    writes = [
        (MAP.addr("PHASE_CFG"), phase_cfg()),
        (MAP.addr("PH_TIMING"), ph_timing()),
        (MAP.addr("BAL"), MAP.put("BAL", "GAIN", BALANCE_GAIN, MAP.reset("BAL"))),
    ]
    plant, rig, recorder = await mismatched_rig(dut, plant_load, writes)
    shed = rig.clock
    await rig.run(start + 2 * ramp_time + 40e-6 - rig.clock * 3e-9)
    report = await rig.status_report()
    phase_fault = await rig.read(MAP.addr("PHASE_FAULT"))
    word = MAP.reset("OCP_PHASE")
    cbc = MAP.get("OCP_PHASE", "CBC", word) * CURRENT_LSB
    limit = MAP.get("OCP_PHASE", "LIMIT", word) * CURRENT_LSB
    changes = count_changes(rig.recorder, shed, PERIOD_RESET)
    peaks = [round(value, 2) for value in recorder.peak]
    figures = {"make_target": MAKE_TARGET, "peak_phase_a": peaks, "cbc_a": cbc, "phase_ocp_a": limit,
               "count_changes": len(changes)}
    write_result(BENCH, "ramp_peaks", figures)
    dut._log.info(f"ramp peaks: {figures}")
    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert phase_fault == 0, f"PHASE_FAULT {phase_fault:#x}; {report}"
    assert max(peaks) < cbc, f"phase {peaks.index(max(peaks))} reached {max(peaks)} A against the {cbc} A level"
