import random

import cocotb

import evr_model
from evr_env import bring_up, commit
from test_random import quiet_writes, regulating_constant
from top_checks import MAP, PhaseCheck

FRAME = 16


def engine(levels=(20, 24, 40, 24), exits=(8, 8), times=(100, 80), blank=64, gain=5, lag=16):
    apply_level, apply_slope, release_level, release_slope = levels
    apply_word = MAP.put("TRE_APPLY", "LEVEL", apply_level, MAP.put("TRE_APPLY", "SLOPE", apply_slope, 0))
    apply_word = MAP.put("TRE_APPLY", "LAG", lag, apply_word)
    release_word = MAP.put("TRE_RELEASE", "LEVEL", release_level, MAP.put("TRE_RELEASE", "SLOPE", release_slope, 0))
    exit_word = MAP.put("TRE_EXIT", "APPLY", exits[0], MAP.put("TRE_EXIT", "RELEASE", exits[1], 0))
    time_word = MAP.put("TRE_TIME", "APPLY", times[0], MAP.put("TRE_TIME", "RELEASE", times[1], 0))
    cfg_word = MAP.put("TRE_CFG", "EN", 1, MAP.put("TRE_CFG", "BLANK", blank, MAP.put("TRE_CFG", "GAIN", gain, 0)))
    return [(MAP.addr("TRE_APPLY"), apply_word), (MAP.addr("TRE_RELEASE"), release_word),
            (MAP.addr("TRE_EXIT"), exit_word), (MAP.addr("TRE_TIME"), time_word), (MAP.addr("TRE_CFG"), cfg_word)]


def check_engine(env, dut):
    check = PhaseCheck(env)
    check.run()
    check.assert_clean()
    starts = sum(1 for clock, level in env.transient if level == 1)
    dut._log.info(f"{len(check.results)} updates checked, {starts} overrides, writers {check.writers}")
    return check, starts


async def play(env, script, gap=12):
    """The error codes of the script, one per update, then a quiet gap."""
    env.err_script.extend(script)
    env.err_script.extend([0] * gap)
    await env.clocks(FRAME * (len(script) + gap))


@cocotb.test()
async def test_detection_thresholds(dut):
    """Each condition at its threshold and one past it, a level against the
    slope of the other direction, and the slope conditions alone, with short
    overrides and blanking; tre_active and every command against the model."""
    env = await regulating_constant(dut)
    await commit(env, engine(times=(12, 12), blank=2, exits=(4, 4)))
    await env.clocks(FRAME * 4)
    cases = (
        [20, 20, 20], [21, 0, 0],               # apply level
        [0, 0, 24], [0, 0, 25, 0, 0],           # apply slope over two updates
        [-40, -40], [-41, 0, 0],                # release level
        [0, 0, -24], [0, 0, -25, 0, 0],         # release slope
        [30, 30, -45, 0, 0],                    # release level against the apply slope of the samples before
        [-30, -30, 19, 0, 0],                   # apply slope alone, below the level
    )
    for script in cases:
        await play(env, script)
    _, starts = check_engine(env, dut)
    assert starts >= 5, f"only {starts} overrides started"


@cocotb.test()
async def test_timeout_exit_blanking_and_rearm(dut):
    """An error that stays out ends the override at its time, one back inside
    the exit level ends it at once, blanking holds off the next event, and a
    level that started an override starts no other until the error has been
    inside its exit level, while a slope still does."""
    env = await regulating_constant(dut)
    await commit(env, engine(times=(40, 30), blank=6, exits=(8, 8)))
    await env.clocks(FRAME * 4)
    await play(env, [60] * 12)                     # timeout by level, held out
    await play(env, [60, 60, 4, 4])                # exit inside the apply exit level
    await play(env, [-70] * 10 + [-5] * 3)         # release, timeout, then inside
    await play(env, [50, 0, 50, 0, 50], gap=2)     # blanking after each event
    await play(env, [45] * 20 + [30, 30, 70] + [0] * 4)  # re-arm only inside the exit level
    _, starts = check_engine(env, dut)
    assert starts >= 4, f"only {starts} overrides started"


@cocotb.test()
async def test_ramp_allowance_and_abort(dut):
    """A fast upward DVID ramp raises the apply level by LAG until the error
    is back inside the apply exit level, and an override ends at the next
    clock when the enable is cleared, with the hand-back after it."""
    env = await regulating_constant(dut)
    m = env.map
    await commit(env, engine(times=(400, 400), blank=4, lag=20))
    await env.clocks(FRAME * 4)
    await commit(env, [(m.addr("DVID_SLEW"), (1 << 18) - 1), (m.addr("VID"), 1700)])
    env.err_script.extend([30] * 30 + [34] * 10 + [45] * 3 + [6] * 10)
    await env.clocks(FRAME * 60)
    await play(env, [35, 35, 35])                  # after the ramp, at the plain level
    env.err_script.extend([80] * 6)
    await env.clocks(FRAME * 3)
    await env.write_ok(m.addr("CTRL"), 0)
    await env.clocks(FRAME * 8)
    check, starts = check_engine(env, dut)
    assert starts >= 2, f"only {starts} overrides started"
    assert check.handback_edges, "no hand-back after the aborted override"
    assert env.run_state != evr_model.RUN_REGULATE


@cocotb.test()
async def test_random_engine(dut):
    """Random error traces with steps, slopes and returns, random levels,
    times, blanking and gains, and changes of the total current during the
    overrides, so the hand-back preset varies; every update against the
    model."""
    env = await regulating_constant(dut)
    rng = random.Random(107)
    for _ in range(8):
        levels = (rng.randrange(10, 60), rng.randrange(8, 40), rng.randrange(10, 60), rng.randrange(8, 40))
        await commit(env, engine(levels=levels, exits=(rng.randrange(2, 12), rng.randrange(2, 12)),
                                 times=(rng.randrange(10, 200), rng.randrange(10, 200)),
                                 blank=rng.randrange(0, 20), gain=rng.randrange(0, 16)))
        script = []
        error = 0
        for _ in range(80):
            roll = rng.random()
            if roll < 0.08:
                error = rng.choice((-120, -60, 70, 140))
            elif roll < 0.3:
                error = error // 2
            else:
                error = max(-256, min(255, error + rng.randrange(-6, 7)))
            script.append(error)
        env.err_script.extend(script)
        for _ in range(8):
            env.iph_codes = [rng.randrange(20, 200)] * env.phases
            await env.clocks(FRAME * 10)
    _, starts = check_engine(env, dut)
    assert starts >= 8, f"only {starts} overrides started"


@cocotb.test()
async def test_core_reset_during_override(dut):
    """A core reset during an all-on override and during the wait for its
    hand-back clears the engine: the override flag and the all-on output
    fall, and after the rail is brought up again a load step starts an
    override at once, against the model from the new start."""
    env = await regulating_constant(dut)
    for wait in (2, 40):
        await commit(env, engine(times=(30, 30), blank=4))
        await env.clocks(FRAME * 3)
        env.err_script.clear()
        env.err_script.extend([90] * 8)
        await env.until(lambda: env.read_net("tre_active") == 1, FRAME * 4, "an override")
        await env.clocks(wait)
        await env.core_reset()
        assert env.read_net("tre_active") == 0 and env.read_net("tre_allon") == 0, "override kept through reset"
        env.err_script.clear()
        since = env.clock
        await bring_up_again(env)
        start = env.clock
        env.err_script.extend([90] * 4 + [0] * 20)
        await env.clocks(FRAME * 10)
        rises = [clock for clock, level in env.transient if level == 1 and clock > start]
        assert rises and rises[0] - start <= FRAME * 7, f"no override within 7 updates of the step: {rises[:2]}"
        # the model starts from reset at the release
        check = PhaseCheck(env, since_edge=since)
        check.run()
        check.assert_clean()


async def bring_up_again(env):
    await bring_up(env, quiet_writes(env) + engine(times=(30, 30), blank=4))


TIME_MAX = 4095
GAIN_MAX = 255


def override_lengths(env, since):
    """Clocks of every override that started after the given clock."""
    lengths = []
    rise = None
    for clock, level in env.transient:
        if clock <= since:
            continue
        if level == 1:
            rise = clock
        elif rise is not None:
            lengths.append(clock - rise)
            rise = None
    return lengths


@cocotb.test()
async def test_handback_preset_extremes(dut):
    """The hand-back preset at the ends of its terms: all-on and all-off
    overrides held to the longest time of 4095 clocks, so the sample count
    reaches 256, with the total current moved by 2160 codes up and down at
    their start and GAIN at 255 and at 0, and short overrides at GAIN 255.
    Every preset is taken by the integrator against the model, inside IMIN
    and IMAX."""
    env = await regulating_constant(dut)
    since = env.clock
    low = [20] * env.phases
    high = [290] * env.phases
    cases = (
        # gain, error held, currents at the start and after the first update
        (GAIN_MAX, 60, low, high),
        (GAIN_MAX, -70, high, low),
        (0, 60, low, high),
    )
    for gain, level, before, during in cases:
        await commit(env, engine(times=(TIME_MAX, TIME_MAX), blank=4, gain=gain))
        env.iph_codes = list(before)
        await env.clocks(FRAME * 6)
        env.err_script.extend([level] * 2)
        await env.clocks(FRAME * 2)
        env.iph_codes = list(during)
        await play(env, [level] * (TIME_MAX // FRAME + 4), gap=20)
    await commit(env, engine(times=(TIME_MAX, TIME_MAX), blank=4, gain=GAIN_MAX))
    for script in ([60, 4, 4], [60, 60, 4, 4], [0, 0, 25, 0, 0]):
        env.iph_codes = list(low)
        env.err_script.extend(script[:1])
        await env.clocks(FRAME)
        env.iph_codes = list(high)
        await play(env, script[1:])
    check, starts = check_engine(env, dut)
    lengths = override_lengths(env, since)
    integrators = [(edge, integ) for (edge, _, _, integ), _ in check.results]
    steps = []
    for index, (edge, integ) in enumerate(integrators[1:], 1):
        if edge in check.handback_edges and edge > since:
            steps.append((integ - integrators[index - 1][1]) >> 16)
    dut._log.info(f"override lengths {lengths}, integrator steps at the hand-backs {steps}")
    assert sum(1 for length in lengths if length == TIME_MAX) == 3, f"override lengths {lengths}"
    assert len(steps) >= 6, f"hand-backs {check.handback_edges}"
    # the long overrides move I by about GAIN / 256 times the 2160-code swing
    rising = [step for step in steps if step > 1500]
    falling = [step for step in steps if step < -1500]
    assert rising and falling, f"integrator steps {steps} at the hand-backs"
