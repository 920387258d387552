import random

import numpy as np
import pytest

import evr_model as m
from rpr_model import KI_SHIFT_MARKED, ShadowConfig, ShadowModel, UpdateInputs, shadow_pair
from windup_guard import NEGATIVE, NONE, POSITIVE, GuardFlags, WindupGuard

UP = GuardFlags(ramp_up=True)
DOWN = GuardFlags(ramp_down=True)
QUIET = GuardFlags()
HANDBACK = GuardFlags(handback=True)


def walk(guard, steps):
    """(e, running, flags) per update; returns the marks and (G, S) after each."""
    trace = []
    for e, running, flags in steps:
        marked = guard.step(e, running, flags)
        trace.append((marked, guard.guarded, guard.seen))
    return trace


# flags

def test_ramp_flags_at_their_boundaries():
    vid = 1500
    below = GuardFlags.sampled(True, (vid << 16) - 1, vid, False)
    level = GuardFlags.sampled(True, vid << 16, vid, False)
    above = GuardFlags.sampled(True, (vid << 16) + 1, vid, False)
    assert (below.ramp_up, below.ramp_down) == (True, False)
    assert (level.ramp_up, level.ramp_down) == (False, False)
    assert (above.ramp_up, above.ramp_down) == (False, True)


def test_ramp_flags_need_regulate():
    flags = GuardFlags.sampled(False, 0, 1500, True)
    assert (flags.ramp_up, flags.ramp_down, flags.handback) == (False, False, True)


# the two tables of the guard

def test_reset_state_marks_nothing():
    guard = WindupGuard()
    assert walk(guard, [(-5, True, QUIET), (5, True, QUIET), (0, True, QUIET)]) == [
        (False, NONE, False)] * 3


def test_upward_ramp_marks_every_update_and_guards_the_negative_sign():
    guard = WindupGuard()
    trace = walk(guard, [(7, True, UP), (0, True, UP), (-1, True, UP), (-3, True, UP), (0, True, UP),
                         (4, True, UP)])
    assert trace == [
        (True, NEGATIVE, False),
        (True, NEGATIVE, False),
        (True, NEGATIVE, True),
        (True, NEGATIVE, True),
        # the error left the guarded side: cleared, and the ramp row loads it
        # again on the next update
        (True, NONE, False),
        (True, NEGATIVE, False),
    ]


def test_downward_ramp_guards_the_positive_sign():
    guard = WindupGuard()
    trace = walk(guard, [(-7, True, DOWN), (1, True, DOWN), (-2, True, DOWN), (-2, True, DOWN)])
    assert trace == [
        (True, POSITIVE, False),
        (True, POSITIVE, True),
        (True, NONE, False),
        (True, POSITIVE, False),
    ]


def test_sign_stays_guarded_after_landing_until_seen_and_left():
    guard = WindupGuard()
    guard.step(9, True, UP)
    trace = walk(guard, [(5, True, QUIET), (0, True, QUIET), (-1, True, QUIET), (-6, True, QUIET),
                         (0, True, QUIET), (-4, True, QUIET)])
    assert trace == [
        (False, NEGATIVE, False),
        (False, NEGATIVE, False),
        (True, NEGATIVE, True),
        (True, NEGATIVE, True),
        (False, NONE, False),
        (False, NONE, False),
    ]


def test_leaving_to_the_other_side_also_clears():
    guard = WindupGuard()
    guard.step(2, True, UP)
    assert walk(guard, [(-2, True, QUIET), (3, True, QUIET), (-3, True, QUIET)]) == [
        (True, NEGATIVE, True), (False, NONE, False), (False, NONE, False)]


@pytest.mark.parametrize("e, guarded", [(-1, NEGATIVE), (1, POSITIVE), (-256, NEGATIVE), (255, POSITIVE)])
def test_handback_guards_the_sign_of_its_error(e, guarded):
    guard = WindupGuard()
    trace = walk(guard, [(e, True, HANDBACK), (e, True, QUIET), (0, True, QUIET), (e, True, QUIET)])
    assert trace == [
        (True, guarded, True),
        (True, guarded, True),
        (False, NONE, False),
        (False, NONE, False),
    ]


def test_handback_at_zero_error_guards_nothing():
    guard = WindupGuard()
    guard.guarded, guard.seen = NEGATIVE, False
    assert walk(guard, [(0, True, HANDBACK), (-5, True, QUIET)]) == [(False, NONE, False), (False, NONE, False)]


def test_handback_during_ramp_replaces_the_ramp_sign():
    guard = WindupGuard()
    ramp_handback = GuardFlags(ramp_up=True, handback=True)
    trace = walk(guard, [(3, True, UP), (6, True, ramp_handback), (2, True, UP), (-1, True, UP), (-1, True, UP)])
    assert trace == [
        (True, NEGATIVE, False),
        (True, POSITIVE, True),
        (True, POSITIVE, True),
        (True, NONE, False),
        (True, NEGATIVE, True),
    ]


def test_handback_at_zero_during_ramp_is_marked_by_the_ramp():
    guard = WindupGuard()
    assert walk(guard, [(0, True, GuardFlags(ramp_down=True, handback=True)), (0, True, DOWN)]) == [
        (True, NONE, False), (True, POSITIVE, False)]


def test_ramp_keeps_a_sign_already_guarded():
    guard = WindupGuard()
    guard.step(5, True, HANDBACK)
    assert walk(guard, [(4, True, UP), (-4, True, UP)]) == [(True, POSITIVE, True), (True, NONE, False)]


def test_stopped_loop_clears_and_outranks_every_flag():
    guard = WindupGuard()
    guard.step(-8, True, UP)
    both = GuardFlags(ramp_up=True, handback=True)
    assert walk(guard, [(-8, False, both), (-8, True, QUIET)]) == [(False, NONE, False), (False, NONE, False)]


def test_random_walk_against_a_plain_reading_of_the_tables():
    rng = random.Random(41)
    guard = WindupGuard()
    g, s = "none", 0
    for _ in range(5000):
        e = rng.choice((-256, -33, -32, -3, -1, 0, 0, 1, 4, 32, 33, 255))
        running = rng.random() > 0.05
        kind = rng.choice(("up", "down", "none", "none"))
        handback = rng.random() < 0.1
        flags = GuardFlags(ramp_up=kind == "up", ramp_down=kind == "down", handback=handback)
        if not running:
            g1, s1 = "none", 0
        elif handback:
            g1, s1 = ("negative" if e < 0 else "positive" if e > 0 else "none"), 1
        elif kind != "none" and g == "none":
            g1, s1 = ("negative" if kind == "up" else "positive"), 0
        else:
            g1, s1 = g, s
        match = (g1 == "negative" and e < 0) or (g1 == "positive" and e > 0)
        want_mark = match or (kind != "none" and running)
        if match:
            g, s = g1, 1
        elif s1 or abs(e) > 32:
            g, s = "none", 0
        else:
            g, s = g1, s1
        assert guard.step(e, running, flags) == want_mark
        assert guard.guarded == {"none": NONE, "negative": NEGATIVE, "positive": POSITIVE}[g]
        assert guard.seen == bool(s)


def test_far_error_on_the_other_side_ends_a_ramp_guard():
    down = GuardFlags(ramp_down=True)
    for far, cleared in ((-32, False), (-33, True)):
        guard = WindupGuard()
        assert guard.step(-2, True, down) and guard.guarded == POSITIVE
        assert not guard.step(far, True, GuardFlags())
        assert (guard.guarded, guard.seen) == ((NONE, False) if cleared else (POSITIVE, False))


# the cut step in the main compensator

def bank(**values):
    words = {name: m.MAP.reset(f"BANK7_{name}") for name in m.BANK_WORDS}
    words.update({"KP": 0, "KD": 0, "KAW": 0, "IMAX": 100000, "IMIN": (-100000) & 0x3FFFF})
    for name, value in values.items():
        words[name.upper()] = value & 0x3FFFF
    return m.Coefficients(words)


def integ_step(ki, e, marked, integ=0, coefficients=None):
    pid = m.Compensator()
    pid.integ = integ
    pid.update(e, coefficients or bank(ki=ki), m.FF_ONE, 0, 65535, True, 0, marked=marked)
    return pid.integ - integ


@pytest.mark.parametrize("ki, e", [(30000, 5), (3, -1), (-3, 1), (131071, 255), (-131072, -256), (-131072, 255),
                                   (1, 1), (7, -3), (0, 200)])
def test_marked_step_is_one_eighth_rounded_down(ki, e):
    # floor division stands in for the arithmetic shift
    assert integ_step(ki, e, marked=False) == ki * e * 4
    assert integ_step(ki, e, marked=True) == (ki * e) // 2


def test_marked_step_meets_the_integrator_clamps():
    coefficients = bank(ki=4000, imax=1000, imin=-1000)
    top = (1000 << 16) - 1000
    assert integ_step(4000, 1, True, top, coefficients) == 1000
    assert integ_step(4000, 2, True, top, coefficients) == 1000
    bottom = (-1000 << 16) + 1000
    assert integ_step(4000, -1, True, bottom, coefficients) == -1000
    assert integ_step(4000, -2, True, bottom, coefficients) == -1000


def port_settings(**values):
    settings = m.PidSettings(kp=1000, ki=20000, kd=0, alpha=0, kaw=0, imax=60000, imin=-60000, umax=65535,
                             umin=0, integ_start=3000, vin_nom=600, ff_en=0, dmin=0, dmax=65535)
    for name, value in values.items():
        setattr(settings, name, value)
    return settings


def started_unit(settings):
    unit = m.PidUnit()
    unit.update(0, 0, 600, settings)
    return unit


def test_unit_handback_takes_the_preset_and_a_cut_step():
    settings = port_settings()
    unit = started_unit(settings)
    preset = 5000 << 16
    result = unit.update(-9, 1, 600, settings, m.PidWriters(handback=preset))
    assert result.writer == "hand-back" and result.marked
    assert result.integ == preset + ((20000 * -9) // 2)
    follow = unit.update(-4, 1, 600, settings)
    assert follow.marked and follow.integ == result.integ + ((20000 * -4) // 2)
    cleared = unit.update(3, 1, 600, settings)
    assert not cleared.marked and cleared.integ == follow.integ + 20000 * 3 * 4


def test_unit_ramp_flags_mark_the_lag():
    settings = port_settings()
    unit = started_unit(settings)
    result = unit.update(11, 1, 600, settings, m.PidWriters(ramp_up=True))
    assert result.marked and result.integ == (3000 << 16) + (20000 * 11) // 2


def test_held_update_steps_the_guard_without_a_ki_term():
    settings = port_settings()
    unit = started_unit(settings)
    unit.update(6, 1, 600, settings, m.PidWriters(handback=0))
    held = unit.update(0, 1, 600, settings, m.PidWriters(hold=True))
    assert not held.marked and (unit.guard.guarded, unit.guard.seen) == (NONE, False)
    integ = held.integ
    after = unit.update(6, 1, 600, settings)
    assert not after.marked and after.integ == integ + 20000 * 6 * 4


def test_rollback_and_recompute_leave_the_guard():
    settings = port_settings()
    unit = started_unit(settings)
    unit.update(-5, 1, 600, settings, m.PidWriters(handback=0))
    unit.request_rollback(100 << 16, 0, -5)
    rolled = unit.update(-2, 1, 600, settings)
    assert rolled.writer == "rollback" and rolled.marked
    assert rolled.integ == (100 << 16) + (20000 * -2) // 2
    unit.update(-2, 1, 600, settings, next_bank=m.NextBank(kp=1000, imax=60000, imin=(-60000) & 0x3FFFF))
    recomputed = unit.update(-7, 1, 600, settings, m.PidWriters(recompute=True))
    assert recomputed.writer == "recompute" and recomputed.marked
    assert (unit.guard.guarded, unit.guard.seen) == (NEGATIVE, True)


def test_start_value_clears_the_guard():
    settings = port_settings()
    unit = started_unit(settings)
    unit.update(-5, 1, 600, settings, m.PidWriters(handback=0))
    start = unit.update(-5, 0, 600, settings, m.PidWriters(ramp_up=True))
    assert start.writer == "start" and not start.marked
    assert not unit.update(-5, 1, 600, settings).marked


def test_unmarked_updates_keep_the_full_step():
    settings = port_settings()
    unit = started_unit(settings)
    integ = unit.pid.integ
    for e in (4, -4, 0, 9):
        result = unit.update(e, 1, 600, settings)
        assert not result.marked and result.integ == integ + 20000 * e * 4
        integ = result.integ


# the shadow channels

def shadow_cfg(ki):
    main = m.PidSettings(kp=1000, ki=ki, kd=0, alpha=0, kaw=0, imax=60000, imin=-60000, umax=65535, umin=0,
                         integ_start=0, dmin=0, dmax=65535)
    return ShadowConfig.from_main(main, guard=64, width=3072, fine=16, reject=4, relock=1024, vin_nom=600)


def ceil_div(a, b):
    return -((-a) // b)


@pytest.mark.parametrize("e", [-256, -7, -1, 1, 7, 255])
def test_channel_step_takes_shift_nine_when_marked(e):
    ki = 20000
    cfg = shadow_cfg(ki)
    shadow = ShadowModel()
    shadow.update(0, cfg, UpdateInputs(running=False, vin=600))
    lower, upper = shadow_pair(ki)
    lo_word = lower if e >= 0 else upper
    up_word = upper if e >= 0 else lower
    vote = shadow.update(e, cfg, UpdateInputs(vin=600, ramp_up=True))
    assert shadow.marks == {"lo": True, "up": True}
    assert vote.lower.integ == (lo_word * e) // 512
    assert vote.upper.integ == ceil_div(up_word * e, 512)
    # the vote re-anchors the pair, so the bases are taken as they stand
    bases = {name: shadow.channels[name].integ for name in ("lo", "up")}
    vote = shadow.update(e, cfg, UpdateInputs(vin=600))
    marked = e < 0
    assert shadow.marks == {"lo": marked, "up": marked}
    divisor = 512 if marked else 64
    assert vote.lower.integ - bases["lo"] == (lo_word * e) // divisor
    assert vote.upper.integ - bases["up"] == ceil_div(up_word * e, divisor)


def test_cut_main_step_lies_between_the_channel_steps():
    # every KI word against every error code, with the channels' own pick and
    # rounding; the words above 511 x 256 have an upper word held at 511
    words = np.arange(-(1 << 17), 1 << 17, dtype=np.int64)
    pairs = np.array([shadow_pair(int(ki)) for ki in words], dtype=np.int64)
    pair = (pairs[:, 0], pairs[:, 1])
    held = words > 511 * 256
    assert held.sum() == 255 and (pair[1][held] == 511).all()
    for e in range(-256, 256):
        lo_step = ShadowModel.rnd("lo", ShadowModel.pick(pair, "lo", e) * e, KI_SHIFT_MARKED)
        up_step = ShadowModel.rnd("up", ShadowModel.pick(pair, "up", e) * e, KI_SHIFT_MARKED)
        main_step = (words * e) >> 1
        outside = (main_step < lo_step << 16) | (main_step > up_step << 16)
        assert not outside.any(), [(int(ki), e) for ki in words[outside][:5]]


def test_each_channel_keeps_its_own_guard():
    cfg = shadow_cfg(20000)
    shadow = ShadowModel()
    shadow.update(0, cfg, UpdateInputs(running=False, vin=600))
    shadow.guards["up"].guarded = POSITIVE
    vote = shadow.update(5, cfg, UpdateInputs(vin=600))
    assert shadow.marks == {"lo": False, "up": True}
    lower, upper = shadow_pair(20000)
    assert vote.lower.integ == (lower * 5) // 64
    assert vote.upper.integ == ceil_div(upper * 5, 512)


def test_lock_reanchor_copies_no_guard():
    shadow = ShadowModel()
    shadow.guards["lo"].guarded, shadow.guards["lo"].seen = NEGATIVE, True
    result = m.rpr_model.VoteResult(duty=0, lower=None, upper=None, bound_lo=0, bound_up=0, mid=0, inverted=True,
                                    wide=False, case="lock_reject", reanchor="up")
    shadow._reanchor(result, shadow_cfg(20000), UpdateInputs(), 0)
    assert (shadow.guards["up"].guarded, shadow.guards["up"].seen) == (NONE, False)
    assert (shadow.guards["lo"].guarded, shadow.guards["lo"].seen) == (NEGATIVE, True)


# the top-level model

def regulate_to(controller, vid, errors):
    controller.transfer(True, m.MAP.addr("VID"), vid)
    controller.transfer(True, m.MAP.addr("COMMIT"), 1)
    marks = []
    for e in errors:
        controller.update(e, m.RUN_REGULATE)
        marks.append((controller.marked, controller.ref.value))
    return marks


def test_controller_flags_come_from_the_reference_before_it_moves():
    c = m.Controller()
    c.vin_sample(600)
    vid = c.regs.applied.get("VID", "VID")
    while not c.ref.at_target(vid):
        c.update(0, m.RUN_REGULATE)
    # the update that lands the reference still saw it below VID
    c.update(0, m.RUN_REGULATE)
    assert not c.marked and (c.guard.guarded, c.guard.seen) == (NEGATIVE, False)

    c = m.Controller()
    c.vin_sample(600)
    last = None
    while not c.ref.at_target(vid):
        before = c.ref.value
        c.update(0, m.RUN_REGULATE)
        last = before
    assert last < vid << 16 and c.marked and c.guard_flags.ramp_up


def test_controller_ramp_down_marks_and_channels_agree():
    c = m.Controller(shadow=True)
    c.vin_sample(600)
    vid = c.regs.applied.get("VID", "VID")
    while not c.ref.at_target(vid):
        c.update(0, m.RUN_REGULATE)
    rng = random.Random(47)
    errors = [rng.randint(-12, 12) for _ in range(400)]
    marks = regulate_to(c, vid - 300, errors)
    # every update of the ramp is marked, whatever the error
    during = [mark for mark, ref in marks[1:] if ref > (vid - 300) << 16]
    assert during and all(during)


def test_controller_channels_mark_with_the_main_and_bound_it():
    c = m.Controller(shadow=True)
    c.vin_sample(600)
    rng = random.Random(53)
    vid = c.regs.applied.get("VID", "VID")
    cases = set()
    for _ in range(2500):
        # a lag during the ramp, then errors of both signs
        e = rng.randint(1, 20) if not c.ref.at_target(vid) else rng.randint(-20, 20)
        c.update(e, m.RUN_REGULATE)
        assert c.shadow.marks == {"lo": c.marked, "up": c.marked}
        assert c.vote.case in ("inside", "close"), c.vote.case
        cases.add((c.marked, c.guard_flags.ramp))
    assert cases == {(True, True), (True, False), (False, False)}
