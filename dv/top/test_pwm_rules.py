import cocotb
from cocotb.triggers import Timer

from evr_env import Env, bring_up, fast_reader
from pins import CLOCK_PS, PulseMonitor
from plant import BuckPlant
from plant_rig import MAP, MIN_OFF_RESET, MIN_ON_RESET, Rig, write_result
from test_drop_share import walk_to_duty

BENCH = "pwm_rules"
MAKE_TARGET = f"make test BENCH={BENCH}"
FRAME = 16
PERIOD_FIELD = 0x1FF
RESET_PERIOD_WORD = MAP.reset("PWM_PERIOD")
OLD_PERIOD = RESET_PERIOD_WORD & PERIOD_FIELD
# slots 6 and 7 of eight sit at 312 and 364, at or above this period
SHORT_PERIOD = 300
WARN_CFG_ERR = 1 << MAP.lsb("WARN", "CFG_ERR")


def period_word(period):
    return (RESET_PERIOD_WORD & ~PERIOD_FIELD) | period


def min_word(on, off):
    return MAP.put("PWM_MIN", "MIN_OFF", off, MAP.put("PWM_MIN", "MIN_ON", on, 0))


def refused(period, on, off):
    """The configuration check of a commit: the minimum times the PWM would
    act on must fit in the period it would act on."""
    return max(on, 1) + max(off, 1) > max(period, 32)


def counter_cycles(monitor, since):
    """Clocks of the counter's zero, from the rises of phase 0, whose offset
    is 0 at every count."""
    return [pulse.rise for pulse in monitor.pulses[0] if pulse.rise >= since]


def rises_per_cycle(monitor, cycles, phases):
    """For every counter cycle between two zeros, the offsets in it at which
    each phase rose."""
    table = []
    for start, end in zip(cycles, cycles[1:]):
        row = {}
        for phase in phases:
            row[phase] = [pulse.rise - start for pulse in monitor.pulses[phase] if start <= pulse.rise < end]
        table.append((start, end - start, row))
    return table


# the commit is written at this count of the counter, so it lands after the
# period starts of slots 6 and 7 and the new offsets are presented after them
COMMIT_COUNT = 340


async def period_change(rig, period, settle):
    """A new period written into the shadow set and committed late in a
    counter cycle, so that every channel still holds its old offset when the
    counter takes the new period at the wrap."""
    await rig.write(MAP.addr("PWM_PERIOD"), period_word(period))
    monitor = rig.board.monitor
    seen = len(monitor.pulses[0])
    while len(monitor.pulses[0]) == seen:
        await Timer(3, unit="ns")
    zero = monitor.pulses[0][-1].rise
    await Timer((zero + COMMIT_COUNT - rig.clock) * 3, unit="ns")
    await rig.write(MAP.addr("COMMIT"), 1)
    committed = rig.clock
    while await rig.read(MAP.addr("COMMIT")):
        pass
    await rig.run(settle)
    return committed


@cocotb.test()
async def test_period_shrinks_past_held_offsets(dut):
    """Eight fixed phases on the plant, PWM_PERIOD committed from 416 to 300
    and back. Slots 6 and 7 hold offsets of 312 and 364 when the counter
    takes the shorter period, so they start at count 299 of the first short
    cycle. In every counter cycle each phase rises exactly once, every pulse
    keeps MIN_ON and MIN_OFF, and no stage is high while disabled."""
    plant = BuckPlant(vout=0.0, load=60.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.commit([(MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW"))])
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    await rig.run(20e-6)
    since = rig.clock
    shrink = await period_change(rig, SHORT_PERIOD, 30e-6)
    grow = await period_change(rig, OLD_PERIOD, 30e-6)
    report = await rig.status_report()

    monitor = rig.board.monitor
    phases = list(range(8))
    table = rises_per_cycle(monitor, counter_cycles(monitor, since), phases)
    lengths = [length for _, length, _ in table]
    wrong = [(start, length, row) for start, length, row in table if any(len(row[k]) != 1 for k in phases)]
    first_short = next((index for index, (start, length, _) in enumerate(table)
                        if length == SHORT_PERIOD and start > shrink), None)
    findings = rig.check_pulses(since)
    figures = {
        "make_target": MAKE_TARGET,
        "cycle_lengths": sorted(set(lengths)),
        "cycles": len(table),
        "first_short_cycle_rises": table[first_short][2] if first_short is not None else None,
        "cycles_without_one_rise_each": len(wrong),
        "rule_findings": len(findings),
    }
    write_result(BENCH, "period_shrink", figures)
    dut._log.info(f"period change: {figures}")

    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert set(lengths) == {OLD_PERIOD, SHORT_PERIOD}, f"counter cycles of {sorted(set(lengths))} clocks"
    assert first_short is not None, "the counter never took the short period"
    held = table[first_short][2]
    assert held[6] == [SHORT_PERIOD - 1] and held[7] == [SHORT_PERIOD - 1], \
        f"first short cycle: phases 6 and 7 rose at {held[6]} and {held[7]}, expected {SHORT_PERIOD - 1}"
    assert not wrong, f"cycles in which a phase did not rise exactly once: {wrong[:3]}"
    assert not findings, "\n".join(findings[:10])
    assert grow > shrink


class Pulses:
    """PWM pulses of every phase at the pins, from the scripted testbench."""

    def __init__(self, env):
        self.monitor = PulseMonitor(env.phases)
        self.fine = fast_reader(env.dut.fine_o)

    def __call__(self, env, clock):
        self.monitor.sample(clock, env.pwm or 0, env.pwm_en or 0, self.fine() or 0)


async def try_commit(env, period, on, off, vid):
    """Writes a period, minimum times and a VID, commits, and returns what
    the registers read once the commit is no longer pending."""
    m = env.map
    await env.write_ok(m.addr("WARN"), WARN_CFG_ERR)
    await env.write_ok(m.addr("PWM_PERIOD"), period_word(period))
    await env.write_ok(m.addr("PWM_MIN"), min_word(on, off))
    await env.write_ok(m.addr("VID"), vid)
    await env.write_ok(m.addr("COMMIT"), 1)
    for _ in range(100):
        if await env.read_ok(m.addr("COMMIT")) == 0:
            break
    else:
        raise AssertionError("COMMIT still pending")
    landed = env.clock
    await env.clocks(4)
    names = ("WARN", "PWM_PERIOD", "PWM_MIN", "VID")
    return landed, {name: await env.read_ok(m.addr(name)) for name in names}


@cocotb.test()
async def test_min_times_above_period_refused(dut):
    """A commit with MIN_ON + MIN_OFF above the period (each taken as the PWM
    acts on it) is refused: COMMIT.PENDING clears, WARN.CFG_ERR sets, and the
    shadow writes with it, a new VID included, are discarded. A set with the
    sum equal to the period lands, and its pulses keep the new minimum
    times."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    pulses = Pulses(env)
    env.hooks.append(pulses)
    m = env.map
    await env.start()
    await env.release_resets()
    await bring_up(env, [(m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG")))])
    await walk_to_duty(env)
    vid = MAP.reset("VID")
    cases = [
        (OLD_PERIOD, 200, 217),
        (OLD_PERIOD, 255, 255),
        (20, 20, 13),
        (64, 0, 64),
        (OLD_PERIOD, 200, 216),
        (20, 0, 31),
        (OLD_PERIOD, MIN_ON_RESET, MIN_OFF_RESET),
    ]
    results = []
    active = (OLD_PERIOD, MIN_ON_RESET, MIN_OFF_RESET, vid)
    for period, on, off in cases:
        new_vid = active[3] + 2
        since = env.clock
        landed, seen = await try_commit(env, period, on, off, new_vid)
        refuse = refused(period, on, off)
        results.append({"period": period, "min_on": on, "min_off": off, "refused": refuse,
                        "warn": seen["WARN"], "pwm_min": seen["PWM_MIN"], "vid": seen["VID"]})
        what = f"PWM_PERIOD {period}, MIN_ON {on}, MIN_OFF {off}"
        dut._log.info(f"{what}: model {'refuses' if refuse else 'accepts'}, read {seen}")
        if refuse:
            assert seen["WARN"] & WARN_CFG_ERR, f"{what}: WARN.CFG_ERR not set"
            assert seen["PWM_MIN"] == min_word(active[1], active[2]), f"{what}: PWM_MIN reads {seen['PWM_MIN']:#x}"
            assert seen["PWM_PERIOD"] & PERIOD_FIELD == active[0], f"{what}: PWM_PERIOD reads {seen['PWM_PERIOD']:#x}"
            assert seen["VID"] == active[3], f"{what}: VID reads {seen['VID']}, the discarded write was {new_vid}"
        else:
            assert not seen["WARN"] & WARN_CFG_ERR, f"{what}: WARN.CFG_ERR set on an accepted commit"
            assert seen["PWM_MIN"] == min_word(on, off) and seen["VID"] == new_vid, f"{what}: read {seen}"
            active = (period, on, off, new_vid)
        await env.clocks(max(active[0], 32) * 3)
        monitor = pulses.monitor
        low = max(active[2], 1) * CLOCK_PS
        high = max(active[1], 1) * CLOCK_PS
        settled = landed + 2 * max(active[0], 32)
        short = monitor.short_pulses(high, settled)
        gaps = monitor.short_gaps(low, settled)
        assert not short, f"{what}: pulses below MIN_ON {active[1]}: {short[:3]}"
        assert not gaps, f"{what}: low times below MIN_OFF {active[2]}: {gaps[:3]}"
        assert env.fault_n == 1, f"{what}: a fault latched"
        assert since < landed
    write_result(BENCH, "refused_commits", {"make_target": MAKE_TARGET, "cases": results})
    assert any(item["refused"] for item in results) and not all(item["refused"] for item in results)
    assert MIN_ON_RESET + MIN_OFF_RESET <= OLD_PERIOD
