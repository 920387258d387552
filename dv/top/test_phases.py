import os

import cocotb

from pins import CLOCK_PS
from plant import BuckPlant, Waveform
from plant_rig import (
    DWELL_UPDATES,
    MAP,
    MIN_OFF_RESET,
    MIN_ON_RESET,
    MINIMAL,
    PERIOD_RESET,
    SETPOINT,
    Rig,
    ph_timing,
    phase_cfg,
    clocks_for,
    count_changes,
    second_pulses,
    write_result,
)

BENCH = "phases_min" if MINIMAL else "phases"
MAKE_TARGET = f"make test BENCH={BENCH}"

# targets from the requirements
MOVE_LIMIT = 8e-3
RAMP_LOW = 5.0
RAMP_HIGH = 300.0

# the dwell is shortened from 100 us to 20 us so that both ramps fit the
# bench time, and the balance gain is raised from 8 to 6 so that the current
# of an added phase is shared out within that dwell as it is within the
# default one. Otherwise one phase reaches the phase OCP limit near 210 A.
BALANCE_GAIN = 6
ROTATE_UPDATES = 200
BEFORE_MOVE = 5e-6
AFTER_MOVE = 15e-6

# the slow ramp runs with the reset dwell and balance gains; of 26 ramp
# starts one update apart, this one gave the largest 2 to 1 drop
SLOW_RAMP_TIME = 1.2e-3
SLOW_RAMP_DELAY = 176e-6
RAMP_START_OFFSET = 384

# a lower top (EVR_RAMP_HIGH in amps) keeps the slope and runs only the low
# counts, as a quicker look at their moves; the target run uses 300 A
RAMP_TOP = float(os.environ.get("EVR_RAMP_HIGH", RAMP_HIGH))
ITOT_LSB = 0.125
CBC_AMPS = MAP.get("OCP_PHASE", "CBC", MAP.reset("OCP_PHASE")) * 0.125


def counts_passed(top):
    """Phase count that a ramp to top amps reaches with the reset add levels."""
    count = 1
    for n in range(1, 8):
        add_level = MAP.get(f"PH_THRESH{n}", "ADD", MAP.reset(f"PH_THRESH{n}")) * ITOT_LSB
        if add_level < top:
            count = n + 1
    return count


def watch_peaks(rig):
    """Highest current of each phase, kept up to date every clock."""
    plant = rig.plant
    peaks = [0.0] * plant.phases

    def watch(board):
        for phase, current in enumerate(plant.current):
            if current > peaks[phase]:
                peaks[phase] = current
    rig.board.observers.append(watch)
    return peaks


def move_figures(rig, changes):
    """Output move at each add or drop: the largest distance from the mean of
    the 5 us before it, within 15 us after it or until the next change, with
    the lowest and highest points and their clocks after the change."""
    recorder = rig.recorder
    moves = []
    for index, (clock, before, after) in enumerate(changes):
        window = recorder.vout_between(clock - clocks_for(BEFORE_MOVE), clock)
        if not window:
            continue
        baseline = sum(window) / len(window)
        end = clock + clocks_for(AFTER_MOVE)
        if index + 1 < len(changes):
            end = min(end, changes[index + 1][0])
        following = recorder.vout_between(clock, end)
        worst = max(abs(v - baseline) for v in following)
        low = min(range(len(following)), key=lambda j: following[j])
        high = max(range(len(following)), key=lambda j: following[j])
        moves.append({"clock": clock, "from": before, "to": after, "move_mv": round(worst * 1e3, 3),
                      "load_a": round(rig.plant.load_wave.value(clock * 3e-9), 1),
                      "low_mv_at": [round((following[low] - baseline) * 1e3, 3), low],
                      "high_mv_at": [round((following[high] - baseline) * 1e3, 3), high]})
    return moves


@cocotb.test()
async def test_phase_switch_ramp(dut):
    """5 to 300 A and back with phase management on: every add and drop moves
    the output by no more than 8 mV."""
    ramp_time = 480e-6 * (RAMP_TOP - RAMP_LOW) / (RAMP_HIGH - RAMP_LOW)
    start = 200e-6
    top_count = counts_passed(RAMP_TOP)
    plant = BuckPlant(vout=0.0, load=Waveform([
        (0.0, RAMP_LOW), (start, RAMP_LOW), (start + ramp_time, RAMP_TOP),
        (start + ramp_time + 20e-6, RAMP_TOP), (start + 2 * ramp_time + 20e-6, RAMP_LOW),
    ]))
    rig = Rig(dut, plant, keep_vout=True)
    peaks = watch_peaks(rig)
    await rig.bring_up()
    await rig.commit([
        (MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW")),
        (MAP.addr("PHASE_CFG"), phase_cfg()),
        (MAP.addr("PH_TIMING"), ph_timing()),
        (MAP.addr("BAL"), MAP.put("BAL", "GAIN", BALANCE_GAIN, MAP.reset("BAL"))),
    ])
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    shed_clock = rig.clock
    status = await rig.read(MAP.addr("STATUS"))
    await rig.run(start + 2 * ramp_time + 60e-6 - rig.clock * 3e-9)
    end_status = await rig.read(MAP.addr("STATUS"))
    violations = await rig.read(MAP.addr("VIOLATIONS"))
    rejections = await rig.read(MAP.addr("REJECTIONS"))
    report = await rig.status_report()

    ramp_clock = clocks_for(start)
    changes = count_changes(rig.recorder, shed_clock, PERIOD_RESET)
    ramp_changes = [change for change in changes if change[0] >= ramp_clock]
    moves = move_figures(rig, ramp_changes)
    adds = [move for move in moves if move["to"] > move["from"]]
    drops = [move for move in moves if move["to"] < move["from"]]
    worst = max(moves, key=lambda move: move["move_mv"]) if moves else None
    findings = rig.check_pulses(shed_clock) + second_pulses(rig.board.monitor, shed_clock)
    figures = {
        "make_target": MAKE_TARGET,
        "limit_mv": MOVE_LIMIT * 1e3,
        "ramp_top_a": RAMP_TOP,
        "moves": len(moves),
        "adds": len(adds),
        "drops": len(drops),
        "worst": worst,
        "every_move": moves,
        "count_at_regulate": MAP.get("STATUS", "COUNT", status),
        "count_at_end": MAP.get("STATUS", "COUNT", end_status),
        "dwell_updates": DWELL_UPDATES,
        "balance_gain": BALANCE_GAIN,
        "rule_findings": len(findings),
        "violations": violations,
        "rejections": rejections,
        "peak_phase_a": [round(value, 2) for value in peaks],
        "cbc_a": CBC_AMPS,
        "target_met": bool(moves) and worst["move_mv"] <= MOVE_LIMIT * 1e3,
    }
    write_result(BENCH, "phase_switch" if RAMP_TOP == RAMP_HIGH else "phase_switch_low", figures)
    dut._log.info(f"phase switch: {len(moves)} moves ({len(adds)} adds, {len(drops)} drops), worst {worst}")
    dut._log.info(f"every move: {moves}")

    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert len(adds) >= top_count - 1 and len(drops) >= top_count - 1, f"not every count passed: {changes}; {report}"
    assert MAP.get("STATUS", "COUNT", end_status) == 1, f"count at 5 A: {report}"
    # a phase at the cycle-by-cycle level is already being limited, a few
    # amperes below its phase OCP level
    missed = []
    if worst["move_mv"] > MOVE_LIMIT * 1e3:
        missed.append(f"a phase change moved the output {worst}")
    if max(peaks) >= CBC_AMPS:
        missed.append(f"a phase current reached the {CBC_AMPS} A cycle-by-cycle level: {peaks}")
    assert not missed, "; ".join(missed)
    assert not findings, "\n".join(findings[:10])
    # every bank switch of a fault-free run keeps the main command inside the shadow's bounds
    assert violations == 0 and rejections == 0, f"{violations} violations, {rejections} rejections; {report}"


@cocotb.test()
async def test_phase_switch_slow_ramp(dut):
    """5 to 300 A over 1.2 ms and back with the reset dwell and balance gains:
    every add and drop moves the output by no more than 8 mV."""
    plant = BuckPlant(vout=0.0, load=RAMP_LOW)
    rig = Rig(dut, plant, keep_vout=True)
    peaks = watch_peaks(rig)
    await rig.bring_up()
    await rig.commit([
        (MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW")),
        (MAP.addr("PHASE_CFG"), phase_cfg()),
    ])
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    pg = rig.clock
    status = await rig.read(MAP.addr("STATUS"))

    # the ramp start depends on power good, so the load is scripted only now
    ramp_clock = pg + clocks_for(SLOW_RAMP_DELAY) + RAMP_START_OFFSET
    start = ramp_clock * 3e-9
    top_end = start + SLOW_RAMP_TIME + 20e-6
    end = top_end + SLOW_RAMP_TIME
    plant.load_wave = Waveform([
        (0.0, RAMP_LOW), (start, RAMP_LOW), (start + SLOW_RAMP_TIME, RAMP_HIGH),
        (top_end, RAMP_HIGH), (end, RAMP_LOW),
    ])
    await rig.run(end + 60e-6 - rig.clock * 3e-9)
    end_status = await rig.read(MAP.addr("STATUS"))
    report = await rig.status_report()

    changes = count_changes(rig.recorder, pg, PERIOD_RESET)
    ramp_changes = [change for change in changes if change[0] >= ramp_clock]
    moves = move_figures(rig, ramp_changes)
    adds = [move for move in moves if move["to"] > move["from"]]
    drops = [move for move in moves if move["to"] < move["from"]]
    rising = [move for move in moves if move["clock"] < clocks_for(top_end)]
    falling = [move for move in moves if move["clock"] >= clocks_for(top_end)]
    worst = max(moves, key=lambda move: move["move_mv"]) if moves else None
    worst_rising = max(rising, key=lambda move: move["move_mv"]) if rising else None
    worst_falling = max(falling, key=lambda move: move["move_mv"]) if falling else None
    over = [(move["from"], move["to"], move["load_a"], move["move_mv"])
            for move in moves if move["move_mv"] > MOVE_LIMIT * 1e3]
    findings = rig.check_pulses(pg) + second_pulses(rig.board.monitor, pg)
    figures = {
        "make_target": MAKE_TARGET,
        "limit_mv": MOVE_LIMIT * 1e3,
        "ramp_time_us": SLOW_RAMP_TIME * 1e6,
        "ramp_start_clock": ramp_clock,
        "ramp_start_offset": RAMP_START_OFFSET,
        "pg_clock": pg,
        "moves": len(moves),
        "adds": len(adds),
        "drops": len(drops),
        "worst": worst,
        "worst_rising": worst_rising,
        "worst_falling": worst_falling,
        "every_move": moves,
        "count_at_regulate": MAP.get("STATUS", "COUNT", status),
        "count_at_end": MAP.get("STATUS", "COUNT", end_status),
        "rule_findings": len(findings),
        "peak_phase_a": [round(value, 2) for value in peaks],
        "cbc_a": CBC_AMPS,
        "target_met": bool(moves) and not over,
    }
    write_result(BENCH, "phase_switch_slow", figures)
    dut._log.info(f"slow phase switch: {len(moves)} moves ({len(adds)} adds, {len(drops)} drops), worst {worst}")
    dut._log.info(f"every move: {moves}")

    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    # the reset dwell has shed only part of the soft-start set when the ramp
    # starts, so the rising ramp adds from its lowest count and the falling
    # ramp drops through every count
    falling_drops = {(move["from"], move["to"]) for move in falling if move["to"] < move["from"]}
    every_drop = {(count + 1, count) for count in range(1, plant.phases)}
    assert any(move["to"] == plant.phases for move in rising) and falling_drops >= every_drop, \
        f"not every count passed: {changes}; {report}"
    assert MAP.get("STATUS", "COUNT", end_status) == 1, f"count at 5 A: {report}"
    assert not over, f"moves above {MOVE_LIMIT * 1e3} mV (from, to, load A, mV): {over}"
    assert not findings, "\n".join(findings[:10])


@cocotb.test()
async def test_rotation_long_run(dut):
    """Rotation at 40 A over a long run: every installed phase takes a share,
    no second pulse in a period, no pulse below MIN_ON, no PWM high on a
    disabled stage."""
    plant = BuckPlant(vout=0.0, load=40.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.commit([
        (MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW")),
        (MAP.addr("PHASE_CFG"), phase_cfg(rotate=1)),
        (MAP.addr("PH_TIMING"), ph_timing(dwell=100, rotate=ROTATE_UPDATES)),
    ])
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    since = rig.clock + clocks_for(40e-6)
    await rig.run(300e-6)
    report = await rig.status_report()
    status = await rig.read(MAP.addr("STATUS"))

    monitor = rig.board.monitor
    shares = [sum(1 for pulse in monitor.pulses[phase] if pulse.rise >= since) for phase in range(plant.phases)]
    total = sum(shares)
    changes = count_changes(rig.recorder, since, PERIOD_RESET)
    masks = sorted({mask for clock, mask in rig.recorder.enable_changes if clock >= since and mask})
    findings = rig.check_pulses(since) + second_pulses(monitor, since)
    deviation = max(abs(plant.vout - SETPOINT), 0.0)
    figures = {
        "make_target": MAKE_TARGET,
        "pulses_per_phase": shares,
        "count": MAP.get("STATUS", "COUNT", status),
        "enable_masks_seen": len(masks),
        "count_changes": len(changes),
        "rule_findings": len(findings),
        "min_on_ps": MIN_ON_RESET * CLOCK_PS,
        "min_off_ps": MIN_OFF_RESET * CLOCK_PS,
        "vout_end_deviation_mv": round(deviation * 1e3, 3),
    }
    write_result(BENCH, "rotation", figures)
    dut._log.info(f"rotation: {figures}")

    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert MAP.get("STATUS", "COUNT", status) == 2, f"count at 40 A: {report}"
    # a fair share is one eighth; every phase must have at least half of it
    assert all(share >= total // 16 for share in shares), f"a phase took too small a share: {shares}"
    assert not changes, f"the count changed during rotation: {changes[:5]}"
    assert not findings, "\n".join(findings[:10])
