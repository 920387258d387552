import copy
import random

import numpy as np
import pytest

import evr_model as m
from rpr_model import KI_SHIFT_MARKED, ShadowConfig, ShadowModel, UpdateInputs, shadow_pair
from windup_guard import FIELDS, WAIT_LIMIT, GuardFlags, WindupGuard, majority

UP = GuardFlags(regulate=True, ramp_up=True)
DOWN = GuardFlags(regulate=True, ramp_down=True)
QUIET = GuardFlags(regulate=True)
HANDBACK = GuardFlags(regulate=True, handback=True)
STOPPED = GuardFlags()


def walk(guard, steps):
    """(e, flags) per update; returns the mark of each."""
    return [guard.step(e, flags) for e, flags in steps]


def ramp_state(guard):
    return (guard.ramp_active, guard.ramp_neg, guard.ramp_seen, guard.ramp_wait)


def back_state(guard):
    return (guard.back_active, guard.back_neg)


# flags

def test_ramp_flags_at_their_boundaries():
    vid = 1500
    below = GuardFlags.sampled(True, (vid << 16) - 1, vid, 6291, False)
    level = GuardFlags.sampled(True, vid << 16, vid, 6291, False)
    above = GuardFlags.sampled(True, (vid << 16) + 1, vid, 6291, False)
    assert (below.ramp_up, below.ramp_down) == (True, False)
    assert (level.ramp_up, level.ramp_down) == (False, False)
    assert (above.ramp_up, above.ramp_down) == (False, True)


def test_ramp_flags_need_regulate():
    flags = GuardFlags.sampled(False, 0, 1500, 6291, True)
    assert (flags.regulate, flags.ramp_up, flags.ramp_down, flags.handback) == (False, False, False, True)


def test_slew_of_zero_sets_no_ramp_flag():
    # a reference held away from VID by a slew of 0 does not move, so it is no ramp
    for ref_value in (1400 << 16, 1600 << 16):
        flags = GuardFlags.sampled(True, ref_value, 1500, 0, False)
        assert flags.regulate and not flags.ramp


# the state word

def test_word_fields_and_reset():
    guard = WindupGuard()
    assert guard.word == 0
    for name, (bit, width) in FIELDS.items():
        guard.word = ((1 << width) - 1) << bit
        assert getattr(guard, name) == (True if width == 1 else (1 << width) - 1)
        assert guard.word == ((1 << width) - 1) << bit
    guard.reset()
    assert guard.word == 0


def test_majority_of_three_words():
    assert majority(0b1100, 0b1010, 0b0110) == 0b1110
    assert majority(0xABC, 0xABC, 0x543) == 0xABC
    assert majority(0xFFF, 0x000, 0x0F0) == 0x0F0


# ramp guard

def test_upward_ramp_marks_every_update_and_guards_the_negative_sign():
    guard = WindupGuard()
    assert walk(guard, [(7, UP), (0, UP), (-1, UP), (-3, UP)]) == [True] * 4
    assert ramp_state(guard) == (True, True, False, 0)
    # after the landing the negative sign stays guarded until seen and left,
    # for two updates in a row or by two codes
    assert walk(guard, [(5, QUIET), (0, QUIET), (-1, QUIET), (-6, QUIET), (0, QUIET), (-4, QUIET)]) == [
        False, False, True, True, False, True]
    assert ramp_state(guard) == (True, True, True, 0)
    assert walk(guard, [(1, QUIET), (0, QUIET), (-4, QUIET)]) == [False, False, False]
    assert ramp_state(guard) == (False, False, False, 0)


def test_downward_ramp_guards_the_positive_sign():
    guard = WindupGuard()
    assert walk(guard, [(-7, DOWN), (1, DOWN)]) == [True, True]
    assert ramp_state(guard) == (True, False, False, 0)
    assert walk(guard, [(2, QUIET), (-2, QUIET), (2, QUIET)]) == [True, False, False]


def test_leaving_to_the_other_side_also_clears():
    guard = WindupGuard()
    guard.step(2, UP)
    assert walk(guard, [(-2, QUIET), (3, QUIET), (-3, QUIET)]) == [True, False, False]


def test_far_error_on_the_other_side_ends_a_ramp_guard():
    for far, cleared in ((-32, False), (-33, True)):
        guard = WindupGuard()
        assert guard.step(-2, DOWN) and ramp_state(guard) == (True, False, False, 0)
        assert not guard.step(far, QUIET)
        assert guard.ramp_active != cleared
        assert guard.step(3, QUIET) != cleared


def test_ramp_guard_without_a_swing_ends_on_the_128th_update():
    # the failing case of DR-67: errors 3 and 2 during an upward ramp, then 1
    # and zeros, then a load release long after the ramp
    guard = WindupGuard()
    walk(guard, [(3, UP), (2, UP)])
    after = [1] + [0] * (WAIT_LIMIT - 2)
    assert not any(walk(guard, [(e, QUIET) for e in after]))
    assert ramp_state(guard) == (True, True, False, WAIT_LIMIT - 1)
    # the 127th update after the ramp is still guarded
    probe = copy.deepcopy(guard)
    assert probe.step(-6, QUIET)
    assert not guard.step(0, QUIET) and guard.ramp_wait == WAIT_LIMIT
    # the 128th ends the guard, and the release takes the full step
    assert not guard.step(0, QUIET) and ramp_state(guard) == (False, False, False, 0)
    assert walk(guard, [(-6, QUIET), (-4, QUIET), (-2, QUIET)]) == [False] * 3


def test_error_of_the_guarded_sign_restarts_the_wait():
    guard = WindupGuard()
    guard.step(4, UP)
    walk(guard, [(0, QUIET)] * 100)
    assert guard.step(-1, QUIET) and (guard.ramp_seen, guard.ramp_wait) == (True, 0)
    # seen, so the second update in a row off the guarded side clears it
    assert not guard.step(0, QUIET) and (guard.ramp_active, guard.ramp_wait) == (True, 1)
    assert not guard.step(1, QUIET) and not guard.ramp_active


def test_one_code_of_dither_at_the_crossing_keeps_a_seen_guard():
    # the failing case of DR-79: after an upward ramp the errors 3, 1, 0, -1,
    # 0, -2, -5, -9 and -12; the single 0 after -1 does not end the guard
    guard = WindupGuard()
    guard.step(4, UP)
    marks = walk(guard, [(e, QUIET) for e in (3, 1, 0, -1, 0, -2, -5, -9, -12)])
    assert marks == [False, False, False, True, False, True, True, True, True]
    # one code over the other side is dither too, two codes cross
    for off, kept in ((1, True), (2, False)):
        guard = WindupGuard()
        walk(guard, [(4, UP), (-3, QUIET)])
        assert not guard.step(off, QUIET) and guard.ramp_active == kept
        assert guard.step(-3, QUIET) == kept


def test_reversed_ramp_guards_its_own_direction():
    # the failing case of DR-70: errors 3 and 2 (up), -2 and -3 (down), -1
    # (the landing update still has ref above VID), then the undershoot
    guard = WindupGuard()
    assert walk(guard, [(3, UP), (2, UP), (-2, DOWN), (-3, DOWN), (-1, DOWN)]) == [True] * 5
    assert ramp_state(guard) == (True, False, False, 0)
    assert walk(guard, [(2, QUIET), (3, QUIET), (-2, QUIET), (2, QUIET)]) == [True, True, False, False]


# hand-back guard

@pytest.mark.parametrize("e, negative", [(-1, True), (1, False), (-256, True), (255, False)])
def test_handback_guards_the_sign_of_its_error(e, negative):
    guard = WindupGuard()
    assert walk(guard, [(e, HANDBACK), (e, QUIET), (0, QUIET), (e, QUIET)]) == [True, True, False, False]
    assert back_state(guard) == (False, False)
    guard.step(e, HANDBACK)
    assert back_state(guard) == (True, negative)


def test_handback_at_zero_error_guards_nothing():
    # the errors that follow an override that ended at 0 take the full step
    guard = WindupGuard()
    assert walk(guard, [(0, HANDBACK), (-2, QUIET), (-3, QUIET), (-1, QUIET)]) == [False] * 4
    assert guard.word == 0


def test_handback_at_zero_error_keeps_a_pending_ramp_guard():
    # the failing case of DR-68: an upward ramp lands, and an override ends
    # at e = 0 before the output has swung past the reference
    guard = WindupGuard()
    walk(guard, [(3, UP), (2, UP), (1, QUIET)])
    assert not guard.step(0, HANDBACK)
    assert ramp_state(guard) == (True, True, False, 2) and back_state(guard) == (False, False)
    assert walk(guard, [(-2, QUIET), (-3, QUIET), (-1, QUIET), (1, QUIET)]) == [True, True, True, False]


def test_handback_during_a_ramp_leaves_the_ramp_sign():
    # the failing case of DR-69: errors 2 (ramp), 5 (hand-back during the
    # ramp), 3 and 1 (ramp), then the overshoot after the landing
    guard = WindupGuard()
    ramp_handback = GuardFlags(regulate=True, ramp_up=True, handback=True)
    assert walk(guard, [(2, UP), (5, ramp_handback), (3, UP), (1, UP)]) == [True] * 4
    assert ramp_state(guard) == (True, True, False, 0) and back_state(guard) == (True, False)
    assert walk(guard, [(-3, QUIET), (-2, QUIET)]) == [True, True]
    assert back_state(guard) == (False, False)


def test_both_guards_mark_on_their_own_signs():
    guard = WindupGuard()
    walk(guard, [(-4, DOWN), (-5, HANDBACK)])
    assert ramp_state(guard) == (True, False, False, 1) and back_state(guard) == (True, True)
    assert walk(guard, [(-2, QUIET), (3, QUIET), (-2, QUIET)]) == [True, True, False]


# outside REGULATE

def test_outside_regulate_nothing_is_marked_and_both_guards_clear():
    for flags in (STOPPED, GuardFlags(ramp_up=True, handback=True)):
        guard = WindupGuard()
        walk(guard, [(-3, UP), (5, HANDBACK)])
        assert guard.ramp_active and guard.back_active
        assert walk(guard, [(5, flags), (-8, flags)]) == [False, False]
        assert guard.word == 0


def test_soft_stop_does_not_keep_a_guard_left_by_regulate():
    # the failing case of DR-71: an upward ramp that landed without an
    # overshoot, then soft stop with errors -2, -3 and -3
    guard = WindupGuard()
    walk(guard, [(3, UP), (2, UP), (1, QUIET), (0, QUIET)])
    assert guard.ramp_active
    assert walk(guard, [(-2, STOPPED), (-3, STOPPED), (-3, STOPPED)]) == [False] * 3


def test_every_word_has_a_meaning():
    # every code of the state word, each flag set and each error class: the
    # step writes 0 into every field that is not read, so the next word is
    # one that a fault-free run can hold
    flag_sets = [GuardFlags(regulate, up, down, handback)
                 for regulate in (False, True) for up, down in ((False, False), (True, False), (False, True))
                 for handback in (False, True)]
    for word in range(1 << 12):
        for flags in flag_sets:
            for e in (-33, -1, 0, 1, 33):
                guard = WindupGuard()
                guard.word = word
                guard.step(e, flags)
                if not guard.ramp_active:
                    assert (guard.ramp_neg, guard.ramp_seen, guard.ramp_wait) == (False, False, 0), (word, flags, e)
                if guard.ramp_seen:
                    assert guard.ramp_wait in (0, 1), (word, flags, e)
                if not guard.back_active:
                    assert not guard.back_neg, (word, flags, e)


def test_unread_fields_change_no_mark():
    # two words that differ only in fields the rules do not read give the
    # same mark and the same next word
    rng = random.Random(59)
    for _ in range(3000):
        word = rng.getrandbits(12)
        guard = WindupGuard()
        guard.word = word
        clean = WindupGuard()
        clean.word = word
        if not clean.ramp_active:
            clean.ramp_neg, clean.ramp_seen, clean.ramp_wait = False, False, 0
        elif clean.ramp_seen:
            clean.ramp_wait = min(clean.ramp_wait, 1)
        if not clean.back_active:
            clean.back_neg = False
        e = rng.randint(-40, 40)
        flags = GuardFlags(True, *rng.choice(((False, False), (True, False), (False, True))), rng.random() < 0.2)
        assert guard.step(e, flags) == clean.step(e, flags)
        assert guard.word == clean.word


def plain_step(word, e, regulate, up, down, handback):
    """The two tables and the mark rule of the specification on a bare
    12-bit word, for comparison with the model."""
    active, neg, seen, wait = word >> 11 & 1, word >> 10 & 1, word >> 9 & 1, word >> 2 & 127
    back, back_neg = word >> 1 & 1, word & 1
    ramp_match = active and ((neg and e < 0) or (not neg and e > 0))
    crossed = active and ((neg and e >= 2) or (not neg and e <= -2))
    back_match = back and ((back_neg and e < 0) or (not back_neg and e > 0))
    mark = regulate and (up or down or ramp_match or back_match or (handback and e != 0))
    if not regulate:
        ramp = 0
    elif up or down:
        ramp = 1 << 11 | (1 << 10 if up else 0)
    elif ramp_match:
        ramp = 1 << 11 | neg << 10 | 1 << 9
    elif not active or abs(e) > 32:
        ramp = 0
    elif seen and (crossed or wait != 0):
        ramp = 0
    elif seen:
        ramp = 1 << 11 | neg << 10 | 1 << 9 | 1 << 2
    elif wait == 127:
        ramp = 0
    else:
        ramp = 1 << 11 | neg << 10 | (wait + 1) << 2
    if not regulate:
        hand = 0
    elif handback:
        hand = (2 | (1 if e < 0 else 0)) if e != 0 else 0
    elif back_match:
        hand = 2 | back_neg
    else:
        hand = 0
    return bool(mark), ramp | hand


def test_random_walk_against_a_plain_reading_of_the_tables():
    rng = random.Random(41)
    guard = WindupGuard()
    word = 0
    for step in range(20000):
        if step % 500 == 0:
            # start from any word, as after an upset
            word = rng.getrandbits(12)
            guard.word = word
        e = rng.choice((-256, -33, -32, -3, -1, 0, 0, 0, 1, 4, 32, 33, 255))
        regulate = rng.random() > 0.05
        kind = rng.choice(("up", "down", "none", "none", "none", "none"))
        handback = rng.random() < 0.1
        want_mark, word = plain_step(word, e, regulate, kind == "up", kind == "down", handback)
        flags = GuardFlags(regulate, kind == "up", kind == "down", handback)
        assert guard.step(e, flags) == want_mark
        assert guard.word == word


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
def test_marked_step_without_a_carry_is_one_eighth_rounded_down(ki, e):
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


def test_carry_keeps_a_long_marked_run_on_the_exact_sum():
    # the failing case of DR-66 at its length: 262144 marked updates with an
    # odd Ki x e lost 2 duty LSB to the shift against the unrounded Ki / 8
    # sum. With the carry the integrator stays within 2^-17 duty LSB of it.
    coefficients = bank(ki=6683)
    pid = m.Compensator()
    integ0 = pid.integ = 10000 << 16
    total = 0
    rng = random.Random(61)
    errors = [3, -3, 1, 5, -7] * 4000 + [rng.randint(-9, 9) for _ in range(20000)] + [3] * 232144
    for e in errors:
        pid.update(e, coefficients, m.FF_ONE, 0, 65535, True, 0, marked=True)
        total += 6683 * e
    assert len(errors) == 272144
    assert 2 * (pid.integ - integ0) + pid.carry == total
    assert 0 <= total / 2 - (pid.integ - integ0) <= 0.5


def test_carry_passes_unmarked_accumulates_and_ends_at_a_written_base_or_a_hold():
    coefficients = bank(ki=3)
    cases = (
        # (base, hold, marked): the carry after a marked odd step of 3 x 1
        ((None, False, False), 1),
        ((None, False, True), 0),
        ((100 << 16, False, False), 0),
        ((None, True, False), 0),
        ((None, True, True), 0),
        ((100 << 16, True, True), 0),
    )
    for (base, hold, marked), carry in cases:
        pid = m.Compensator()
        pid.update(1, coefficients, m.FF_ONE, 0, 65535, True, 0, marked=True)
        assert pid.carry == 1
        before = pid.integ
        pid.update(1, coefficients, m.FF_ONE, 0, 65535, True, 0, base=base, hold=hold, marked=marked)
        assert pid.carry == carry, (base, hold, marked)
        if marked and not hold:
            # (3 + 1) >>> 1, the carried bit taken in
            assert pid.integ - before == 2
    pid = m.Compensator()
    pid.update(1, coefficients, m.FF_ONE, 0, 65535, True, 0, marked=True)
    pid.update(1, coefficients, m.FF_ONE, 0, 65535, False, 0, marked=False)
    assert pid.carry == 0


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


REG = m.PidWriters(regulate=True)


def test_unit_handback_takes_the_preset_and_a_cut_step():
    settings = port_settings()
    unit = started_unit(settings)
    preset = 5000 << 16
    result = unit.update(-9, 1, 600, settings, m.PidWriters(handback=preset, regulate=True))
    assert result.writer == "hand-back" and result.marked
    assert result.integ == preset + ((20000 * -9) // 2)
    follow = unit.update(-4, 1, 600, settings, REG)
    assert follow.marked and follow.integ == result.integ + ((20000 * -4) // 2)
    cleared = unit.update(3, 1, 600, settings, REG)
    assert not cleared.marked and cleared.integ == follow.integ + 20000 * 3 * 4


def test_unit_ramp_flags_mark_the_lag():
    settings = port_settings()
    unit = started_unit(settings)
    result = unit.update(11, 1, 600, settings, m.PidWriters(regulate=True, ramp_up=True))
    assert result.marked and result.integ == (3000 << 16) + (20000 * 11) // 2


def test_unit_marks_nothing_outside_regulate():
    settings = port_settings()
    unit = started_unit(settings)
    for writers in (m.PidWriters(handback=0), m.PidWriters(ramp_up=True), m.PidWriters()):
        result = unit.update(-7, 1, 600, settings, writers)
        assert not result.marked and result.guard == 0


def test_held_update_steps_the_guard_without_a_ki_term():
    settings = port_settings()
    unit = started_unit(settings)
    unit.update(6, 1, 600, settings, m.PidWriters(handback=0, regulate=True))
    held = unit.update(0, 1, 600, settings, m.PidWriters(hold=True, regulate=True))
    assert not held.marked and held.guard == 0
    integ = held.integ
    after = unit.update(6, 1, 600, settings, REG)
    assert not after.marked and after.integ == integ + 20000 * 6 * 4


def test_rollback_loads_the_guard_word_and_recompute_leaves_it():
    settings = port_settings()
    unit = started_unit(settings)
    unit.update(-5, 1, 600, settings, m.PidWriters(handback=0, regulate=True))
    assert unit.guard.back_active and unit.guard.back_neg
    # the shadow's word holds no guard, so the rolled-back update takes the full step
    unit.request_rollback(100 << 16, 0, -5, 0)
    rolled = unit.update(-2, 1, 600, settings, REG)
    assert rolled.writer == "rollback" and not rolled.marked and rolled.guard == 0
    assert rolled.integ == (100 << 16) + 20000 * -2 * 4
    # a word with the hand-back guard negative marks it
    word = 1 << 1 | 1
    unit.request_rollback(100 << 16, 0, -5, word)
    rolled = unit.update(-2, 1, 600, settings, REG)
    assert rolled.writer == "rollback" and rolled.marked and rolled.guard == word
    unit.update(-2, 1, 600, settings, REG, next_bank=m.NextBank(kp=1000, imax=60000, imin=(-60000) & 0x3FFFF))
    recomputed = unit.update(-7, 1, 600, settings, m.PidWriters(recompute=True, regulate=True))
    assert recomputed.writer == "recompute" and recomputed.marked and recomputed.guard == word


def test_start_value_clears_the_guard():
    settings = port_settings()
    unit = started_unit(settings)
    unit.update(-5, 1, 600, settings, m.PidWriters(handback=0, regulate=True))
    start = unit.update(-5, 0, 600, settings, m.PidWriters(ramp_up=True))
    assert start.writer == "start" and not start.marked and start.guard == 0
    assert not unit.update(-5, 1, 600, settings, REG).marked


def test_unmarked_updates_keep_the_full_step():
    settings = port_settings()
    unit = started_unit(settings)
    integ = unit.pid.integ
    for e in (4, -4, 0, 9):
        result = unit.update(e, 1, 600, settings, REG)
        assert not result.marked and result.integ == integ + 20000 * e * 4
        integ = result.integ


# the shadow channels

def shadow_cfg(ki):
    main = m.PidSettings(kp=1000, ki=ki, kd=0, alpha=0, kaw=0, imax=60000, imin=-60000, umax=65535, umin=0,
                         integ_start=0, dmin=0, dmax=65535)
    return ShadowConfig.from_main(main, guard=64, width=3072, fine=16, reject=4, relock=1024, vin_nom=600)


def ceil_div(a, b):
    return -((-a) // b)


class OpenLoop:
    """The main and the shadow in open loop, the main's guard word, command
    and state given to the shadow as evr_top does."""

    def __init__(self, ki=20000):
        self.settings = port_settings(ki=ki, integ_start=0)
        self.cfg = shadow_cfg(ki)
        self.main = m.PidUnit()
        self.shadow = ShadowModel()

    def update(self, e, run=True, regulate=True, ramp_up=False, ramp_down=False, state_err=False):
        if self.shadow.rollback_pending:
            self.main.request_rollback(self.shadow.rollback_integ, self.shadow.rollback_dstate,
                                       self.shadow.rollback_err, self.shadow.rollback_guard)
        writers = m.PidWriters(regulate=regulate, ramp_up=ramp_up, ramp_down=ramp_down)
        main = self.main.update(e, run, 600, self.settings, writers)
        vote = self.shadow.update(e, self.cfg, UpdateInputs(
            running=run, vin=600, regulate=regulate, ramp_up=ramp_up, ramp_down=ramp_down, main_duty=main.duty,
            main_integ=main.integ, main_dstate=main.dstate, main_guard=main.guard, state_err=state_err))
        return main, vote


@pytest.mark.parametrize("e", [-256, -7, -1, 1, 7, 255])
def test_channel_step_takes_shift_nine_when_marked(e):
    ki = 20000
    loop = OpenLoop(ki)
    loop.update(0, run=False, regulate=False)
    lower, upper = shadow_pair(ki)
    lo_word = lower if e >= 0 else upper
    up_word = upper if e >= 0 else lower
    _, vote = loop.update(e, ramp_up=True)
    assert loop.shadow.marks == {"lo": True, "up": True}
    assert vote.lower.integ == (lo_word * e) // 512
    assert vote.upper.integ == ceil_div(up_word * e, 512)
    # the vote re-anchors the pair, so the bases are taken as they stand
    bases = {name: loop.shadow.channels[name].integ for name in ("lo", "up")}
    _, vote = loop.update(e)
    marked = e < 0
    assert loop.shadow.marks == {"lo": marked, "up": marked}
    divisor = 512 if marked else 64
    assert vote.lower.integ - bases["lo"] == (lo_word * e) // divisor
    assert vote.upper.integ - bases["up"] == ceil_div(up_word * e, divisor)


@pytest.mark.parametrize("carry", [0, 1])
def test_cut_main_step_lies_between_the_channel_steps(carry):
    # every KI word against every error code and either carry, with the
    # channels' own pick and rounding; the words above 511 x 256 have an
    # upper word held at 511
    words = np.arange(-(1 << 17), 1 << 17, dtype=np.int64)
    pairs = np.array([shadow_pair(int(ki)) for ki in words], dtype=np.int64)
    pair = (pairs[:, 0], pairs[:, 1])
    held = words > 511 * 256
    assert held.sum() == 255 and (pair[1][held] == 511).all()
    for e in range(-256, 256):
        lo_step = ShadowModel.rnd("lo", ShadowModel.pick(pair, "lo", e) * e, KI_SHIFT_MARKED)
        up_step = ShadowModel.rnd("up", ShadowModel.pick(pair, "up", e) * e, KI_SHIFT_MARKED)
        main_step = (words * e + carry) >> 1
        outside = (main_step < lo_step << 16) | (main_step > up_step << 16)
        assert not outside.any(), [(int(ki), e) for ki in words[outside][:5]]


def test_each_channel_keeps_its_own_guard():
    cfg = shadow_cfg(20000)
    shadow = ShadowModel()
    shadow.update(0, cfg, UpdateInputs(running=False, vin=600))
    shadow.guards["up"].back_active = True
    vote = shadow.update(5, cfg, UpdateInputs(vin=600, regulate=True))
    assert shadow.marks == {"lo": False, "up": True}
    lower, upper = shadow_pair(20000)
    assert vote.lower.integ == (lower * 5) // 64
    assert vote.upper.integ == ceil_div(upper * 5, 512)


def test_lock_reanchor_copies_the_guard():
    shadow = ShadowModel()
    shadow.lock = True
    shadow.guards["lo"].word = 0xE03
    shadow.guards["up"].word = 0x5
    result = m.rpr_model.VoteResult(duty=0, lower=None, upper=None, bound_lo=0, bound_up=0, mid=0, inverted=True,
                                    wide=False, case="lock_reject", reanchor="up")
    shadow._reanchor(result, shadow_cfg(20000), UpdateInputs(main_guard=0x800))
    assert shadow.guards["up"].word == shadow.guards["lo"].word == 0xE03


def test_channel_words_take_the_main_word_at_every_update_outside_lock():
    # the failing case of DR-81 in short: a vote that re-anchors no channel
    # state still restores the channel words, and lock keeps them
    for lock in (False, True):
        shadow = ShadowModel()
        shadow.lock = lock
        shadow.guards["lo"].word = 0x003
        shadow.guards["up"].word = 0x800
        result = m.rpr_model.VoteResult(duty=0, lower=None, upper=None, bound_lo=0, bound_up=0, mid=0,
                                        inverted=False, wide=False, case="inside", reanchor=None)
        shadow._reanchor(result, shadow_cfg(20000), UpdateInputs(main_guard=0xC00))
        want = (0x003, 0x800) if lock else (0xC00, 0xC00)
        assert (shadow.guards["lo"].word, shadow.guards["up"].word) == want


def test_reanchor_from_the_main_loads_the_main_word():
    # an upset of a channel's word is gone after the vote that reads it, which
    # the copy check of the marks rejects
    loop = OpenLoop()
    loop.update(0, run=False, regulate=False)
    loop.update(3, ramp_up=True)
    # a positive hand-back guard in the lower channel alone
    loop.shadow.guards["lo"].word ^= 1 << 1
    main, vote = loop.update(2)
    assert not main.marked and loop.shadow.marks == {"lo": True, "up": False}
    assert vote.case == "reject" and vote.copy_reject and vote.reanchor == "both"
    assert loop.shadow.guards["lo"].word == loop.shadow.guards["up"].word == main.guard
    main, vote = loop.update(2)
    assert not main.marked and loop.shadow.marks == {"lo": False, "up": False}


def test_rollback_word_is_the_majority_and_loads_all_three():
    loop = OpenLoop()
    loop.update(0, run=False, regulate=False)
    loop.update(4, ramp_down=True)
    # one bit wrong in each of the three words: every bit is outvoted
    loop.main.guard.word ^= 1 << 9
    loop.shadow.guards["lo"].word ^= 1 << 1
    loop.shadow.guards["up"].word ^= 1 << 3
    words = (loop.main.guard.word, loop.shadow.guards["lo"].word, loop.shadow.guards["up"].word)
    main, vote = loop.update(0, state_err=True)
    assert vote.rollback and vote.repair
    stepped = [WindupGuard() for _ in range(3)]
    for guard, word in zip(stepped, words):
        guard.word = word
        guard.step(0, QUIET)
    assert vote.rollback_guard == majority(*(guard.word for guard in stepped))
    main, vote = loop.update(0)
    assert main.writer == "rollback"
    assert main.guard == loop.shadow.guards["lo"].word == loop.shadow.guards["up"].word


def test_main_guard_upset_is_restored_by_the_repair():
    # the failing case of DR-72: the loop at e = 0, an upset sets the main's
    # hand-back guard (positive), the state check reports it and the repair
    # rolls back, then 300 updates at e = 3 with the eight-phase reset bank
    def run(upset):
        c = m.Controller(shadow=True)
        c.vin_sample(600)
        vid = c.regs.applied.get("VID", "VID")
        while not c.ref.at_target(vid):
            c.update(0, m.RUN_REGULATE)
        for _ in range(200):
            c.update(0, m.RUN_REGULATE)
        assert c.guard.word == 0
        edge = m.FRAME * (c.updates + 1)
        if upset:
            def flip(model):
                model.guard.back_active = True
            c.deposits[edge] = flip
            c.state_errors.add(edge)
        trace = []
        for _ in range(302):
            c.update(3, m.RUN_REGULATE)
            trace.append((c.marked, c.shadow.marks["lo"], c.shadow.marks["up"], c.guard.word,
                          c.shadow.guards["lo"].word, c.shadow.guards["up"].word, c.vote.case, c.writer, c.duty))
        return trace

    clean = run(False)
    upset = run(True)
    # the upset update is marked in the main alone and its vote takes the repair
    assert upset[0][:3] == (True, False, False) and upset[0][6] in ("inside", "close")
    assert upset[1][7] == "rollback"
    for step, (marked, lo, up, word, lo_word, up_word, case, _, _) in enumerate(upset[1:]):
        assert marked == lo == up == False and word == lo_word == up_word == 0, step
        assert case in ("inside", "close"), (step, case)
    assert not any(item[0] for item in clean)
    # the repair restarts the main from the shadow's midpoint state, which sits
    # within the pair of the clean run's command
    assert abs(upset[-1][8] - clean[-1][8]) <= 16, (upset[-1][8], clean[-1][8])


# the top-level model

def regulate_to(controller, vid, errors, slew=None):
    controller.transfer(True, m.MAP.addr("VID"), vid)
    if slew is not None:
        controller.transfer(True, m.MAP.addr("DVID_SLEW"), slew)
    controller.transfer(True, m.MAP.addr("COMMIT"), 1)
    marks = []
    for e in errors:
        controller.update(e, m.RUN_REGULATE)
        marks.append((controller.marked, controller.ref.value))
    return marks


def settled_controller(shadow=False):
    c = m.Controller(shadow=shadow)
    c.vin_sample(600)
    vid = c.regs.applied.get("VID", "VID")
    while not c.ref.at_target(vid):
        c.update(0, m.RUN_REGULATE)
    for _ in range(WAIT_LIMIT + 2):
        c.update(0, m.RUN_REGULATE)
    assert c.guard.word == 0
    return c, vid


def test_controller_flags_come_from_the_reference_before_it_moves():
    c = m.Controller()
    c.vin_sample(600)
    vid = c.regs.applied.get("VID", "VID")
    while not c.ref.at_target(vid):
        c.update(0, m.RUN_REGULATE)
    # the update that lands the reference still saw it below VID
    c.update(0, m.RUN_REGULATE)
    assert not c.marked and ramp_state(c.guard) == (True, True, False, 1)

    c = m.Controller()
    c.vin_sample(600)
    last = None
    while not c.ref.at_target(vid):
        before = c.ref.value
        c.update(0, m.RUN_REGULATE)
        last = before
    assert last < vid << 16 and c.marked and c.guard_flags.ramp_up


def test_controller_ramp_down_marks_and_channels_agree():
    c, vid = settled_controller(shadow=True)
    rng = random.Random(47)
    errors = [rng.randint(-12, 12) for _ in range(400)]
    marks = regulate_to(c, vid - 300, errors)
    # every update that moves the reference is marked, whatever the error
    during = [mark for (_, before), (mark, after) in zip(marks, marks[1:]) if after != before]
    assert len(during) > 100 and all(during)


def test_controller_held_reference_marks_nothing():
    # the failing case of DR-66: DVID_SLEW 0 and a new VID, so the reference
    # stays where it is, away from VID
    c, vid = settled_controller()
    ref = c.ref.value
    marks = regulate_to(c, vid - 40, [3, -3, 0, 5] * 100, slew=0)
    assert c.ref.value == ref != (vid - 40) << 16
    assert not any(mark for mark, _ in marks) and c.guard.word == 0


def test_controller_soft_start_and_soft_stop_mark_nothing():
    # the failing case of DR-71: no update of either ramp is marked, and a
    # guard left by REGULATE ends at the first soft-stop update
    c = m.Controller()
    c.vin_sample(600)
    vid = c.regs.applied.get("VID", "VID")
    while not c.ref.at_target(vid):
        c.update(4, m.RUN_SOFT_START)
        assert not c.marked and c.guard.word == 0
    regulate_to(c, vid + 100, [3, 2] * 60 + [1, 0])
    assert c.guard.ramp_active and c.guard.ramp_neg
    for e in (-2, -3, -3):
        c.update(e, m.RUN_SOFT_STOP)
        assert not c.marked and c.guard.word == 0


def test_controller_channels_mark_with_the_main_and_bound_it():
    c = m.Controller(shadow=True)
    c.vin_sample(600)
    rng = random.Random(53)
    vid = c.regs.applied.get("VID", "VID")
    cases = set()
    for step in range(2500):
        if step % 500 == 499:
            vid += rng.choice((-200, 200))
            c.transfer(True, m.MAP.addr("VID"), vid)
            c.transfer(True, m.MAP.addr("COMMIT"), 1)
        # a lag during the ramp, then errors of both signs
        e = rng.randint(1, 20) if not c.ref.at_target(vid) else rng.randint(-20, 20)
        c.update(e, m.RUN_REGULATE)
        assert c.shadow.marks == {"lo": c.marked, "up": c.marked}
        assert c.shadow.guards["lo"].word == c.shadow.guards["up"].word == c.guard.word
        assert c.vote.case in ("inside", "close"), c.vote.case
        cases.add((c.marked, c.guard_flags.ramp))
    assert cases == {(True, True), (True, False), (False, False)}
