from array import array

import cocotb

from pins import CLOCK_PS, make_reader
from plant import BuckPlant, Waveform
from plant_rig import (
    FRAME,
    MAP,
    MINIMAL,
    PERIOD_RESET,
    Rig,
    clocks_for,
    count_changes,
    ph_timing,
    phase_cfg,
    second_pulses,
    write_result,
)
from test_phases import BALANCE_GAIN, MOVE_LIMIT, RAMP_HIGH, RAMP_LOW, move_figures

BENCH = "phases_low_min" if MINIMAL else "phases_low"
MAKE_TARGET = f"make test BENCH={BENCH}"

# the low end of the phase-switch ramp at its own slope: adds 1 to 2 and 2 to
# 3, drops 3 to 2 and 2 to 1
LOW_TOP = 66.0
SLOPE = (RAMP_HIGH - RAMP_LOW) / 480e-6
SETTLE = 80e-6
PERIODS_AROUND = 3
TRACE_STEP = 104


class PhaseRecorder:
    """Per-clock inductor currents, and the manager's mask and offsets once
    per update."""

    def __init__(self, dut, plant):
        self.plant = plant
        self.first_clock = None
        self.currents = [array("d") for _ in range(plant.phases)]
        self.unknown = []
        self._mask = make_reader(dut.u_phmgr.phmgr_mask_o, self.unknown.append)
        self._offset = make_reader(dut.u_phmgr.phmgr_offset_o, self.unknown.append)
        self.sets = []

    def __call__(self, board):
        if self.first_clock is None:
            self.first_clock = board.clock
        for phase, current in enumerate(self.plant.current):
            self.currents[phase].append(current)
        if board.clock % FRAME == 0:
            mask = self._mask()
            offset = self._offset()
            if not self.sets or self.sets[-1][1:] != (mask, offset):
                self.sets.append((board.clock, mask, offset))

    def current_at(self, phase, clock):
        return self.currents[phase][clock - self.first_clock]

    def mean_current(self, phase, start, end):
        values = self.currents[phase][start - self.first_clock:end - self.first_clock]
        return sum(values) / len(values) if values else 0.0

    def set_before(self, clock):
        chosen = None
        for entry in self.sets:
            if entry[0] <= clock:
                chosen = entry
        return chosen


def offsets_of(word, mask, phases):
    return {phase: (word >> (9 * phase)) & 0x1FF for phase in range(phases) if mask >> phase & 1}


def move_detail(rig, phase_recorder, move):
    """Offsets, periods, on-times and currents of every phase around one move."""
    clock = move["clock"]
    phases = rig.plant.phases
    window = PERIODS_AROUND * PERIOD_RESET
    old = phase_recorder.set_before(clock - 2 * PERIOD_RESET)
    new = phase_recorder.set_before(clock + 2 * PERIOD_RESET)
    old_offsets = offsets_of(old[2], old[1], phases)
    new_offsets = offsets_of(new[2], new[1], phases)
    channels = []
    for phase in range(phases):
        pulses = [p for p in rig.board.monitor.pulses[phase] if clock - window <= p.rise <= clock + window]
        if not pulses and phase not in old_offsets and phase not in new_offsets:
            continue
        rises = [p.rise for p in pulses]
        channels.append({
            "phase": phase,
            "offset": [old_offsets.get(phase), new_offsets.get(phase)],
            "shift": (new_offsets[phase] - old_offsets[phase]) if phase in old_offsets and phase in new_offsets else None,
            "rises": [r - clock for r in rises],
            "periods": [b - a for a, b in zip(rises, rises[1:])],
            "on_ns": [round(p.on_ps / 1e3, 2) for p in pulses],
            "valley_a": [round(phase_recorder.current_at(phase, r), 2) for r in rises],
            "mean_a": [round(phase_recorder.mean_current(phase, a, b), 2) for a, b in zip(rises, rises[1:])],
        })
    vout = rig.recorder.vout_between(clock - window, clock + clocks_for(15e-6))
    low = min(range(len(vout)), key=lambda j: vout[j])
    high = max(range(len(vout)), key=lambda j: vout[j])
    baseline = sum(rig.recorder.vout_between(clock - clocks_for(5e-6), clock)) / clocks_for(5e-6)
    return {
        **move,
        "set_change": new[0] - clock,
        "low_mv": [round((vout[low] - baseline) * 1e3, 3), low - window],
        "high_mv": [round((vout[high] - baseline) * 1e3, 3), high - window],
        "trace_mv": [round((v - baseline) * 1e3, 2) for v in vout[::TRACE_STEP]],
        "channels": channels,
    }


@cocotb.test()
async def test_phase_switch_low_counts(dut):
    """The 1-2-3 adds and 3-2-1 drops of the phase-switch ramp, each within
    8 mV, with the offsets, periods, on-times and currents of every move kept
    for study. The drops of the first shed at 5 A are recorded as well."""
    plant = BuckPlant(vout=0.0, load=RAMP_LOW)
    rig = Rig(dut, plant, keep_vout=True)
    phase_recorder = PhaseRecorder(dut, plant)
    rig.board.observers.append(phase_recorder)
    await rig.bring_up()
    await rig.commit([
        (MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW")),
        (MAP.addr("PHASE_CFG"), phase_cfg()),
        (MAP.addr("PH_TIMING"), ph_timing()),
        (MAP.addr("BAL"), MAP.put("BAL", "GAIN", BALANCE_GAIN, MAP.reset("BAL"))),
    ])
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    shed_clock = rig.clock

    # shed to one phase at 5 A, then ramp
    for _ in range(100):
        if MAP.get("STATUS", "COUNT", await rig.read(MAP.addr("STATUS"))) == 1:
            break
        await rig.run(2e-6)
    await rig.run(SETTLE)

    start = rig.clock * 3e-9
    rise = (LOW_TOP - RAMP_LOW) / SLOPE
    plant.load_wave = Waveform([
        (0.0, RAMP_LOW), (start, RAMP_LOW), (start + rise, LOW_TOP),
        (start + rise + 10e-6, LOW_TOP), (start + 2 * rise + 10e-6, RAMP_LOW),
    ])
    ramp_clock = rig.clock
    await rig.run(2 * rise + 40e-6)
    report = await rig.status_report()

    changes = [c for c in count_changes(rig.recorder, ramp_clock, PERIOD_RESET) if c[0] >= ramp_clock]
    shed_changes = [c for c in count_changes(rig.recorder, shed_clock, PERIOD_RESET) if c[0] < ramp_clock]
    shed_moves = move_figures(rig, shed_changes)
    moves = move_figures(rig, changes)
    details = [move_detail(rig, phase_recorder, move) for move in moves]
    worst = max(moves, key=lambda move: move["move_mv"]) if moves else None
    findings = rig.check_pulses(ramp_clock) + second_pulses(rig.board.monitor, ramp_clock)
    figures = {
        "make_target": MAKE_TARGET,
        "limit_mv": MOVE_LIMIT * 1e3,
        "worst": worst,
        "moves": details,
        "shed_moves": shed_moves,
        "rule_findings": findings[:20],
        "clock_ps": CLOCK_PS,
    }
    write_result(BENCH, "low_counts", figures)
    for move in moves:
        dut._log.info(f"move {move}")

    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert not phase_recorder.unknown, "X on the phase manager outputs"
    steps = [(move["from"], move["to"]) for move in moves]
    assert steps == [(1, 2), (2, 3), (3, 2), (2, 1)], f"moves {steps}; {report}"
    assert worst["move_mv"] <= MOVE_LIMIT * 1e3, f"a phase change moved the output {worst}"
    assert not findings, "\n".join(findings[:10])
