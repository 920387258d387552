import copy
import math
import random

import pytest

import evr_model as m
import pwm_model
from evr_model import MAP


def reset_bank():
    return m.Coefficients({name: MAP.reset(f"BANK7_{name}") for name in m.BANK_WORDS})


# the equation tests below use these coefficients, not the reset bank
KP, KI, KD, ALPHA = 16000, 30000, 90000, 90000
EQUATION_BANK = {"KP": KP, "KI": KI, "KD": KD, "ALPHA": ALPHA}


def bank(**values):
    words = {name: MAP.reset(f"BANK7_{name}") for name in m.BANK_WORDS}
    words.update(EQUATION_BANK)
    for name, value in values.items():
        words[name.upper()] = value & 0x3FFFF
    return m.Coefficients(words)


# integer helpers

def test_shifts_round_toward_minus_infinity():
    assert -7 >> 1 == -4
    assert m.saturate(1 << 40, 34) == (1 << 33) - 1
    assert m.saturate(-(1 << 40), 34) == -(1 << 33)
    assert m.signed(0x3FFFF, 18) == -1
    assert m.signed(0x1FFFF, 18) == 131071


def test_clamp_gives_upper_limit_when_limits_cross():
    assert m.clamp(5, 10, 3) == 3
    assert m.clamp(-5, 10, 3) == 3
    assert m.clamp(7, 0, 10) == 7


# feed-forward

def test_reciprocal_table_entries():
    assert m.RECIP_TABLE[0] == 262144
    assert m.RECIP_TABLE[60] == 16384
    for j, entry in enumerate(m.RECIP_TABLE):
        assert entry == math.floor(2**24 / (64 + 16 * j) + 0.5)


def test_reciprocal_interpolation_and_floor_code():
    assert m.reciprocal(0) == m.RECIP_TABLE[0]
    assert m.reciprocal(63) == m.RECIP_TABLE[0]
    assert m.reciprocal(80) == m.RECIP_TABLE[1]
    # halfway between two table points
    expected = m.RECIP_TABLE[2] - (((m.RECIP_TABLE[2] - m.RECIP_TABLE[3]) * 8) >> 4)
    assert m.reciprocal(64 + 32 + 8) == expected
    # chord error of 1/v over one 16-code segment
    for v in range(64, 1024):
        segment = 64 + ((v - 64) >> 4 << 4)
        bound = 0.25 * (16 / segment) ** 2 + 2 / (2**24 / v)
        assert abs(m.reciprocal(v) - 2**24 / v) / (2**24 / v) <= bound, v


def test_reciprocal_monotonic():
    values = [m.reciprocal(v) for v in range(64, 1024)]
    assert all(a >= b for a, b in zip(values, values[1:]))


def test_ff_factor():
    assert m.ff_factor(300, 600, False) == 16384
    assert abs(m.ff_factor(600, 600, True) - 16384) <= 16
    assert abs(m.ff_factor(300, 600, True) - 32768) <= 64
    assert m.ff_factor(64, 600, True) == 65535
    assert m.ff_factor(1023, 0, True) == 0


# compensator

def test_proportional_only_first_update():
    pid = m.Compensator()
    c = bank(ki=0, kd=0, kaw=0)
    duty = pid.update(10, c, 16384, 0, 65535, True, 0)
    assert pid.u == (KP * 10) << 10
    assert duty == (KP * 10 * 1024) >> 16


def test_integrator_accumulates_and_clamps():
    pid = m.Compensator()
    c = bank(kp=0, kd=0, kaw=0, imax=100, imin=-100)
    for n in range(1, 40):
        pid.update(100, c, 16384, 0, 65535, True, 0)
        expected = min(n * ((KI * 100) << 2), 100 << 16)
        assert pid.integ == expected
    for _ in range(200):
        pid.update(-256, c, 16384, 0, 65535, True, 0)
    assert pid.integ == -100 << 16


def test_integrator_limits_crossed_give_imax():
    pid = m.Compensator()
    c = bank(kp=0, kd=0, kaw=0, imax=50, imin=500)
    pid.update(0, c, 16384, 0, 65535, True, 0)
    assert pid.integ == 50 << 16


def test_derivative_filter_first_updates():
    pid = m.Compensator()
    c = bank(kp=0, ki=0, kaw=0)
    pid.update(8, c, 16384, 0, 65535, True, 0)
    d1 = m.saturate(((KD * 8) << 10), 34)
    assert pid.dstate == d1
    pid.update(8, c, 16384, 0, 65535, True, 0)
    assert pid.dstate == (ALPHA * d1) >> 17
    pid.update(-8, c, 16384, 0, 65535, True, 0)
    d3 = m.saturate(((ALPHA * ((ALPHA * d1) >> 17)) >> 17) + ((KD * -16) << 10), 34)
    assert pid.dstate == d3


def test_derivative_saturates_at_34_bits():
    pid = m.Compensator()
    c = bank(kp=0, ki=0, kaw=0, kd=(1 << 17) - 1, umax=65535)
    pid.update(255, c, 16384, 0, 65535, True, 0)
    assert pid.dstate == (1 << 33) - 1
    pid.update(-256, c, 16384, 0, 65535, True, 0)
    assert pid.dstate == -(1 << 33)


def test_output_clamp_and_saturation_error():
    pid = m.Compensator()
    c = bank(ki=0, kd=0, kaw=0, umax=1000, umin=200)
    pid.update(100, c, 16384, 0, 65535, True, 0)
    u = (KP * 100) << 10
    assert pid.ui == 1000
    assert pid.s_prev == m.saturate(((1000 << 16) - u) >> 16, 18)
    pid.update(-100, c, 16384, 0, 65535, True, 0)
    assert pid.ui == 200


def test_saturation_error_from_p_plus_i_only():
    """A derivative kick that drives u into the output clamp leaves the
    anti-windup input at zero while P + I stays inside, and the clamp error
    of P + I is taken once P + I passes the limit."""
    pid = m.Compensator()
    c = bank(kp=64, ki=0, kaw=1638, kd=20000, alpha=0, umax=1000, umin=0, imax=131071, imin=-131072)
    pid.update(100, c, 16384, 0, 65535, True, 0)
    assert pid.u > pid.uc == 1000 << 16
    v = (64 * 100) << 10
    assert v < 1000 << 16 and pid.s_prev == 0
    before = pid.integ
    pid.update(100, c, 16384, 0, 65535, True, 0)
    assert pid.integ == before
    pid.integ = 2000 << 16
    pid.update(100, c, 16384, 0, 65535, True, 0)
    v = ((64 * 100) << 10) + (2000 << 16)
    assert pid.s_prev == m.saturate(((1000 << 16) - v) >> 16, 18) == 1000 - 2000 - 100


def test_recompute_from_clamp_of_p_plus_i():
    """The continuity recompute takes the clamp of P + I and leaves the
    derivative state out, so a derivative kick that holds u in the output
    clamp does not move the recomputed integrator."""
    pid = m.Compensator()
    c = bank(kp=64, ki=0, kaw=0, kd=20000, alpha=0, umax=1000, umin=0, imax=131071, imin=-131072)
    pid.integ = 500 << 16
    pid.update(100, c, 16384, 0, 65535, True, 0)
    assert pid.u > pid.uc and pid.dstate != 0
    new = bank(kp=128, imax=131071, imin=-131072)
    vc = min(((64 * 100) << 10) + (500 << 16), 1000 << 16)
    assert pid.continuity(100, new) == vc - ((128 * 100) << 10)


def test_output_clamp_crossed_gives_umax():
    pid = m.Compensator()
    c = bank(ki=0, kd=0, kaw=0, umax=300, umin=900)
    assert pid.update(0, c, 16384, 0, 65535, True, 0) == 300


def test_back_calculation_uses_previous_saturation_error():
    pid = m.Compensator()
    c = bank(kp=0, kd=0, ki=0, kaw=1638, imax=131071, imin=-131072, umax=10, umin=0)
    pid.integ = 1000 << 16
    pid.update(0, c, 16384, 0, 65535, True, 0)
    s = pid.s_prev
    assert s == 10 - 1000
    before = pid.integ
    pid.update(0, c, 16384, 0, 65535, True, 0)
    assert pid.integ == before + ((1638 * s) << 2)


def test_duty_feed_forward_and_clamp():
    pid = m.Compensator()
    c = bank(ki=0, kd=0, kaw=0)
    duty = pid.update(10, c, 20000, 0, 65535, True, 0)
    assert duty == ((pid.u >> 14) * 20000) >> 16
    duty = pid.update(10, c, 20000, 3000, 2000, True, 0)
    assert duty == 2000
    duty = pid.update(0, c, 16384, 500, 60000, True, 0)
    assert duty >= 500


def test_not_running_sets_start_value():
    pid = m.Compensator()
    c = bank(imax=3000, imin=-10)
    for _ in range(5):
        pid.update(50, c, 16384, 0, 65535, True, 0)
    pid.update(50, c, 16384, 0, 65535, False, 5000)
    assert pid.integ == 3000 << 16
    assert pid.dstate == 0
    assert pid.s_prev == 0
    assert pid.e_prev == 50
    pid.update(50, c, 16384, 0, 65535, False, -200)
    assert pid.integ == -10 << 16


# evr_pid at its ports

def port_settings(**values):
    settings = m.PidSettings(kp=KP, ki=KI, kd=KD, alpha=ALPHA, kaw=0, imax=60000, imin=-20000, umax=65535,
                             umin=0, integ_start=3000, vin_nom=600, ff_en=0, dmin=0, dmax=65535)
    for name, value in values.items():
        setattr(settings, name, value)
    return settings


def test_writer_table_first_row_decides():
    writer = m.integrator_writer
    assert writer(False, True, True, True) == "start"
    assert writer(True, True, True, True) == "rollback"
    assert writer(True, False, True, True) == "hand-back"
    assert writer(True, False, False, True) == "recompute"
    assert writer(True, False, False, False) == "accumulate"


def test_port_settings_decode_like_the_registers():
    settings = port_settings(kp=-5 & 0x3FFFF, umax=40000, umin=100)
    coefficients = settings.bank()
    assert (coefficients.kp, coefficients.umax, coefficients.umin) == (-5, 40000, 100)
    assert settings.signed("kp") == -5


def test_rollback_replaces_state_and_zeroes_anti_windup():
    unit = m.PidUnit()
    settings = port_settings(kaw=4000, umax=100)
    for e in (40, 60, 80):
        unit.update(e, 1, 600, settings)
    assert unit.pid.s_prev != 0
    unit.request_rollback(1, 2, 3)
    unit.request_rollback(500 << 16, 7 << 20, -30)
    result = unit.update(-10, 1, 600, settings)
    assert result.writer == "rollback" and result.restored == 7 << 20
    dstate = m.saturate(((ALPHA * (7 << 20)) >> 17) + ((KD * (-10 + 30)) << 10), 34)
    assert result.dstate == dstate
    assert result.integ == (500 << 16) + ((KI * -10) << 2)


def test_rollback_losing_to_start_is_dropped():
    unit = m.PidUnit()
    settings = port_settings()
    unit.request_rollback(900 << 16, 1 << 20, 5)
    assert unit.update(10, 0, 600, settings).writer == "start"
    result = unit.update(10, 1, 600, settings)
    assert result.writer == "accumulate"
    assert result.integ == (3000 << 16) + ((KI * 10) << 2)


def test_handback_and_recompute_bases_pass_the_clamp():
    unit = m.PidUnit()
    settings = port_settings(imax=1000)
    unit.update(0, 0, 600, settings)
    result = unit.update(0, 1, 600, settings, m.PidWriters(handback=5000 << 16, recompute=True))
    assert result.writer == "hand-back" and result.integ == 1000 << 16
    assert "integ" in result.clamps
    unit.update(20, 1, 600, settings, next_bank=m.NextBank(kp=2 * KP, imax=131071, imin=0))
    r = unit.pid.recompute
    result = unit.update(20, 1, 600, settings, m.PidWriters(recompute=True))
    assert result.writer == "recompute" and result.integ == r + ((KI * 20) << 2)


def test_recompute_keeps_the_command_continuous():
    unit = m.PidUnit()
    settings = port_settings(imax=131071, imin=-131072)
    unit.update(0, 0, 600, settings)
    for e in (5, 12, 20):
        unit.update(e, 1, 600, settings)
    new = port_settings(kp=KP // 2, imax=131071, imin=-131072)
    before = unit.update(20, 1, 600, settings, next_bank=m.NextBank(kp=new.kp, imax=new.imax, imin=new.imin))
    after = unit.update(20, 1, 600, new, m.PidWriters(recompute=True))
    assert before.uc == before.u
    assert after.u - before.uc == ((KI * 20) << 2) + after.dstate - before.dstate


def test_hold_keeps_state_and_start_outranks_it():
    unit = m.PidUnit()
    settings = port_settings(kaw=4000)
    for e in (30, 50):
        unit.update(e, 1, 600, settings)
    integ, dstate = unit.pid.integ, unit.pid.dstate
    held = unit.update(-70, 1, 600, settings, m.PidWriters(hold=True))
    assert (held.integ, held.dstate) == (integ, dstate) and "hold" in held.clamps
    assert unit.pid.e_prev == -70
    start = unit.update(-70, 0, 600, settings, m.PidWriters(hold=True))
    assert start.writer == "start" and start.dstate == 0 and start.integ == 3000 << 16


def test_feed_forward_takes_the_vin_code_of_the_update_before():
    unit = m.PidUnit()
    settings = port_settings(ff_en=1)
    assert unit.update(0, 0, 300, settings).factor == m.FF_ONE
    assert unit.update(0, 0, 900, settings).factor == m.ff_factor(300, 600, 1)
    assert unit.update(0, 0, 900, port_settings(ff_en=0)).factor == m.FF_ONE


def linear_run(f, seed):
    rng = random.Random(seed)
    pid = m.Compensator()
    kp, ki, kd, alpha = 9000, 900, 30000, ALPHA
    c = bank(kp=kp, ki=ki, kd=kd, alpha=alpha, kaw=0, imax=131071, imin=-131072, umax=65535, umin=0)
    # operating point whose duty stays inside 16 bits at this factor
    integ0 = 20000 * 16384 // max(f, 16384)
    pid.integ = integ0 << 16
    errors = []
    e = 0
    if f <= 16384:
        for _ in range(3000):
            e = max(-40, min(40, e + rng.randint(-6, 6)))
            errors.append(e)
    else:
        # zero-mean samples keep the integral near its start at high factors
        bound = max(3, 12 * 16384 // f)
        errors = [rng.randint(-bound, bound) for _ in range(3000)]
    duties = []
    sums = []
    for x in errors:
        duties.append(pid.update(x, c, f, 0, 65535, True, 0))
        sums.append(pid.ui)
    reference = m.float_response(errors, kp / 64, ki / 16384, kd / 64, alpha / 131072, integ0)
    assert all(0 < value < 65535 and value * f / 16384 < 65535 for value in reference)
    worst_sum = max(abs(ui - value) for ui, value in zip(sums, reference))
    worst_duty = max(abs(duty - value * f / 16384) for duty, value in zip(duties, reference))
    return worst_sum, worst_duty


@pytest.mark.parametrize("f", [16384, 12000, 8192])
def test_linear_path_within_two_lsb_of_float(f):
    worst_sum, worst_duty = linear_run(f, 5)
    assert worst_sum <= 2, worst_sum
    assert worst_duty <= 2, worst_duty


@pytest.mark.parametrize("f", [16384 + 3000, 32768, 65535])
def test_duty_within_two_lsb_below_nominal_vin(f):
    worst_sum, worst_duty = linear_run(f, 5)
    assert worst_sum <= 2, worst_sum
    assert worst_duty <= 2, worst_duty


# reference

def test_soft_start_lands_exactly():
    ref = m.Reference()
    steps = 0
    while not ref.at_target(1500):
        ref.step(m.RUN_SOFT_START, 1500, 62915, 31457, 31457)
        steps += 1
    assert ref.value == 1500 << 16
    assert steps == math.ceil((1500 << 16) / 31457)


def test_regulate_moves_both_ways_and_soft_stop_reaches_zero():
    ref = m.Reference()
    ref.value = 1500 << 16
    ref.step(m.RUN_REGULATE, 1400, 62915, 0, 0)
    assert ref.value == (1500 << 16) - 62915
    ref.step(m.RUN_REGULATE, 1600, 62915, 0, 0)
    assert ref.value == 1500 << 16
    for _ in range(10000):
        ref.step(m.RUN_SOFT_STOP, 1600, 0, 0, 262143)
    assert ref.value == 0
    ref.value = 77
    ref.step(m.RUN_FAULT, 1600, 1, 1, 1)
    assert ref.value == 0


def test_zero_slews():
    ref = m.Reference()
    ref.value = 1000
    ref.step(m.RUN_REGULATE, 1500, 0, 0, 0)
    assert ref.value == 1000
    ref.step(m.RUN_SOFT_START, 1500, 0, 0, 0)
    assert ref.value == 1001
    ref.step(m.RUN_SOFT_STOP, 1500, 0, 0, 0)
    assert ref.value == 1000


def test_dac_zero_when_not_running():
    ref = m.Reference()
    ref.value = 0
    assert ref.load_dac(-400, 256, m.RUN_OFF) == 0
    assert ref.load_dac(-400, 256, m.RUN_SOFT_START) == 25


def test_dac_load_line():
    ref = m.Reference()
    ref.value = (1500 << 16) | 0xFFFF
    assert ref.load_dac(0, 200) == 1500
    assert ref.load_dac(2400, 256) == 1500 - ((2400 * 256) >> 12)
    assert ref.load_dac(-100, 256) == 1500 + 7
    ref.value = 3 << 16
    assert ref.load_dac(4000, 256) == 0
    ref.value = 4095 << 16
    assert ref.load_dac(-4096, 256) == 4095


# phase offsets and pulses

def phase_inputs(run=m.RUN_REGULATE, faulted=0, tre_active=False, ref_value=1500 << 16, **words):
    regs = m.RegisterFile()
    named = dict(regs.applied.words)
    for name, value in words.items():
        named[name] = value
    return m.PhaseInputs(m.Config(named), run, faulted, tre_active, ref_value)


def managed(**fields):
    word = MAP.reset("PHASE_CFG")
    word = MAP.put("PHASE_CFG", "MANAGE", 1, word)
    for name, value in fields.items():
        word = MAP.put("PHASE_CFG", name.upper(), value, word)
    return word


def test_phase_set_staged_then_presented_after_reset():
    pm = m.PhaseManager(8)
    inputs = phase_inputs(run=m.RUN_OFF)
    assert pm.edge0(inputs) == "fixed"
    assert pm.mask == 0 and pm.bank == 8
    assert pm.edge0(inputs) == "present"
    assert pm.mask == 0xFF and pm.count == 8 and pm.bank == 8
    assert pm.edge0(inputs) is None
    faulted = phase_inputs(run=m.RUN_OFF, faulted=0x08)
    assert pm.edge0(faulted) == "fixed" and pm.mask == 0xFF and pm.bank == 7
    assert pm.edge0(faulted) == "present" and pm.mask == 0xF7 and pm.count == 7


def settle_filter(pm, amps, shift=4, updates=200):
    for _ in range(updates):
        pm.filter(int(amps * 8), shift)


def test_drop_after_dwell_from_highest_slot_and_add_lowest_idle():
    pm = m.PhaseManager(8)
    fixed = phase_inputs(run=m.RUN_OFF)
    pm.edge0(fixed)
    pm.edge0(fixed)
    timing = (20833 << 16) | 3
    inputs = phase_inputs(PHASE_CFG=managed(), PH_TIMING=timing)
    settle_filter(pm, 5.0)
    rules = [pm.edge0(inputs) for _ in range(4)]
    # the dwell counts from 0 at REGULATE entry, so the first drop waits three edges
    assert rules == [None, None, None, "drop"], rules
    assert pm.bank == 7 and pm.count == 8
    assert pm.edge0(inputs) == "present" and pm.mask == 0x7F
    # light load sheds to one phase and stops there
    for _ in range(200):
        pm.edge0(inputs)
    assert pm.mask == 0x01 and pm.count == 1
    # 70 A is above ADD[1] (30 A) and ADD[2] (60 A) but below ADD[3] (90 A)
    settle_filter(pm, 70.0)
    for _ in range(40):
        pm.edge0(inputs)
    assert pm.mask == 0x07 and pm.count == 3


def test_no_move_during_transient_and_all_in_request():
    pm = m.PhaseManager(8)
    fixed = phase_inputs(run=m.RUN_OFF)
    pm.edge0(fixed)
    pm.edge0(fixed)
    inputs = phase_inputs(PHASE_CFG=managed(), PH_TIMING=(20833 << 16) | 1)
    settle_filter(pm, 2.0)
    for _ in range(40):
        pm.edge0(inputs)
    assert pm.count == 1
    held = phase_inputs(PHASE_CFG=managed(), PH_TIMING=(20833 << 16) | 1, tre_active=True)
    settle_filter(pm, 200.0)
    for _ in range(5):
        assert pm.edge0(held) is None
    pm.all_in_request()
    assert pm.edge0(held) == "all-in" and pm.bank == 8 and pm.count == 1
    assert pm.edge0(held) == "present" and pm.mask == 0xFF


def test_dvid_start_requests_all_phases_once():
    pm = m.PhaseManager(8)
    fixed = phase_inputs(run=m.RUN_OFF)
    pm.edge0(fixed)
    pm.edge0(fixed)
    timing = (20833 << 16) | 1
    steady = phase_inputs(PHASE_CFG=managed(), PH_TIMING=timing)
    settle_filter(pm, 2.0)
    for _ in range(40):
        pm.edge0(steady)
    assert pm.count == 1
    slow = phase_inputs(PHASE_CFG=managed(), PH_TIMING=timing, VID=1600, DVID_SLEW=125829)
    assert pm.edge0(slow) is None
    fast = phase_inputs(PHASE_CFG=managed(), PH_TIMING=timing, VID=1600, DVID_SLEW=125830)
    assert pm.edge0(fast) == "all-in" and pm.bank == 8
    assert pm.edge0(fast) == "present" and pm.count == 8
    # the ramp is still running, so no second request; light load sheds again
    assert pm.edge0(fast) is None
    assert pm.edge0(fast) == "drop"


def test_faulted_phase_replaced_in_its_slot():
    pm = m.PhaseManager(8)
    fixed = phase_inputs(run=m.RUN_OFF, PHASE_CFG=managed(installed=0b1011))
    pm.edge0(fixed)
    pm.edge0(fixed)
    timing = (20833 << 16) | 1
    inputs = phase_inputs(PHASE_CFG=managed(installed=0b1011), PH_TIMING=timing)
    settle_filter(pm, 40.0)
    for _ in range(10):
        pm.edge0(inputs)
    assert pm.slots == [0, 1]
    faulted = phase_inputs(PHASE_CFG=managed(installed=0b1011), PH_TIMING=timing, faulted=0b0001)
    # in place at this edge: no announce, the bank stays
    assert pm.edge0(faulted) == "replace" and pm.bank == 2 and pm.staged is None
    assert pm.slots == [3, 1] and pm.count == 2
    assert pm.offsets(416) == {3: 0, 1: 208}
    # with no idle phase left the count drops through an announce
    both = phase_inputs(PHASE_CFG=managed(installed=0b1011), PH_TIMING=timing, faulted=0b0011)
    assert pm.edge0(both) == "fault drop" and pm.bank == 1 and pm.count == 2
    assert pm.edge0(both) == "present" and pm.slots == [3]


def test_rotation_swaps_in_place_and_walks_the_phases():
    pm = m.PhaseManager(8)
    fixed = phase_inputs(run=m.RUN_OFF)
    pm.edge0(fixed)
    pm.edge0(fixed)
    timing = (4 << 16) | 1
    # a short period keeps the rotation wait after a present at 3 updates
    inputs = phase_inputs(PHASE_CFG=managed(rotate=1), PH_TIMING=timing, PWM_PERIOD=32)
    settle_filter(pm, 40.0)
    for _ in range(30):
        pm.edge0(inputs)
    assert pm.count == 2
    served = set()
    rules = []
    for _ in range(200):
        rule = pm.edge0(inputs)
        rules.append(rule)
        served |= set(pm.slots)
        assert pm.count == 2
    assert served == set(range(8))
    assert rules.count("rotate") >= 30
    # a rotation is in place, so it never waits for a present
    assert "present" not in rules


def test_rotation_waits_one_counter_cycle_after_a_present():
    pm = m.PhaseManager(8)
    fixed = phase_inputs(run=m.RUN_OFF)
    pm.edge0(fixed)
    pm.edge0(fixed)
    timing = (1 << 16) | 1
    inputs = phase_inputs(PHASE_CFG=managed(rotate=1), PH_TIMING=timing)
    settle_filter(pm, 40.0)
    rules = [pm.edge0(inputs) for _ in range(80)]
    assert pm.count == 2
    wait = m.rotation_wait(416)
    assert wait == 27
    last_present = max(index for index, rule in enumerate(rules) if rule == "present")
    rotations = [index for index, rule in enumerate(rules) if rule == "rotate"]
    # the dwell count is 0 after the present and steps once per update
    assert rotations and rotations[0] == last_present + wait + 1
    assert all(later - earlier == wait + 1 for earlier, later in zip(rotations, rotations[1:]))


def test_filter_follows_itot_with_its_shift():
    pm = m.PhaseManager(8)
    pm.filter(100, 0)
    assert pm.state >> 15 == 100
    pm.filter(0, 1)
    assert pm.state >> 15 == 50
    pm.filter(-50, 2)
    assert pm.state == (50 << 15) + ((-100 << 15) >> 2)


def test_offsets_use_ceiling_reciprocal():
    assert m.offset_fraction(3) == 21846
    assert m.slot_offsets(0xFF, 416) == {k: 52 * k for k in range(8)}
    three = m.slot_offsets(0b100101, 416)
    assert three == {0: 0, 2: (416 * 21846) >> 16, 5: (2 * 416 * 21846) >> 16}
    assert m.effective_period(10) == 32


def test_pulse_on_time():
    assert m.pulse_on_time(100, 416, 10, 10) == 0
    assert m.pulse_on_time(10 * 128, 416, 10, 10) == 1280
    assert m.pulse_on_time(65535, 416, 10, 10) == 406 * 128
    # a period shorter than MIN_ON + MIN_OFF gives no pulse
    assert m.pulse_on_time(5000, 39, 20, 20) == 0
    assert m.pulse_on_time(5000, 40, 20, 20) == 20 * 128


def test_drop_share_tables_and_raise():
    assert pwm_model.SHARE_RECIPROCAL[1:] == [4096, 2048, 1365, 1024, 819, 683, 585, 512]
    assert pwm_model.share_vin_factor(600) == 1820 and pwm_model.share_vin_factor(10) == 17066
    # 40 A from three phases to two at 12 V through 100 nH: 6.67 A in 833 ns
    base = pwm_model.share_base(100, 1820, 320)
    share = (base * (2048 - 1365)) >> 12
    assert m.drop_share_raise(3, 2, 320, 600, 100, 5120, 100, 100, 416) == share
    assert abs(share * 3e-9 / 32 - 100e-9 * 40 / 6 / 12) < 0.01 * 100e-9 * 40 / 6 / 12
    stretch = ((5120 >> 2) * ((52 * (65536 // 416)) >> 8)) >> 8
    assert m.drop_share_raise(3, 2, 320, 600, 100, 5120, 138, 190, 416) == share + stretch
    assert m.drop_share_raise(3, 2, 320, 600, 100, 5120, 138, 190, 416, stretch=False) == share
    assert m.raised_word(5120, 100, 51968) == 5520
    assert m.raised_word(5120, 100, 5000) == 5120
    assert m.raised_word(100, -200, 51968) == 0


def step_ahead(unit, inputs, clock, change):
    """Steps the unit through clock, with the kill, phase fault and installed
    values that change gives for the clock after it."""
    upcoming = copy.deepcopy(inputs)
    if change is not None:
        change(clock + 1, upcoming)
    inputs.kill_next = upcoming.kill
    inputs.fault_next = list(upcoming.fault)
    inputs.installed_next = list(upcoming.installed)
    unit.step(inputs)
    inputs.load = False


def run_channels(unit, inputs, clocks, change=None):
    """Steps the unit and returns every pulse of channel 0 as (rise clock,
    high clocks, fine code of its last high clock)."""
    pulses = []
    rise = None
    for clock in range(clocks):
        if change is not None:
            change(clock, inputs)
        high = unit.pwm(0)
        if high and rise is None:
            rise, fine = clock, 0
        if high and unit.last_high(0):
            fine = unit.fine(0)
        if not high and rise is not None:
            pulses.append((rise, clock - rise, fine))
            rise = None
        step_ahead(unit, inputs, clock, change)
    return pulses


def pwm_inputs(duty, phases=2, offset=None, **values):
    inputs = pwm_model.DpwmInputs(
        duty=[duty] * phases, load=True, period=416, min_on=10, min_off=10, installed=[True] * phases,
        mask=[True] * phases, offset=offset or [0] * phases, switch=True, kill=False, lowside=[False] * phases,
        fault=[False] * phases, kill_next=False, fault_next=[False] * phases, installed_next=[True] * phases,
        bal_end=[False] * phases, bal_off=[False] * phases)
    for name, value in values.items():
        setattr(inputs, name, value)
    return inputs


@pytest.mark.parametrize("word", [(100 << 7) | (13 << 2), (150 << 7) | (31 << 2) | 3, (200 << 7) | (7 << 2) | 1])
def test_channel_on_time_fine_code_and_dither(word):
    unit = pwm_model.DpwmUnit(2)
    pulses = run_channels(unit, pwm_inputs(word), 10 * 416)
    steady = pulses[1:]
    assert len(steady) >= 8
    # the counter is 0 in clock 1 and the channel rises after its start clock
    assert all((rise - 2) % 416 == 0 for rise, _, _ in steady)
    times = [clocks * 32 + fine for _, clocks, fine in steady]
    for first in range(len(times) - 3):
        assert sum(times[first:first + 4]) == 4 * (word >> 2) + (word & 3)
    assert set(times) <= {pwm_model.on_time_fine(word, carry, 406, 10) for carry in (0, 1)}


def test_channel_skips_short_words_and_caps_long_ones():
    assert run_channels(pwm_model.DpwmUnit(2), pwm_inputs(10 * 128 - 1), 4 * 416) == []
    assert run_channels(pwm_model.DpwmUnit(2), pwm_inputs(5000, period=32, min_on=20, min_off=20), 10 * 32) == []
    pulses = run_channels(pwm_model.DpwmUnit(2), pwm_inputs(65535), 4 * 416)
    assert pulses[1:] and all((clocks, fine) == (406, 0) for _, clocks, fine in pulses[1:])


def test_kill_ends_the_pulse_at_the_next_clock():
    def kill(clock, inputs):
        inputs.kill = clock == 2 * 416 + 5

    pulses = run_channels(pwm_model.DpwmUnit(2), pwm_inputs(100 << 7), 3 * 416, kill)
    assert (2 * 416 + 2, 4, 0) in pulses


@pytest.mark.parametrize("lowside", [False, True])
@pytest.mark.parametrize("into", [1, 2, 20, 98])
def test_kill_keeps_the_enable_one_clock_after_the_pulse(into, lowside):
    """The fault-kill override of the PWM section: pwm_en_o stays high for the clock after a
    pulse that the kill ended, and after that only where the low side is held on."""
    unit = pwm_model.DpwmUnit(2)
    inputs = pwm_inputs(100 << 7, lowside=[lowside, lowside])
    rise = 2 * 416 + 2
    kill = rise + into
    pins = []

    def change(clock, inputs):
        inputs.kill = kill <= clock <= kill + 2

    for clock in range(kill + 4):
        change(clock, inputs)
        pins.append((unit.pwm(0), unit.enable(0)))
        step_ahead(unit, inputs, clock, change)
    assert pins[rise - 1] == (0, 1) and pins[rise] == (1, 1)
    assert pins[kill] == (1, 1)
    assert pins[kill + 1] == (0, 1)
    assert pins[kill + 2:kill + 4] == [(0, int(lowside))] * 2


def test_kill_outside_a_pulse_keeps_only_the_low_side():
    unit = pwm_model.DpwmUnit(2)
    inputs = pwm_inputs(100 << 7)
    kill = 2 * 416 + 200
    pins = []

    def change(clock, inputs):
        inputs.kill = clock >= kill

    for clock in range(kill + 3):
        change(clock, inputs)
        pins.append((unit.pwm(0), unit.enable(0)))
        step_ahead(unit, inputs, clock, change)
    assert pins[kill] == (0, 1)
    assert pins[kill + 1:] == [(0, 0)] * 2


def test_offset_moved_later_stretches_one_period():
    def move(clock, inputs):
        if clock == 2 * 416 + 100:
            inputs.offset = [60, 0]

    # the start at the next counter 0 takes the offset, and that period lasts P + 60
    pulses = run_channels(pwm_model.DpwmUnit(2), pwm_inputs(50 << 7), 6 * 416, move)
    rises = [rise for rise, _, _ in pulses]
    assert rises[2:6] == [2 * 416 + 2, 3 * 416 + 2, 4 * 416 + 62, 5 * 416 + 62]


@pytest.mark.parametrize("point", [0, 100, 300])
def test_channel_drop_share_equals_the_closed_form(point):
    """The clock-by-clock raise of a kept channel at a drop from two phases to
    one gives the on-time of the closed-form raise and raised word."""
    word = 40 << 7
    unit = pwm_model.DpwmUnit(2)
    inputs = pwm_inputs(word, offset=[0, 208], itot=480)
    change_clock = 3 * 416 + point

    def drop(clock, inputs):
        if clock == change_clock:
            inputs.mask = [True, False]
            inputs.offset = [0, 0]

    pulses = run_channels(unit, inputs, 7 * 416, drop)
    after = [clocks * 32 + fine for rise, clocks, fine in pulses if rise > change_clock + 1]
    raised = m.raised_word(word, m.drop_share_raise(2, 1, 480, 600, 100, word, 0, 0, 416), 51968)
    assert after[:3] == [pwm_model.on_time_fine(raised, 0, 406, 10), 40 * 32, 40 * 32]
    assert unit.events.get("drop_share") == 1


def channel_one_pulses(unit, inputs, clocks, change):
    """Pulses of channel 1 as (rise clock, high clocks)."""
    pulses = []
    rise = None
    for clock in range(clocks):
        change(clock, inputs)
        high = unit.pwm(1)
        if high and rise is None:
            rise = clock
        if not high and rise is not None:
            pulses.append((rise, clock - rise))
            rise = None
        step_ahead(unit, inputs, clock, change)
    return pulses


def period_commit(clock, period, min_on, min_off, offset):
    def change(now, inputs):
        if now == clock:
            inputs.period, inputs.min_on, inputs.min_off, inputs.offset = period, min_on, min_off, [0, offset]
    return change


def test_waiting_rise_kept_across_a_wrap_to_a_larger_period():
    """PWM timing: the end of a period in the next counter cycle is taken
    with the registered P. Channel 1 starts at count 57 of a 76-clock cycle
    (clock 818), takes the offset 142 and waits for MIN_OFF 60 after its fall
    at 774. The counter takes 190 at 837, so the period ends at
    837 + 142 = 979 and the rise at 834 has 979 - 60 - 834 = 85 clocks."""
    unit = pwm_model.DpwmUnit(2)
    inputs = pwm_inputs(65535, offset=[0, 57], period=76, min_on=32, min_off=27)
    pulses = channel_one_pulses(unit, inputs, 1400, period_commit(771, 190, 20, 60, 142))
    fall = next(rise + clocks for rise, clocks in pulses if rise == 743)
    assert fall == 774
    assert (fall + 60, 979 - 60 - (fall + 60) + 1) in pulses
    assert (980, 190 - 60) in pulses


def test_start_kept_for_a_period_that_ends_under_a_larger_period():
    """The start-side case: channel 1 starts at count 176 of a 247-clock
    cycle (clock 918) and takes the offset 341, with P 478 registered for the
    next wrap. Its period lasts 71 + 341 = 412 clocks, which leaves a pulse
    of 412 - 235 clocks above MIN_ON 100."""
    unit = pwm_model.DpwmUnit(2)
    inputs = pwm_inputs(65535, offset=[0, 176], period=247, min_on=12, min_off=235)
    pulses = channel_one_pulses(unit, inputs, 2000, period_commit(1 + 3 * 247 + 20, 478, 100, 235, 341))
    start = 1 + 3 * 247 + 176
    assert (start + 1, 412 - 235) in pulses
    assert (start + 413, 478 - 235) in pulses


@pytest.mark.parametrize("commit, rises", [
    (0, [2, 102, 202, 302]),
    (1, [2, 418, 518, 618]),
    (415, [2, 418, 518, 618]),
    (416, [2, 418, 834, 934, 1034]),
])
def test_counter_takes_the_registered_period_at_its_wrap(commit, rises):
    """PWM timing: the first clock after reset release (clock 0) loads the
    applied P of that clock and the counter is 0 in clock 1, so 100 driven
    from clock 0 gives a first cycle of 100 clocks, and from clock 1 one of
    416. At the wrap the counter takes the registered P, the value driven one
    clock earlier: 100 driven in clock 415 (count 414) is taken at the wrap
    into clock 417, but driven in clock 416 (count 415) it comes one clock
    late and is taken a cycle later."""
    inputs = pwm_inputs(40 << 7)

    def change(clock, inputs):
        if clock == commit:
            inputs.period = 100

    pulses = run_channels(pwm_model.DpwmUnit(2), inputs, rises[-1] + 50, change)
    assert [rise for rise, _, _ in pulses] == rises
    assert all((clocks, fine) == (40, 0) for _, clocks, fine in pulses)


@pytest.mark.parametrize("cause", ["kill", "fault", "installed"])
@pytest.mark.parametrize("nth", [1, 2, 50, 99, 100, 101])
def test_hard_stop_gives_fine_code_zero(cause, nth):
    """PWM timing: a kill, a phase fault or a cleared INSTALLED bit that
    latches at the edge starting high clock n of a pulse ends it after that
    clock, and fine_o takes 0 at that edge, also at n = 100, where the duty
    count of 100 clocks and fine code 13 would end the pulse anyway. At
    n = 101 the pulse has already ended with its own code. At n = 1 the stop
    latches at the rise edge, so there is no pulse."""
    word = (100 << 7) | (13 << 2)
    rise = 2 * 416 + 2
    stop = rise + nth - 1
    unit = pwm_model.DpwmUnit(2)
    inputs = pwm_inputs(word, offset=[0, 208])

    def change(clock, inputs):
        held = stop <= clock < stop + 3
        if cause == "kill":
            inputs.kill = held
        elif cause == "fault":
            inputs.fault = [held, False]
        else:
            inputs.installed = [not held, True]

    pins = []
    for clock in range(3 * 416 + 120):
        change(clock, inputs)
        pins.append((unit.pwm(0), unit.fine(0)))
        step_ahead(unit, inputs, clock, change)
    high = [clock for clock in range(rise - 2, rise + 110) if pins[clock][0]]
    if nth == 1:
        # a stop at the rise edge keeps the channel low and leaves fine_o alone
        assert high == []
        assert {pins[clock][1] for clock in range(rise - 2, rise + 110)} == {13}
    else:
        clocks = min(nth, 100)
        assert high == list(range(rise, rise + clocks))
        fine = 13 if nth > 100 else 0
        assert pins[rise + clocks - 1][1] == fine
        # the code moves only at the edge that starts the last high clock
        assert pins[rise + clocks - 2][1] == 13 and pins[rise + clocks + 5][1] == fine
    # the next period switches as usual
    assert [clock for clock in range(rise + 414, rise + 520) if pins[clock][0]] == list(range(rise + 416, rise + 516))
    assert pins[rise + 515][1] == 13
    assert unit.events.get("hard_last", 0) == (1 if 1 < nth <= 100 else 0)
    assert unit.events.get("stop_at_start", 0) == (1 if nth == 1 else 0)
    assert unit.events.get("hard_at_duty_end", 0) == (1 if nth == 100 else 0)


def run_pins(unit, inputs, clocks, change):
    """Steps the unit and returns pwm_o, pwm_en_o, fine_o and the dither
    accumulator of each channel in every clock."""
    pins = []
    for clock in range(clocks):
        change(clock, inputs)
        pins.append([(unit.pwm(k), unit.enable(k), unit.fine(k), unit.channels[k].acc) for k in range(2)])
        step_ahead(unit, inputs, clock, change)
    return pins


def rise_edge_case(kind):
    """Inputs, a change of the inputs by clock, the channel watched, the clock from which
    its next rise is the one to stop and the model event of that rise."""
    word = (100 << 7) | (13 << 2) | 1
    if kind == "start":
        return pwm_inputs(word, offset=[0, 208]), lambda clock, inputs: None, 0, 700, "stop_at_start"
    if kind == "start_idle":
        def unmask(clock, inputs):
            inputs.mask = [clock >= 700, True]
        return pwm_inputs(word, offset=[0, 208]), unmask, 0, 700, "stop_at_start"
    if kind == "waiting":
        # a raised MIN_OFF just after the fall at 1240 holds the rise of the start at 1249
        def off_time(clock, inputs):
            inputs.min_off = 30 if clock >= 1242 else 10
        return pwm_inputs(65535, offset=[0, 208]), off_time, 0, 1245, "stop_at_waiting_rise"
    mask = [True, kind != "fired_shed"]

    def allon(clock, inputs):
        inputs.allon = 1000 <= clock < 1200
    return pwm_inputs(word, offset=[0, 208], mask=mask), allon, 1 if kind == "fired_shed" else 0, 990, \
        "stop_at_fired_rise"


def apply_stop(inputs, cause, k, held):
    """Holds the cause on channel k of a two-channel unit while held, with the
    discharge low side for kill_lowside."""
    inputs.lowside = [cause == "kill_lowside"] * 2
    if cause.startswith("kill"):
        inputs.kill = held
    elif cause == "fault":
        inputs.fault = [held and j == k for j in range(2)]
    else:
        inputs.installed = [not (held and j == k) for j in range(2)]


@pytest.mark.parametrize("cause", ["kill", "kill_lowside", "fault", "installed"])
@pytest.mark.parametrize("kind", ["start", "start_idle", "waiting", "fired", "fired_shed"])
def test_stop_at_a_rise_edge(kind, cause):
    """PWM timing: a kill, a phase fault or a cleared INSTALLED bit that latches at an
    edge at which the channel would rise (at its period start, of a waiting rise, or of a
    fired channel) keeps pwm_o low at that edge. pwm_en_o does not rise there and fine_o
    holds, from the next edge the override list rules, and the channel stays inactive up
    to its next period start. The start at that edge is the channel's one start of the
    counter cycle and steps the dither accumulator. A twin without the stop shows the edge
    to be a rise."""
    inputs, base, k, since, event = rise_edge_case(kind)
    clocks = 2400
    twin = pwm_model.DpwmUnit(2)
    plain = run_pins(twin, copy.deepcopy(inputs), clocks, base)
    rise = next(c for c in range(since, clocks) if plain[c][k][0] and not plain[c - 1][k][0])
    hold = 3

    def change(clock, inputs):
        base(clock, inputs)
        apply_stop(inputs, cause, k, rise <= clock < rise + hold)
        # an idle channel follows its offset input, which now lies ahead in this counter cycle
        if kind == "start_idle" and clock == rise + 5:
            inputs.offset = [100, 208]

    unit = pwm_model.DpwmUnit(2)
    pins = run_pins(unit, inputs, clocks, change)
    assert pins[:rise] == plain[:rise]
    before = pins[rise - 1][k]
    assert pins[rise][k][:3] == (0, before[1], before[2])
    assert pins[rise][k][3] == plain[rise][k][3]
    assert unit.events.get(event, 0) >= 1 and twin.events.get(event) is None

    # kill: low side only where the discharge holds it, phase fault and removal: tri-state
    lowside = int(cause == "kill_lowside")
    assert [pins[c][k][:2] for c in range(rise + 1, rise + hold + 1)] == [(0, lowside)] * hold

    # inactive up to the next period start, then switching again
    offset = 100 if kind == "start_idle" else [0, 208][k]
    start = next(c for c in range(rise + hold, clocks) if (c - 1) % 416 == offset)
    if kind == "start_idle":
        # the stopped start was the one of this counter cycle, so the moved offset starts none in it
        start += 416
    assert [pins[c][k][:2] for c in range(rise + hold + 1, start + 1)] == [(0, 0)] * (start - rise - hold)
    assert pins[start + 1][k][0] == 1


@pytest.mark.parametrize("cause", ["kill", "kill_lowside", "fault", "installed"])
@pytest.mark.parametrize("word", [0, 10 * 128 - 1])
def test_stop_at_a_start_without_a_pulse(word, cause):
    """PWM timing: a kill, a phase fault or a cleared INSTALLED bit that latches at the
    period start at which an idle channel becomes active without a pulse (a duty word of 0
    or below MIN_ON x 128) keeps pwm_en_o low at that edge. From the next edge the override
    list rules. The start is the channel's one start of the counter cycle and steps the
    dither accumulator, so an offset input moved ahead starts no period in that cycle. A
    twin without the stop raises the enable at that edge."""
    inputs = pwm_inputs(word, offset=[0, 208], mask=[False, True])

    def unmask(clock, inputs):
        inputs.mask = [clock >= 700, True]

    clocks = 2400
    twin = pwm_model.DpwmUnit(2)
    plain = run_pins(twin, copy.deepcopy(inputs), clocks, unmask)
    rise = next(c for c in range(700, clocks) if plain[c][0][1] and not plain[c - 1][0][1])
    assert plain[rise][0][0] == 0 and twin.events.get("stop_at_start_without_pulse") is None
    hold = 3

    def change(clock, inputs):
        unmask(clock, inputs)
        apply_stop(inputs, cause, 0, rise <= clock < rise + hold)
        if clock == rise + 5:
            inputs.offset = [100, 208]

    unit = pwm_model.DpwmUnit(2)
    pins = run_pins(unit, inputs, clocks, change)
    assert pins[:rise] == plain[:rise]
    assert pins[rise][0][:3] == (0, 0, pins[rise - 1][0][2])
    assert pins[rise][0][3] == plain[rise][0][3]
    if word & 3:
        assert pins[rise][0][3] != pins[rise - 1][0][3]
    assert unit.events.get("stop_at_start_without_pulse") == 1

    # kill: low side only where the discharge holds it, phase fault and removal: tri-state
    lowside = int(cause == "kill_lowside")
    assert [pins[c][0][:2] for c in range(rise + 1, rise + hold + 1)] == [(0, lowside)] * hold

    # the stopped start was the one of this counter cycle, so the moved offset starts none in it
    start = next(c for c in range(rise + 416, clocks) if (c - 1) % 416 == 100)
    assert [pins[c][0][:2] for c in range(rise + hold + 1, start + 1)] == [(0, 0)] * (start - rise - hold)
    assert pins[start + 1][0][:2] == (0, 1)


def test_mask_rise_ends_a_raise_at_once():
    """Drop share: the clock in which the count of the mask rises ends the
    raise at once. The add is driven in clock c, the channels see the mask
    in clock c + 1, whose decision uses the plain word, so the pulse, far past
    its 40 clocks of duty, has its last high clock at c + 2."""
    word = 40 << 7
    unit = pwm_model.DpwmUnit(2)
    inputs = pwm_inputs(word, offset=[0, 208], itot=480)
    drop_clock = 3 * 416 + 100
    raised_rise = 4 * 416 + 2
    add_clock = raised_rise + 59

    def change(clock, inputs):
        if clock == drop_clock:
            inputs.mask, inputs.offset = [True, False], [0, 0]
        if clock == add_clock:
            inputs.mask, inputs.offset = [True, True], [0, 208]

    pulses = run_channels(unit, inputs, 6 * 416, change)
    cut = next(pulse for pulse in pulses if pulse[0] == raised_rise)
    assert cut == (raised_rise, add_clock + 2 - raised_rise + 1, 0)


# register file

def test_register_reset_values_follow_the_specification():
    regs = m.RegisterFile()
    assert regs.shadow_value("VID") == 1500
    assert regs.shadow_value("PH_THRESH3") == (400 << 16) | 720
    assert regs.applied.get("OV", "LIMIT") == 1800
    # the applied registers start from bank 0, the one-phase bank
    assert regs.applied.bank().kp == MAP.reset("BANK0_KP")


def test_commit_lands_at_edge0_and_applies_one_update_later():
    c = m.Controller()
    assert c.transfer(True, MAP.addr("VID"), 1000) == (None, False)
    assert c.transfer(True, MAP.addr("COMMIT"), 1) == (None, False)
    assert c.transfer(False, MAP.addr("COMMIT")) == (1, False)
    c.update(0, m.RUN_OFF)
    assert c.landed
    assert c.regs.applied.get("VID", "VID") == 1500
    assert c.transfer(False, MAP.addr("COMMIT")) == (0, False)
    c.update(0, m.RUN_OFF)
    assert not c.landed
    assert c.regs.applied.get("VID", "VID") == 1000


def test_shadow_write_refused_while_pending():
    c = m.Controller()
    vid = MAP.addr("VID")
    c.transfer(True, vid, 1000)
    c.transfer(True, MAP.addr("COMMIT"), 1)
    assert c.transfer(True, vid, 900) == (0, True)
    assert c.transfer(False, vid) == (1000, False)
    # a second commit request is ignored
    assert c.transfer(True, MAP.addr("COMMIT"), 1) == (None, False)
    # a transfer ending at the landing edge is evaluated while still pending
    assert c.transfer(True, vid, 800) == (0, True)
    c.update(0, m.RUN_OFF)
    assert c.transfer(True, vid, 700) == (None, False)


def test_whole_committed_range_refused_while_pending():
    c = m.Controller()
    c.transfer(True, MAP.addr("COMMIT"), 1)
    assert c.transfer(True, MAP.shadow_coef_addr(0, "KP"), 1) == (0, True)
    assert c.transfer(True, 0x7FC, 1) == (0, True)
    assert c.transfer(True, MAP.addr("CTRL"), 1) == (None, False)
    assert c.transfer(True, MAP.log_addr(0), 1) == (None, False)


def test_decode_errors():
    c = m.Controller()
    for address in (0x002, 0x02C, 0x074, 0x0CC, 0x1B0, 0x424, 0x43C, 0x714, 0x880, 0xFFC):
        assert c.transfer(False, address) == (0, True), hex(address)
        assert c.transfer(True, address, 1) == (0, True), hex(address)
    assert c.transfer(False, 0x101)[1]


def test_undefined_bits_read_zero():
    c = m.Controller()
    c.transfer(True, MAP.addr("VID"), 0xFFFFFFFF)
    assert c.transfer(False, MAP.addr("VID"))[0] == 0xFFF
    c.transfer(True, MAP.addr("CTRL"), 0xFFFFFFFF)
    assert c.transfer(False, MAP.addr("CTRL"))[0] == 1


def test_fault_clear_needs_enable_low():
    c = m.Controller()
    cfg = c.regs.applied
    c.prot.run = m.RUN_REGULATE
    c.prot.on_vout(1900, 1500, cfg)
    assert c.prot.on_vout(1900, 1500, cfg) == "OVP"
    ovp = 1 << m.FAULT_BITS["OVP"]
    c.en_pin = True
    c.regs.ctrl = 1
    c.transfer(True, MAP.addr("FAULT"), ovp)
    assert c.prot.faults == ovp
    c.regs.ctrl = 0
    c.transfer(True, MAP.addr("FAULT"), ovp)
    assert c.prot.faults == 0
    assert c.prot.sequence(False, False, False) == m.RUN_OFF


def test_rpr_fault_clears_with_enable_high():
    c = m.Controller()
    c.en_pin = True
    c.regs.ctrl = 1
    rpr = 1 << m.FAULT_BITS["RPR"]
    c.prot.faults = rpr
    c.transfer(True, MAP.addr("FAULT"), rpr)
    assert c.prot.faults == 0


# protection counts

def regulate():
    prot = m.Protection()
    prot.uvlo = False
    prot.run = m.RUN_REGULATE
    return prot, m.RegisterFile().applied


def test_ovp_one_sample_short_does_not_trip():
    prot, cfg = regulate()
    assert prot.on_vout(1801, 1500, cfg) is None
    assert prot.on_vout(1500, 1500, cfg) is None
    assert prot.on_vout(1801, 1500, cfg) is None
    assert prot.on_vout(1801, 1500, cfg) == "OVP"
    assert prot.run == m.RUN_FAULT
    assert prot.discharge
    assert prot.on_vout(199, 0, cfg) is None
    assert not prot.discharge


def test_negative_limit_follows_samples_outside_the_discharge():
    """The negative-limit state follows every current sample from reset,
    also before the OVP latch, and the latch keeps it. A phase last sampled
    below -OCP_NEG starts the discharge tri-stated and comes back on a
    sample above floor(-OCP_NEG/2). A sample at -OCP_NEG is not below it,
    and with an odd OCP_NEG a sample at floor(-OCP_NEG/2) is not above it."""
    prot, _ = regulate()
    words = dict(m.RegisterFile().applied.words)
    words["OCP_NEG"] = 151
    cfg = m.Config(words)
    prot.discharge = True
    assert prot.pwm_enable_mask(0xFF) == 0xFF
    prot.discharge = False

    # before the latch
    prot.on_iph(2, -152, cfg)
    prot.on_iph(5, -151, cfg)
    prot.on_iph(4, -300, cfg)
    prot.on_iph(4, -75, cfg)
    prot.on_iph(2, -100, cfg)
    assert prot.on_vout(1801, 1500, cfg) is None
    assert prot.on_vout(1801, 1500, cfg) == "OVP"
    assert prot.discharge
    assert prot.pwm_enable_mask(0xFF) == 0xFF & ~(1 << 2)

    # during the discharge
    prot.on_iph(2, -76, cfg)
    assert prot.pwm_enable_mask(0xFF) == 0xFF & ~(1 << 2)
    prot.on_iph(2, -75, cfg)
    assert prot.pwm_enable_mask(0xFF) == 0xFF
    prot.on_iph(6, -151, cfg)
    assert prot.pwm_enable_mask(0xFF) == 0xFF
    prot.on_iph(6, -152, cfg)
    assert prot.pwm_enable_mask(0xFF) == 0xFF & ~(1 << 6)
    assert prot.pwm_enable_mask(0xFF & ~(1 << 1)) == 0xFF & ~(1 << 1 | 1 << 6)


def test_uvp_count_minimum_is_two():
    prot, _ = regulate()
    words = dict(m.RegisterFile().applied.words)
    words["UV"] = MAP.put("UV", "COUNT", 0, words["UV"])
    cfg = m.Config(words)
    assert prot.on_vout(1000, 1500, cfg) is None
    assert prot.on_vout(1000, 1500, cfg) == "UVP"


def test_uvp_only_in_regulate():
    prot, cfg = regulate()
    prot.run = m.RUN_SOFT_START
    for _ in range(5):
        assert prot.on_vout(100, 1500, cfg) is None


def test_total_ocp_counts_updates():
    prot, cfg = regulate()
    assert prot.on_update(3201, cfg, 0xFF) is None
    assert prot.on_update(3200, cfg, 0xFF) is None
    assert prot.on_update(3201, cfg, 0xFF) is None
    assert prot.on_update(3201, cfg, 0xFF) == "OCP"


def test_phase_ocp_with_fixed_phases_stops_the_rail():
    prot, cfg = regulate()
    for _ in range(2):
        assert prot.on_iph(3, 441, cfg) is None
    assert prot.on_iph(3, 441, cfg) == "PHASE_OCP"
    assert prot.phase_faults == 1 << 3
    assert prot.faults == 1 << m.FAULT_BITS["PHASE_OCP"]
    assert prot.run == m.RUN_FAULT
    assert prot.shutdown


def test_phase_ocp_with_management_removes_the_phase_only():
    prot, _ = regulate()
    words = dict(m.RegisterFile().applied.words)
    words["PHASE_CFG"] = MAP.put("PHASE_CFG", "MANAGE", 1, words["PHASE_CFG"])
    cfg = m.Config(words)
    for _ in range(3):
        result = prot.on_iph(3, 441, cfg)
    assert result == "PHASE_OCP"
    assert prot.phase_faults == 1 << 3
    assert prot.faults == 0
    assert prot.run == m.RUN_REGULATE


def test_over_temperature_and_warning():
    prot, cfg = regulate()
    prot.run = m.RUN_OFF
    assert prot.on_temp(621, cfg) is None
    assert prot.warn >> m.WARN_BITS["OT"] & 1
    assert prot.on_temp(661, cfg) is None
    assert prot.on_temp(661, cfg) == "OT"


def test_uvlo_hysteresis():
    prot, cfg = regulate()
    prot.uvlo = True
    prot.run = m.RUN_OFF
    prot.on_vin(451, cfg)
    assert prot.uvlo
    prot.on_vin(450, cfg)
    prot.on_vin(451, cfg)
    assert prot.uvlo
    prot.on_vin(451, cfg)
    assert not prot.uvlo
    prot.run = m.RUN_REGULATE
    prot.on_vin(399, cfg)
    assert not prot.uvlo
    prot.on_vin(399, cfg)
    assert prot.uvlo
    assert prot.run == m.RUN_OFF
    assert not prot.faults


def test_power_good_delay():
    prot, cfg = regulate()
    for _ in range(103):
        prot.on_vout(1520, 1500, cfg)
    assert not prot.pgood
    prot.on_vout(1440, 1500, cfg)
    assert prot.pgood
    prot.on_vout(1439, 1500, cfg)
    assert not prot.pgood


def test_sequencer():
    prot, cfg = regulate()
    prot.run = m.RUN_OFF
    prot.uvlo = False
    assert prot.sequence(True, False, False) == m.RUN_SOFT_START
    assert prot.sequence(True, True, False) == m.RUN_REGULATE
    assert prot.sequence(False, True, False) == m.RUN_SOFT_STOP
    assert prot.sequence(False, False, True) == m.RUN_OFF


# adc checks

def test_timeout_minimum_of_two():
    adc = m.AdcChecks()
    words = dict(m.RegisterFile().applied.words)
    words["ADC_CFG"] = MAP.put("ADC_CFG", "TIMEOUT", 0, words["ADC_CFG"])
    cfg = m.Config(words)
    adc.start("VOUT", 100)
    assert adc.expire(102, cfg) == 0
    assert adc.expire(103, cfg) == 1 << m.CAUSE_BITS["VOUT_TMO"]


def test_tag_mismatch_limit():
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    for n in range(4):
        adc.start("IPH", 10 * n, phase=2)
        accepted, warn, causes = adc.valid("IPH", 10 * n + 3, 5, cfg, tag=3)
        assert not accepted
        assert warn == 1 << m.WARN_BITS["TAG"]
        assert bool(causes) == (n == 3)


def test_tag_lost_start_counts_once():
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    adc.start("IPH", 10, phase=1)
    adc.start("IPH", 12, phase=2)
    accepted, warn, causes = adc.valid("IPH", 15, 7, cfg, tag=2)
    assert accepted and causes == 0
    assert warn == 1 << m.WARN_BITS["TAG"]
    assert adc.outstanding["IPH"] == [] and adc.tag_mismatches == 0


def learnt(adc, cfg, latency=3, phase=0):
    """A first sample that answers its own start at edge 0, so the learnt
    latency is known."""
    adc.start("IPH", 0, phase=phase)
    assert adc.valid("IPH", latency, 7, cfg, tag=phase)[0]
    assert adc.latency == latency


def test_tag_lost_starts_reach_limit():
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    limit = cfg.get("ADC_CFG", "TAG_LIMIT")
    learnt(adc, cfg)
    for n in range(1, limit + 2):
        adc.start("IPH", 2 * n, phase=n % 8)
    accepted, warn, causes = adc.valid("IPH", 2 * (limit + 1) + 3, 7, cfg, tag=(limit + 1) % 8)
    assert accepted and adc.last_rule == "timed"
    assert causes == 1 << m.CAUSE_BITS["TAG"]


def test_tag_one_short_of_limit():
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    limit = cfg.get("ADC_CFG", "TAG_LIMIT")
    learnt(adc, cfg)
    for n in range(1, limit + 1):
        adc.start("IPH", 2 * n, phase=n % 8)
    accepted, _, causes = adc.valid("IPH", 2 * limit + 3, 7, cfg, tag=limit % 8)
    assert accepted and causes == 0


def test_unmatched_tag_charges_the_oldest_start():
    # a first sample whose tag names no start is a miss: the oldest start is
    # charged, a later sample of its phase does not answer it, and it leaves
    # at its timeout with no cause
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    adc.start("IPH", 10, phase=4)
    accepted, warn, _ = adc.valid("IPH", 13, 7, cfg, tag=6)
    assert not accepted and warn == 1 << m.WARN_BITS["TAG"] and adc.last_rule == "miss"
    assert adc.outstanding["IPH"] == [(10, 4)] and adc.charged == {10}
    adc.start("IPH", 12, phase=5)
    accepted, warn, _ = adc.valid("IPH", 15, 7, cfg, tag=5)
    assert accepted and warn == 0 and adc.last_rule == "untimed" and adc.latency == 3
    assert adc.tag_warnings == 1 and adc.tag_mismatches == 0
    adc.start("IPH", 14, phase=4)
    accepted, warn, _ = adc.valid("IPH", 16, 7, cfg, tag=4)
    assert accepted and warn == 0 and adc.outstanding["IPH"] == []
    adc.start("IPH", 20, phase=4)
    assert adc.expire(20 + adc.timeout_limit(cfg) + 1, cfg) == 1 << m.CAUSE_BITS["IPH_TMO"]


def test_charged_start_times_out_with_no_cause():
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    adc.start("IPH", 10, phase=4)
    adc.valid("IPH", 13, 7, cfg, tag=6)
    assert adc.expire(10 + adc.timeout_limit(cfg), cfg) == 0
    assert adc.expire(10 + adc.timeout_limit(cfg) + 1, cfg) == 0
    assert adc.outstanding["IPH"] == [] and adc.charged == set()


def test_lost_start_with_one_phase_counts_once():
    # every start carries tag 0; the sample of the next start comes at the
    # learned latency and answers the lost start with its verdict held, and
    # the sample after it passes over one start and counts it
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    adc.start("IPH", 0, phase=0)
    assert adc.valid("IPH", 3, 7, cfg, tag=0)[0] and adc.latency == 3
    adc.start("IPH", 16, phase=0)
    adc.start("IPH", 32, phase=0)
    accepted, warn, causes = adc.valid("IPH", 35, 7, cfg, tag=0)
    assert accepted and warn == 0 and causes == 0 and adc.last_rule == "held"
    assert adc.outstanding["IPH"] == [(32, 0)]
    adc.start("IPH", 48, phase=0)
    accepted, warn, causes = adc.valid("IPH", 51, 7, cfg, tag=0)
    assert accepted and warn == 1 << m.WARN_BITS["TAG"] and causes == 0 and adc.last_rule == "timed"
    assert adc.outstanding["IPH"] == [] and adc.tag_warnings == 1


def test_wrong_tag_naming_next_phase_counts_once():
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    for n in range(3):
        adc.start("IPH", 2 * n, phase=n)
    assert adc.valid("IPH", 3, 7, cfg, tag=0)[0]
    # the sample of phase 1 carries tag 2: a wrong conversion that charges
    # the start at age LAT and leaves it outstanding
    accepted, warn, _ = adc.valid("IPH", 5, 7, cfg, tag=2)
    assert not accepted and warn == 1 << m.WARN_BITS["TAG"] and adc.last_rule == "wrong"
    assert adc.outstanding["IPH"] == [(2, 1), (4, 2)] and adc.charged == {2}
    assert adc.younger == 1 and adc.latency == 3
    # the next sample answers its own start, and the charged start leaves
    # with no count
    accepted, warn, _ = adc.valid("IPH", 7, 7, cfg, tag=2)
    assert accepted and warn == 0 and adc.last_rule == "timed"
    assert adc.outstanding["IPH"] == [] and adc.charged == set()
    assert adc.tag_warnings == 1 and adc.tag_mismatches == 0


def current_run(adc, cfg, latencies, phases):
    """Starts two clocks apart over the given phases, each answered with its
    own tag after its latency; (accepted, warn, causes) of every sample."""
    events = {}
    for n, latency in enumerate(latencies):
        events.setdefault(2 * n, []).append(("start", n % phases))
        events.setdefault(2 * n + latency, []).append(("valid", n % phases))
    results = []
    for edge in sorted(events):
        for kind, phase in sorted(events[edge], key=lambda event: event[0] == "start"):
            if kind == "valid":
                results.append(adc.valid("IPH", edge, 7, cfg, tag=phase))
            else:
                adc.start("IPH", edge, phase=phase)
    return results


def test_latency_rise_answers_older_start():
    # eight phases at 6 clocks, then 8: the start at age 6 has the next phase,
    # so the older start of the tag's phase answers and the latency follows
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    results = current_run(adc, cfg, [6] * 12 + [8] * 20, 8)
    assert all(accepted for accepted, _, _ in results)
    assert all(warn == 0 and causes == 0 for _, warn, causes in results)
    assert adc.latency == 8 and adc.tag_warnings == 0


def test_latency_rise_with_one_phase_counts_lost():
    # one phase: the start at age 6 has the tag's phase and takes the sample,
    # the start before it is lost once, and every later sample goes to the
    # start after its own, so the last one finds no start left
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    results = current_run(adc, cfg, [6] * 12 + [8] * 20, 1)
    assert all(causes == 0 for _, _, causes in results)
    assert adc.tag_warnings == 1 and adc.latency == 6
    assert all(accepted for accepted, _, _ in results[:-1])
    assert results[-1] == (False, 0, 0)


def converter(phases, conversions, latency=3, faults=None, rises=None, counts=None):
    """Starts two clocks apart, round-robin over the given number of phases,
    each answered after the latency in start order, with faults per
    conversion: ("lost",), ("late", clocks), ("tag", tag), a latency change
    from a conversion on in rises, or a new phase count from a conversion on
    in counts. Every sample with the conversion behind it, its own phase,
    the match and the start it answered."""
    faults = faults or {}
    rises = rises or {}
    counts = counts or {}
    round_start = 0
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    events = {}
    due_before = None
    for n in range(conversions):
        latency = rises.get(n, latency)
        if n in counts:
            phases = counts[n]
            round_start = n
        start = 2 * n + 2
        phase = (n - round_start) % phases
        events.setdefault(start, []).append((1, phase, n, phase))
        fault = faults.get(n, ("none",))
        if fault[0] == "lost":
            continue
        due = start + latency + (fault[1] if fault[0] == "late" else 0)
        if due_before is not None:
            due = max(due, due_before + 1)
        due_before = due
        tag = fault[1] if fault[0] == "tag" else phase
        events.setdefault(due, []).append((0, tag, n, phase))
    starts = {}
    samples = []
    for edge in sorted(events):
        for kind, tag, n, phase in sorted(events[edge]):
            if kind == 1:
                adc.start("IPH", edge, phase=phase)
                starts[edge] = n
                continue
            accepted, warn, causes = adc.valid("IPH", edge, 7, cfg, tag=tag)
            samples.append({"n": n, "phase": phase, "tag": tag, "accepted": accepted, "warned": bool(warn),
                            "rule": adc.last_rule, "answered": starts.get(adc.last_answered), "latency": adc.latency,
                            "causes": causes, "mismatches": adc.last_mismatches})
    return adc, samples


def own(sample):
    return sample["accepted"] and sample["answered"] == sample["n"] and sample["tag"] == sample["phase"]


def check_single(samples, fault_at, phases, warnings):
    """The warnings of a single event, and every sample from one round after
    it on its own start."""
    assert sum(sample["warned"] for sample in samples) == warnings, samples
    later = [sample for sample in samples if sample["n"] >= fault_at + phases]
    assert later and all(own(sample) for sample in later), [sample for sample in later if not own(sample)][:3]


@pytest.mark.parametrize("phases", [1, 2, 3, 8])
def test_single_lost_conversion(phases):
    adc, samples = converter(phases, 60, faults={20: ("lost",)})
    following = next(sample for sample in samples if sample["n"] == 21)
    if phases == 1:
        # the next sample answers the lost start and holds its verdict, and
        # the one after it counts the loss
        assert following["rule"] == "held" and following["answered"] == 20 and not following["warned"]
        check_single(samples, 20, 2, 1)
    else:
        assert own(following)
        check_single(samples, 20, phases, 1)
    assert adc.latency == 3 and adc.tag_mismatches == 0


@pytest.mark.parametrize("phases,shift", [(2, 1), (8, 1), (8, 7), (8, 4), (3, 2), (1, 5)])
def test_single_wrong_tag(phases, shift):
    # whatever phase it names, the code is discarded as a wrong conversion
    # and the next sample answers its own start
    adc, samples = converter(phases, 60, faults={20: ("tag", (20 % phases + shift) % 8)})
    check_single(samples, 20, phases, 1)
    wrong = next(sample for sample in samples if sample["n"] == 20)
    assert not wrong["accepted"] and wrong["rule"] == "wrong"
    assert own(next(sample for sample in samples if sample["n"] == 21))
    assert adc.latency == 3 and adc.charged == set()


@pytest.mark.parametrize("phases", [1, 2, 8])
@pytest.mark.parametrize("step", [1, -1, 3])
def test_odd_latency_change_followed_at_once(phases, step):
    adc, samples = converter(phases, 60, latency=5, rises={20: 5 + step})
    check_single(samples, 20, 1, 0)
    assert adc.latency == 5 + step


@pytest.mark.parametrize("phases", [2, 8])
def test_even_rise_confirmed_by_two_samples(phases):
    adc, samples = converter(phases, 60, latency=4, rises={20: 6})
    check_single(samples, 20, 1, 0)
    first, second = (sample for sample in samples if sample["n"] in (20, 21))
    assert first["rule"] == "older" and first["latency"] == 4
    assert second["rule"] == "older" and second["latency"] == 6
    assert adc.latency == 6


def test_even_rise_with_one_phase_taken_as_lost():
    adc, samples = converter(1, 60, latency=4, rises={20: 6})
    holding, settling = (sample for sample in samples if sample["n"] in (20, 21))
    assert holding["rule"] == "held" and own(holding) and not holding["warned"]
    assert settling["answered"] == 22 and settling["warned"] and settling["mismatches"] == 1
    assert sum(sample["warned"] for sample in samples) == 1
    assert adc.latency == 4
    later = [sample for sample in samples if sample["n"] >= 21]
    assert all(sample["accepted"] and sample["answered"] == sample["n"] + 1 for sample in later[:-1])


@pytest.mark.parametrize("phases", [2, 3, 8])
@pytest.mark.parametrize("late", [1, 2, 3, 5])
def test_one_late_conversion(phases, late):
    # a rise of 2m with m not a multiple of the phase count counts nothing
    # and leaves the learnt latency where it was
    if late % 2 == 0 and (late // 2) % phases == 0:
        return
    adc, samples = converter(phases, 60, faults={20: ("late", late)})
    check_single(samples, 20, phases, 0)
    assert adc.latency == 3


@pytest.mark.parametrize("phases,late", [(2, 4), (1, 2), (2, 8), (4, 8)])
def test_late_by_whole_rounds_counts_nothing(phases, late):
    # one conversion late by 2m clocks with m a multiple of the phase count,
    # the ones after it coming back one clock earlier each: no warning, and
    # every sample one round later on its own start
    adc, samples = converter(phases, 60, faults={20: ("late", late)})
    check_single(samples, 20, phases, 0)


@pytest.mark.parametrize("phases,latency,late", [(2, 4, 4), (1, 2, 2), (2, 2, 4), (1, 4, 4)])
def test_late_by_whole_rounds_at_even_latency(phases, latency, late):
    # no start of age 0 answers a sample and the untimed rule may take a
    # charged start, so the catch-up codes land on their own starts
    adc, samples = converter(phases, 60, latency=latency, faults={20: ("late", late)})
    check_single(samples, 20, phases, 0)
    assert adc.latency == latency and not any(sample["causes"] for sample in samples)


@pytest.mark.parametrize("phases,late", [(2, 4), (2, 8), (4, 8)])
def test_late_by_whole_rounds_answers_its_own_start_as_older(phases, late):
    adc, samples = converter(phases, 60, faults={20: ("late", late)})
    sample = next(sample for sample in samples if sample["n"] == 20)
    assert sample["rule"] == "older" and own(sample) and sample["latency"] == 3
    assert adc.latency == 3


@pytest.mark.parametrize("latency,late", [(3, 2), (3, 4), (7, 4), (5, 2), (3, 8)])
def test_late_conversion_with_one_phase_holds_its_verdict(latency, late):
    # the late sample answers its own start and holds its verdict, and the
    # ones after it are untimed and bring LAT back, with nothing counted
    adc, samples = converter(1, 60, latency=latency, faults={20: ("late", late)})
    sample = next(sample for sample in samples if sample["n"] == 20)
    assert sample["rule"] == "held" and own(sample)
    assert not any(sample["warned"] or sample["causes"] for sample in samples)
    assert all(own(sample) for sample in samples) and adc.latency == latency


@pytest.mark.parametrize("lost", [2, 3])
def test_lost_conversions_in_a_row_with_one_phase(lost):
    # the held verdict is settled by the next sample at age LAT, which counts
    # the m starts that it passes over
    faults = {20 + k: ("lost",) for k in range(lost)}
    adc, samples = converter(1, 60, faults=faults)
    holding = next(sample for sample in samples if sample["n"] == 20 + lost)
    settling = next(sample for sample in samples if sample["n"] == 21 + lost)
    assert holding["rule"] == "held" and holding["answered"] == 20 and not holding["warned"]
    assert settling["rule"] == "timed" and own(settling)
    assert settling["warned"] and settling["mismatches"] == lost
    assert sum(sample["warned"] for sample in samples) == 1
    assert all(own(sample) for sample in samples if sample["n"] > 20 + lost)


@pytest.mark.parametrize("phases,rise", [(2, 4), (4, 8), (2, 2)])
def test_even_rise_by_whole_rounds_confirmed_by_two_samples(phases, rise):
    adc, samples = converter(phases, 60, latency=3, rises={20: 3 + rise})
    check_single(samples, 20, 1, 0)
    first, second = (sample for sample in samples if sample["n"] in (20, 21))
    assert first["rule"] == "older" and first["latency"] == 3
    assert second["rule"] == "older" and second["latency"] == 3 + rise


def test_untimed_match_takes_a_charged_start():
    # a miss charges the oldest start; with no uncharged start of the tag's
    # phase the next sample answers the charged one
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    adc.start("IPH", 10, phase=4)
    assert not adc.valid("IPH", 13, 7, cfg, tag=6)[0] and adc.charged == {10}
    accepted, warn, _ = adc.valid("IPH", 15, 7, cfg, tag=4)
    assert accepted and warn == 0 and adc.last_rule == "untimed" and adc.last_answered == 10
    assert adc.latency == 5 and adc.outstanding["IPH"] == [] and adc.charged == set()


@pytest.mark.parametrize("phases", [2, 4])
def test_lost_whole_round_taken_as_late(phases):
    # m lost conversions in a row, m a multiple of the phase count: nothing
    # counted, and every later sample on the start m places before its own
    # with LAT 2m clocks longer
    lost = {20 + k: ("lost",) for k in range(phases)}
    adc, samples = converter(phases, 60, faults=lost)
    assert sum(sample["warned"] for sample in samples) == 0
    assert adc.latency == 3 + 2 * phases
    later = [sample for sample in samples if sample["n"] >= 20 + phases]
    assert later and all(sample["accepted"] and sample["answered"] == sample["n"] - phases for sample in later)


@pytest.mark.parametrize("count,warnings", [(3, 3), (4, 3), (8, 3), (2, 1)])
def test_lost_first_conversion_with_one_phase_then_phases_added(count, warnings):
    adc, samples = converter(1, 80, faults={0: ("lost",)}, counts={20: count})
    assert sum(sample["warned"] for sample in samples) == warnings
    assert not any(sample["causes"] for sample in samples)
    later = [sample for sample in samples if sample["n"] >= 20 + 3 * count]
    assert later
    if count == 2:
        assert adc.latency == 7
        assert all(sample["accepted"] and sample["answered"] == sample["n"] - 2 for sample in later)
    else:
        assert adc.latency == 3 and all(own(sample) for sample in later)


@pytest.mark.parametrize("phases", [2, 3, 8])
def test_lost_first_conversion(phases):
    adc, samples = converter(phases, 40, faults={0: ("lost",)})
    first = samples[0]
    assert first["rule"] == "first" and own(first) and first["warned"]
    check_single(samples, 0, phases, 1)


def test_lost_first_conversion_with_one_phase_counts_nothing():
    adc, samples = converter(1, 40, faults={0: ("lost",)})
    assert sum(sample["warned"] for sample in samples) == 0
    assert adc.latency == 5
    assert all(sample["accepted"] and sample["answered"] == sample["n"] - 1 for sample in samples)


@pytest.mark.parametrize("phases", [2, 3, 8])
def test_first_sample_tag_of_second_start(phases):
    # the first sample answers the second start and the first counts as
    # lost; the second sample is a repeat and the third confirms the latency
    adc, samples = converter(phases, 40, faults={0: ("tag", 1)})
    assert samples[0]["rule"] == "first" and samples[0]["answered"] == 1 and samples[0]["warned"]
    assert samples[1]["rule"] == "repeat" and samples[1]["accepted"] and samples[1]["tag"] == 1
    assert samples[2]["rule"] == "older" and adc.latency == 3
    check_single(samples, 0, phases, 1)


@pytest.mark.parametrize("phases,tag", [(8, 5), (8, 7), (3, 2), (2, 6), (1, 3)])
def test_first_sample_other_wrong_tag(phases, tag):
    adc, samples = converter(phases, 40, faults={0: ("tag", tag)})
    assert samples[0]["rule"] == "miss" and not samples[0]["accepted"] and samples[0]["warned"]
    assert samples[1]["rule"] == "untimed" and own(samples[1])
    check_single(samples, 0, phases, 1)
    assert adc.charged == set()


@pytest.mark.parametrize("phases", [2, 3, 8])
def test_lost_then_tag_of_lost_phase(phases):
    # taken as the lost phase's conversion two clocks late followed by a lost
    # one: the sample answers the older start, the candidate is not
    # confirmed, and the next sample answers its own start
    adc, samples = converter(phases, 60, faults={20: ("lost",), 21: ("tag", 20 % phases)})
    pair = next(sample for sample in samples if sample["n"] == 21)
    assert pair["rule"] == "older" and pair["answered"] == 20 and pair["accepted"]
    assert sum(sample["warned"] for sample in samples) == 1
    assert adc.latency == 3
    assert all(own(sample) for sample in samples if sample["n"] >= 22)


def test_two_wrong_tags_naming_the_next_start():
    # taken as a learnt latency two clocks too long: the younger candidate
    # brings it down, and the next two samples confirm the converter's again
    adc, samples = converter(8, 60, faults={20: ("tag", 21 % 8), 21: ("tag", 22 % 8)})
    assert sum(sample["warned"] for sample in samples) == 2
    assert adc.latency == 3
    assert all(own(sample) for sample in samples if sample["n"] >= 30)


@pytest.mark.parametrize("seed", range(20))
def test_random_single_faults_recover_within_a_round(seed):
    # isolated faults at random: one warning per lost or wrong conversion,
    # none per late one, and every sample one round later on its own start.
    # A conversion late by whole rounds is left to the test above.
    rng = random.Random(seed)
    phases = rng.choice([2, 3, 4, 8])
    faults = {}
    n = 10
    while n < 400:
        kind = rng.choice(["lost", "late", "tag"])
        if kind == "lost":
            faults[n] = ("lost",)
        elif kind == "late":
            late = rng.randrange(1, 7)
            if late % 2 == 0 and (late // 2) % phases == 0:
                late -= 1
            faults[n] = ("late", late)
        else:
            faults[n] = ("tag", (n % phases + rng.randrange(1, 8)) % 8)
        n += rng.randrange(2 * phases + 2, 5 * phases + 8)
    adc, samples = converter(phases, n + 4 * phases, faults=faults)
    marks = sorted(faults)
    for index, at in enumerate(marks):
        end = marks[index + 1] if index + 1 < len(marks) else n
        window = [sample for sample in samples if at <= sample["n"] < end]
        required = 0 if faults[at][0] == "late" else 1
        assert sum(sample["warned"] for sample in window) == required, (phases, at, faults[at], window[:4])
        assert all(own(sample) for sample in window if sample["n"] >= at + phases), (phases, at, faults[at])


def stuck_tag(phases, stuck, value, since=20, until=None):
    return {n: ("tag", value) for n in range(since, until or 200) if n % phases == stuck}


@pytest.mark.parametrize("phases,stuck,value", [(2, 1, 0), (8, 1, 0), (8, 5, 2), (3, 0, 2)])
def test_stuck_tag_raises_cause_within_the_limit_in_rounds(phases, stuck, value):
    # the other phases keep clearing the consecutive count, and the phase
    # count of the stuck phase raises TAG after TAG_LIMIT of its rounds
    limit = m.RegisterFile().applied.get("ADC_CFG", "TAG_LIMIT")
    adc, samples = converter(phases, 200, faults=stuck_tag(phases, stuck, value))
    wrong = [sample for sample in samples if sample["phase"] == stuck and sample["n"] >= 20]
    assert all(not sample["accepted"] and sample["rule"] == "wrong" for sample in wrong)
    raised = [sample["n"] for sample in samples if sample["causes"] & 1 << m.CAUSE_BITS["TAG"]]
    assert raised and raised[0] == wrong[limit - 1]["n"], raised
    # the counts restart, so every further TAG_LIMIT rounds raise it again
    assert raised == [sample["n"] for sample in wrong[limit - 1::limit]]
    assert all(own(sample) for sample in samples if sample["phase"] != stuck)


@pytest.mark.parametrize("phases", [2, 8])
def test_stuck_tag_short_of_the_limit_raises_nothing(phases):
    limit = m.RegisterFile().applied.get("ADC_CFG", "TAG_LIMIT")
    faults = stuck_tag(phases, 1, 0, since=20, until=20 + phases * (limit - 1))
    faults.update(stuck_tag(phases, 1, 0, since=40 + phases * limit, until=40 + phases * (2 * limit - 1)))
    adc, samples = converter(phases, 60 + phases * 3 * limit, faults=faults)
    assert not any(sample["causes"] for sample in samples)
    assert sum(sample["warned"] for sample in samples) == 2 * (limit - 1)


def test_phase_count_of_each_mismatch():
    # a lost start belongs to its own phase, a wrong conversion to the phase
    # of the start at age LAT, and a miss to the phase of the start it
    # charges
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    learnt(adc, cfg)
    adc.start("IPH", 2, phase=1)
    adc.start("IPH", 4, phase=2)
    assert adc.valid("IPH", 7, 7, cfg, tag=2)[0]
    assert adc.phase_mismatches == {1: 1}
    adc.start("IPH", 6, phase=3)
    assert not adc.valid("IPH", 9, 7, cfg, tag=6)[0] and adc.last_rule == "wrong"
    assert adc.phase_mismatches == {1: 1, 3: 1}
    adc.start("IPH", 8, phase=1)
    assert adc.valid("IPH", 11, 7, cfg, tag=1)[0]
    assert adc.phase_mismatches == {3: 1}
    first = m.AdcChecks()
    first.start("IPH", 10, phase=4)
    assert not first.valid("IPH", 13, 7, cfg, tag=6)[0] and first.last_rule == "miss"
    assert first.phase_mismatches == {4: 1}


def test_consecutive_wrong_tags_reach_limit():
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    limit = cfg.get("ADC_CFG", "TAG_LIMIT")
    adc.start("IPH", 0, phase=0)
    assert adc.valid("IPH", 3, 7, cfg, tag=0)[0]
    causes = []
    for n in range(1, limit + 1):
        adc.start("IPH", 2 * n, phase=n % 8)
        causes.append(adc.valid("IPH", 2 * n + 3, 7, cfg, tag=(n + 1) % 8)[2])
    assert causes[:-1] == [0] * (limit - 1)
    assert causes[-1] == 1 << m.CAUSE_BITS["TAG"]
    assert adc.tag_warnings == limit


def test_cross_check_formula_and_rail_skip():
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    # 5e - 2(d - v) = 5*10 - 2*(1500 - 1455) = -40: within 5 x 8
    assert adc.cross_check(10, 1455, 1500, cfg, True) == 0
    assert adc.xchk_fails == 0
    for n in range(7):
        assert adc.cross_check(10, 1454, 1500, cfg, True) == 0
    assert adc.cross_check(255, 0, 1500, cfg, True) == 0
    assert adc.cross_check(10, 1454, 1500, cfg, True) == 1 << m.CAUSE_BITS["XCHECK"]


def test_repetition_off_at_zero():
    adc = m.AdcChecks()
    words = dict(m.RegisterFile().applied.words)
    words["ADC_REPEAT"] = 0
    cfg = m.Config(words)
    for n in range(5):
        adc.start("TEMP", n * 16)
        assert adc.valid("TEMP", n * 16 + 4, 260, cfg)[1] == 0


def test_repetition_warns_only():
    adc = m.AdcChecks()
    words = dict(m.RegisterFile().applied.words)
    words["ADC_REPEAT"] = 3
    cfg = m.Config(words)
    warns = []
    for n in range(5):
        adc.start("TEMP", n * 16)
        warns.append(adc.valid("TEMP", n * 16 + 4, 260, cfg)[1])
    assert warns[:3] == [0, 0, 0]
    # one warning per run of repeats
    assert warns[3:] == [1 << m.WARN_BITS["TEMP_REPEAT"], 0]
    assert adc.causes == 0


def test_rail_and_range_warnings():
    adc = m.AdcChecks()
    cfg = m.RegisterFile().applied
    adc.start("ERR", 0)
    assert adc.valid("ERR", 4, -256, cfg)[1] == 1 << m.WARN_BITS["ERR_RAIL"]
    adc.start("VIN", 0)
    assert adc.valid("VIN", 4, 0, cfg)[1] == 1 << m.WARN_BITS["RANGE"]
    assert adc.valid("VIN", 5, 0, cfg)[0] is False


@pytest.mark.parametrize("name", ["OV", "UV", "OCP", "OCP_PHASE", "OT", "UVLO", "ADC_CFG", "PGOOD"])
def test_applied_fields_decode(name):
    cfg = m.RegisterFile().applied
    assert cfg.word(name) == MAP.reset(name)


# current balance

def balance_config(balance=True, limit=None, gain=None):
    words = dict(m.RegisterFile().applied.words)
    words["PHASE_CFG"] = MAP.put("PHASE_CFG", "BALANCE", int(balance), words["PHASE_CFG"])
    if limit is not None:
        words["BAL"] = MAP.put("BAL", "LIMIT", limit, words["BAL"])
    if gain is not None:
        words["BAL"] = MAP.put("BAL", "GAIN", gain, words["BAL"])
    return m.Config(words)


def test_balance_reset_word_sets_balance():
    assert m.RegisterFile().applied.get("PHASE_CFG", "BALANCE") == 1
    assert MAP.reset("PHASE_CFG") == 0x4FF


def test_balance_clear_passes_command():
    bal = m.Balance()
    cfg = balance_config(balance=False)
    for k in range(8):
        bal.sample(k, 0xFF)
    for _ in range(50):
        bal.update([10 * k for k in range(8)], 0xFF, 8, cfg)
    assert bal.stored == [0] * 8
    assert bal.trimmed(30000, 0xFF, cfg) == [30000] * 8


def test_balance_equal_currents_give_no_trim():
    bal = m.Balance()
    cfg = balance_config()
    for k in range(8):
        bal.sample(k, 0xFF)
    for _ in range(200):
        bal.update([40] * 8, 0xFF, 8, cfg)
    assert bal.f2 == [40 << 8] * 8
    assert bal.stored == [0] * 8


def test_balance_trim_equations():
    bal = m.Balance(2)
    cfg = balance_config(limit=61, gain=4)
    bal.sample(0, 0b11)
    bal.sample(1, 0b11)
    bal.update([100, 0], 0b11, 2, cfg)
    # f1 = x << 4, f2 = f1 >> 4, a = ((100 + 0) * 32768) >> 16 = 50, h = 8
    assert bal.f1 == [1600, 0] and bal.f2 == [100, 0]
    assert bal.stored == [(50 + 8 - 100) >> 4, (50 + 8 - 0) >> 4]
    assert bal.trimmed(10000, 0b11, cfg) == [(10000 * (1024 - 3)) >> 10, (10000 * (1024 + 3)) >> 10]


def test_balance_trim_clamped_and_saturated():
    bal = m.Balance(2)
    cfg = balance_config(limit=63, gain=0)
    bal.stored = [500, -500]
    assert bal.trimmed(65535, 0b11, cfg) == [65535, (65535 * (1024 - 61)) >> 10]
    assert bal.trimmed(65535, 0b01, cfg) == [65535, 65535]


# integrator writers and continuity

def test_recompute_keeps_the_command_with_a_new_kp():
    pid = m.Compensator()
    old = bank(kp=9000, ki=0, kd=0, kaw=0, umax=60000)
    new = bank(kp=20000, ki=0, kd=0, kaw=0, umax=60000)
    pid.integ = 8000 << 16
    before = pid.update(12, old, 16384, 0, 65535, True, 0)
    base = pid.continuity(12, new)
    assert base == pid.uc - ((20000 * 12) << 10) - pid.dstate
    after = pid.update(12, new, 16384, 0, 65535, True, 0, base=base)
    assert after == before and pid.u == pid.uc


def test_recompute_takes_the_clamped_sum_and_new_limits():
    pid = m.Compensator()
    old = bank(kp=9000, ki=0, kd=0, kaw=0, umax=20000)
    pid.integ = 18000 << 16
    pid.update(40, old, 16384, 0, 65535, True, 0)
    assert pid.u > pid.uc == 20000 << 16
    new = bank(kp=9000, ki=0, kd=0, kaw=0, umax=20000, imax=10000)
    assert pid.continuity(40, new) == 10000 << 16
    wide = bank(kp=9000, ki=0, kd=0, kaw=0, umax=20000, imax=131071)
    assert pid.continuity(40, wide) == (20000 << 16) - ((9000 * 40) << 10)


def test_written_base_drops_the_anti_windup_term():
    c = bank(kp=0, kd=0, ki=1000, kaw=16000, umax=1000)
    pid = m.Compensator()
    pid.integ = 5000 << 16
    pid.update(10, c, 16384, 0, 65535, True, 0)
    first = (5000 << 16) + ((1000 * 10) << 2)
    assert pid.s_prev == ((1000 << 16) - first) >> 16 == -4001
    base = 3000 << 16
    pid.update(10, c, 16384, 0, 65535, True, 0, base=base)
    second = base + ((1000 * 10) << 2)
    assert pid.integ == second
    assert pid.s_prev == ((1000 << 16) - second) >> 16 == -2001
    pid.update(10, c, 16384, 0, 65535, True, 0)
    assert pid.integ == second + ((1000 * 10) << 2) + ((16000 * -2001) << 2)


def test_hold_keeps_integrator_and_derivative():
    c = bank(kaw=1638)
    pid = m.Compensator()
    pid.integ = 3000 << 16
    pid.update(20, c, 16384, 0, 65535, True, 0)
    integ, dstate = pid.integ, pid.dstate
    pid.update(90, c, 16384, 0, 65535, True, 0, hold=True)
    assert pid.integ == integ and pid.dstate == dstate and pid.e_prev == 90
    assert pid.u == ((c.kp * 90) << 10) + integ + dstate
    pid.update(90, c, 16384, 0, 65535, False, 100, hold=True)
    assert pid.integ == 100 << 16 and pid.dstate == 0


def regulating_controller(updates=3):
    c = m.Controller()
    for _ in range(updates):
        c.update(0, m.RUN_REGULATE)
    return c


def test_commit_of_new_kp_is_continuous_in_the_controller():
    c = regulating_controller()
    c.vin_sample(600)
    # let the reference land first, because the windup guard cuts every
    # integral step of the ramp
    vid = c.regs.applied.get("VID", "VID")
    while not c.ref.at_target(vid):
        c.update(0, m.RUN_REGULATE)
    # let the derivative state of the step decay, so the recompute stays
    # inside the integrator limits
    for _ in range(150):
        c.update(6, m.RUN_REGULATE)
    c.transfer(True, MAP.bank_addr(7, "KP"), 4000)
    c.transfer(True, MAP.addr("COMMIT"), 1)
    duties = []
    writers = []
    for _ in range(4):
        duties.append(c.update(6, m.RUN_REGULATE))
        writers.append(c.writer)
    # lands on the first, recomputes for the second, which applies the new Kp
    assert writers == ["accumulate", "recompute", "accumulate", "accumulate"]
    assert not c.marked
    assert c.regs.applied.bank().kp == 4000
    ki_step = ((c.regs.applied.bank().ki * 6) << 2) >> 14
    steps = [after - before for before, after in zip(duties, duties[1:])]
    assert all(0 <= step <= ki_step + 4 for step in steps), duties


def test_bank_change_selects_the_announced_set():
    c = m.Controller()
    for bank_index, kp in ((7, 2000), (6, 40000)):
        c.transfer(True, MAP.bank_addr(bank_index, "KP"), kp)
    c.transfer(True, MAP.addr("COMMIT"), 1)
    for _ in range(4):
        c.update(0, m.RUN_OFF)
    assert c.phmgr.count == 8 and c.regs.applied.bank().kp == 2000
    c.prot.phase_faults = 0x80
    c.phase_fault_edges[7] = 0
    c.update(0, m.RUN_OFF)
    assert c.phase_rule == "fixed" and c.recompute_pending
    assert c.regs.applied.bank().kp == 2000
    c.update(0, m.RUN_OFF)
    assert c.phmgr.count == 7 and c.regs.applied.bank().kp == 40000


# transient engine

def tre_config(**words):
    regs = m.RegisterFile()
    named = dict(regs.applied.words)
    named.update(regs.applied_bank)
    named["TRE_CFG"] = MAP.put("TRE_CFG", "EN", 1, MAP.reset("TRE_CFG")) | (5 << 24)
    named.update(words)
    return m.Config(named)


def run_tre(errors, itots, cfg, start_edge=1000):
    tre = m.TransientEngine()
    results = []
    integ = 7000 << 16
    for index, (e, itot) in enumerate(zip(errors, itots)):
        edge = start_edge + 16 * index
        hold, handback = tre.sample_edge0(edge)
        preset = tre.edge1(index, edge, e, itot, cfg, m.RUN_REGULATE, hold, handback, integ)
        results.append((hold, handback, preset))
    return tre, results


def test_apply_by_level_exits_and_hands_back_with_preset():
    cfg = tre_config()
    errors = [0, 0, 50, 60, 30, 5, 0, 0]
    itots = [100, 100, 100, 300, 500, 600, 600, 600]
    tre, results = run_tre(errors, itots, cfg)
    holds = [hold for hold, _, _ in results]
    handbacks = [handback for _, handback, _ in results]
    # starts on update 2, held on 3 to 5 (exit at edge 1 of update 5), hand-back on 6
    assert holds == [False, False, False, True, True, True, False, False]
    assert handbacks == [False] * 6 + [True, False]
    total = (300 - 100) + (500 - 100) + (600 - 100)
    average = (total * ((2 * 65536 + 3) // 6)) >> 16
    assert results[6][2] == (7000 << 16) + ((average * 5) << 8)
    assert tre.events[0][:4] == ("start", 2, 1032, "on")


def test_override_times_out_after_its_clocks():
    cfg = tre_config(TRE_TIME=(100 << 16) | 40)
    errors = [0, 0, 200, 200, 200, 200, 200, 200]
    tre, results = run_tre(errors, [0] * 8, cfg)
    # high in clocks 1033 to 1072, so updates 3 and 4 hold and 5 hands back
    assert [hold for hold, _, _ in results] == [False, False, False, True, True, False, False, False]
    assert results[5][1] and results[5][2] == 7000 << 16


def test_release_by_slope_and_blanking():
    cfg = tre_config(TRE_CFG=MAP.put("TRE_CFG", "EN", 1, 3))
    errors = [0, 20, 5, -10, 0, 0, -50, -50, -50, -50]
    tre, results = run_tre(errors, [80] * 10, cfg)
    starts = [event for event in tre.events if event[0] == "start"]
    assert starts[0][1:4] == (3, 1048, "off")
    # a slope start lasts at least until edge 1 of the next update, which exits
    assert [hold for hold, _, _ in results][:6] == [False, False, False, False, True, False]
    assert results[5][1]
    # blanking of three updates after the hand-back on update 5
    assert len(starts) == 2 and starts[1][1] == 9


def test_held_level_restarts_only_after_its_exit_level():
    enabled = MAP.put("TRE_CFG", "EN", 1, MAP.put("TRE_CFG", "BLANK", 1, MAP.reset("TRE_CFG")))
    no_slope = MAP.put("TRE_APPLY", "SLOPE", 511, MAP.reset("TRE_APPLY"))
    no_release_slope = MAP.put("TRE_RELEASE", "SLOPE", 511, MAP.reset("TRE_RELEASE"))
    cfg = tre_config(TRE_CFG=enabled, TRE_APPLY=no_slope, TRE_RELEASE=no_release_slope, TRE_TIME=(100 << 16) | 16)
    errors = [0, 0] + [200] * 8 + [9, 200, 200, 200, 8, 200, 200]
    tre, _ = run_tre(errors, [0] * len(errors), cfg)
    starts = [event[1] for event in tre.events if event[0] == "start"]
    # 9 is outside the exit level of 8 and keeps the level disarmed, 8 re-arms it
    assert starts == [2, 15]


def test_no_detection_outside_regulate_or_disabled():
    cfg = tre_config(TRE_CFG=MAP.reset("TRE_CFG") & ~(1 << 16))
    tre, results = run_tre([0, 0, 200, 200], [0] * 4, cfg)
    assert not tre.events
    tre = m.TransientEngine()
    enabled = tre_config()
    for index, e in enumerate((0, 0, 200, 200)):
        tre.edge1(index, 16 * index, e, 0, enabled, m.RUN_SOFT_START, False, False, 0)
    assert not tre.events


def test_recompute_base_under_hold_leaves_out_the_integral_step():
    c = bank(kaw=1638)
    pid = m.Compensator()
    pid.integ = 4000 << 16
    pid.update(30, c, 16384, 0, 65535, True, 0)
    dstate = pid.dstate
    base = pid.continuity(30, bank(kp=9000, kaw=1638))
    pid.update(60, c, 16384, 0, 65535, True, 0, base=base, hold=True)
    assert pid.integ == m.clamp(base, c.imin << 16, c.imax << 16)
    assert pid.dstate == dstate


def test_registers_of_left_out_units_read_zero():
    minimal = m.Controller(has_rpr=False, has_tre=False)
    for name in ("TRE_CFG", "TRE_TIME", "RPR_CFG", "RPR_GUARD"):
        assert minimal.transfer(False, MAP.addr(name)) == (0, False)
        minimal.transfer(True, MAP.addr(name), 0x12345)
        assert minimal.transfer(False, MAP.addr(name)) == (0, False)
    default = m.Controller()
    assert default.transfer(False, MAP.addr("TRE_TIME")) == (MAP.reset("TRE_TIME"), False)


# refused commits and held bank switches

def test_commit_refused_on_minimum_times():
    """A commit whose MIN_ON + MIN_OFF exceeds the period is refused at its
    landing edge, and the shadow set reads the active set again; equal to
    the period is accepted."""
    regs = m.RegisterFile()
    names = regs.names
    regs.shadow_write(names["PWM_MIN"], 0xD1D0)
    regs.go()
    regs.end_edge()
    assert not regs.edge0(0)
    assert regs.refused == ["minimum times"] and not regs.pending and not regs.waiting
    assert regs.shadow == regs.active and regs.active[names["PWM_MIN"]] == MAP.reset("PWM_MIN")
    regs.shadow_write(names["PWM_MIN"], 0xD0D0)
    regs.go()
    regs.end_edge()
    assert regs.edge0(0) and regs.active[names["PWM_MIN"]] == 0xD0D0


def test_commit_refused_on_shadow_parity():
    """An upset shadow word while a write waits refuses the commit and
    discards every shadow write since the last landing."""
    regs = m.RegisterFile()
    regs.shadow_write(regs.names["VID"], 1600)
    regs.parity_error = True
    regs.go()
    regs.end_edge()
    assert not regs.edge0(0) and regs.refused == ["parity"]
    assert regs.shadow_value("VID") == MAP.reset("VID") and not regs.parity_error


def switch_records(controller, first=1, last=12, spacing=16):
    """Edge 0, count, applied bank and regs_bank_hold after each update, with
    the fixed set of eight phases."""
    records = []
    for k in range(first, last + 1):
        controller.update(0, m.RUN_OFF, edge=spacing * k)
        records.append((spacing * k, controller.phmgr.count, controller.regs.bank_select, controller.bank_hold))
    return records


def first_edge(records, column, value):
    return next(record[0] for record in records if record[column] == value)


@pytest.mark.parametrize("has_rpr, landing", [(True, 64), (False, 48)])
def test_count_waits_with_put_off_bank_switch(has_rpr, landing):
    """The set staged at edge 16 is put off at edge 18, which restarts the scrub
    pass at set 8. The rewrite comes 14 (minimal build 9) words and 3 clocks
    later, the first edge 2 at least 18 (13) clocks after 18 makes the switch,
    and count and bank land together at the edge 0 after it."""
    c = m.Controller(has_rpr=has_rpr, has_tre=has_rpr)
    c.regs.differing = [(1 + 7, 0, 1000)]
    records = switch_records(c)
    assert records[0][3], records
    assert first_edge(records, 1, 8) == first_edge(records, 2, 7) == landing, records
    assert not any(hold for edge, _, _, hold in records if edge >= landing - 16), records


@pytest.mark.parametrize("spacing, landing, late", [(9, 36, 2), (17, 68, 2), (23, 69, 1)])
def test_put_off_wait_over_the_update_spacing(spacing, landing, late):
    """At most two updates late in the default build: the edge 2 that makes the
    switch is the first at least 18 clocks after the put-off one."""
    c = m.Controller()
    c.regs.differing = [(1 + 7, 0, 1000)]
    records = switch_records(c, spacing=spacing)
    assert records[0][3], records
    assert first_edge(records, 1, 8) == first_edge(records, 2, 7) == landing, records
    assert (landing - 2 * spacing) // spacing == late


def test_bank_switch_waits_for_a_later_upset():
    """An upset after the restart is left to its own repair edge, because a
    second put-off to the same set does not restart the pass again."""
    c = m.Controller()
    c.regs.differing = [(1 + 7, 0, 1000), (1 + 7, 20, 170)]
    records = switch_records(c)
    assert first_edge(records, 1, 8) == first_edge(records, 2, 7) == 192, records
    assert [hold for edge, _, _, hold in records if edge < 176] == [True] * 10, records


def test_commit_ends_the_wait():
    """A commit that lands loads both copies, and its next edge 2 makes the
    switch."""
    c = m.Controller()
    c.regs.differing = [(1 + 7, 0, 1000), (1 + 7, 20, 1000)]
    records = switch_records(c, 1, 3)
    assert records[-1][3] and c.phmgr.count == 0
    c.regs.shadow_write(c.regs.names["VID"], 1600)
    c.regs.go()
    c.regs.end_edge()
    records += switch_records(c, 4, 6)
    # the commit lands at edge 64 and its edge 2 makes the switch
    assert not records[3][3], records
    assert first_edge(records, 1, 8) == first_edge(records, 2, 7) == 80, records


def fixed_phases(installed, faulted=0, hold=False):
    inputs = phase_inputs(run=m.RUN_OFF, faulted=faulted, PHASE_CFG=managed(installed=installed))
    inputs.bank_hold = hold
    return inputs


def test_fault_set_waits_with_its_bank_switch():
    """A set staged for a fault waits like any other, and a waiting set is
    withdrawn when a phase of the mask or of the set leaves H."""
    pm = m.PhaseManager(8)
    pm.edge0(fixed_phases(0b0011))
    pm.edge0(fixed_phases(0b0011))
    assert pm.slots == [0, 1]
    assert pm.edge0(fixed_phases(0b0111)) == "fixed" and pm.bank == 3 and not pm.staged_fault
    assert pm.edge0(fixed_phases(0b0111, hold=True)) is None and pm.count == 2 and pm.staged == [0, 1, 2]

    # phase 0 of the mask faults: withdrawn, and the fixed rule stages for the fault
    assert pm.edge0(fixed_phases(0b0111, 0b0001, True)) == "fixed"
    assert pm.staged == [1, 2] and pm.staged_fault and pm.bank == 2 and pm.slots == [0, 1]
    assert pm.edge0(fixed_phases(0b0111, 0b0001, True)) is None and pm.slots == [0, 1]

    # phase 1 of the staged set faults too: withdrawn and staged again
    assert pm.edge0(fixed_phases(0b0111, 0b0011, True)) == "fixed"
    assert pm.staged == [2] and pm.staged_fault and pm.bank == 1
    assert pm.edge0(fixed_phases(0b0111, 0b0011, True)) is None and pm.count == 2
    assert pm.edge0(fixed_phases(0b0111, 0b0011)) == "present" and pm.slots == [2] and pm.bank == 1


def test_set_outside_the_mask_faults_during_the_wait():
    pm = m.PhaseManager(8)
    pm.edge0(fixed_phases(0b0011))
    pm.edge0(fixed_phases(0b0011))
    pm.edge0(fixed_phases(0b0111))
    assert pm.edge0(fixed_phases(0b0111, 0b0100, True)) == "withdraw"
    assert pm.staged is None and pm.bank == 2 and pm.slots == [0, 1]


def managed_two_of_four():
    """Two phases presented, four installed, and an add of phase 2 at 100 A
    waiting for its bank switch."""
    pm = m.PhaseManager(8)
    pm.edge0(fixed_phases(0b0011))
    pm.edge0(fixed_phases(0b0011))
    inputs = phase_inputs(PHASE_CFG=managed(installed=0b1111), PH_TIMING=(20833 << 16) | 2)
    settle_filter(pm, 100.0)
    rules = [pm.edge0(inputs) for _ in range(3)]
    assert rules == [None, None, "add"] and pm.staged == [0, 1, 2], rules
    inputs.bank_hold = True
    assert pm.edge0(inputs) is None and pm.staged == [0, 1, 2]
    return pm, inputs


def test_override_or_all_in_withdraws_a_waiting_move():
    pm, inputs = managed_two_of_four()
    inputs.tre_active = True
    assert pm.edge0(inputs) == "withdraw" and pm.staged is None and pm.bank == 2 and pm.count == 2

    pm, inputs = managed_two_of_four()
    pm.all_in_request()
    assert pm.edge0(inputs) == "all-in" and pm.staged == [0, 1, 2, 3] and pm.bank == 4
    assert not pm.request and not pm.staged_fault
    # the all-in set waits for its own switch, also during the override
    inputs.tre_active = True
    assert pm.edge0(inputs) is None and pm.staged == [0, 1, 2, 3]
    inputs.bank_hold = False
    assert pm.edge0(inputs) == "present" and pm.slots == [0, 1, 2, 3]


def test_waiting_set_of_every_healthy_phase_stays():
    pm, inputs = managed_two_of_four()
    pm.staged = [0, 1, 2, 3]
    pm.bank = 4
    inputs.tre_active = True
    pm.all_in_request()
    assert pm.edge0(inputs) is None and pm.staged == [0, 1, 2, 3] and pm.request


# protection edge by edge

def protection_edges(fields=None):
    regs = m.RegisterFile()
    for (register, name), value in (fields or {}).items():
        address = MAP.addr(register)
        regs.shadow_write(address, MAP.put(register, name, value, regs.shadow[address]))
    regs.pending = True
    regs.edge0(0)
    regs.edge0(0)
    model = m.ProtectionEdges(regs.applied)
    model.prot.uvlo = False
    model.follow(m.RUN_SOFT_START, True)
    model.follow(m.RUN_REGULATE, True)
    return model


def test_edges_ovp_hiccup_restart_and_retry():
    model = protection_edges({("FAULT_MODE", "OVP"): 1, ("HICCUP", "WAIT"): 1,
                               ("HICCUP", "RETRIES"): 1, ("OV", "COUNT"): 1})
    assert model.edge({"vout": (1801, 1500)}, enable=True) == (1, 0)
    assert model.run == m.RUN_HICCUP and model.prot.discharge
    # the wait needs one strobe in an earlier clock and a low Vout sample
    model.edge(registered={"vout": 1500}, enable=True, strobe=True)
    assert model.run == m.RUN_HICCUP
    model.edge(enable=True)
    assert model.run == m.RUN_SOFT_START and model.count == 1 and model.faults == 0
    assert model.warn_pulse == 1 << m.PROT_WARN_RESTART
    assert not model.prot.discharge
    new, _ = model.edge({"vout": (1801, 1500)}, enable=True)
    assert new == 1 | 1 << m.FAULT_BITS["RETRY"] and model.run == m.RUN_FAULT


def test_edges_counts_held_outside_their_states():
    model = protection_edges({("OV", "COUNT"): 3, ("UV", "COUNT"): 2})
    model.edge({"vout": (1801, 1500)}, enable=True)
    model.edge({"vout": (1801, 1500)}, enable=True)
    assert model.follow(m.RUN_SOFT_STOP, False)
    assert model.follow(m.RUN_OFF, False)
    model.edge(enable=False)
    assert model.prot.ov_count == 0
    assert model.follow(m.RUN_SOFT_START, True)
    assert model.edge({"vout": (1801, 1500)}, enable=True) == (0, 0)


def test_edges_clear_rules_and_refused_moves():
    model = protection_edges()
    model.edge({"temp": 700}, enable=True)
    assert model.warn_pulse == 1 << m.PROT_WARN_OT
    assert model.edge({"temp": 700}, enable=True)[0] == 1 << m.FAULT_BITS["OT"]
    assert model.warn_pulse == 0
    assert model.run == m.RUN_FAULT
    ot = 1 << m.FAULT_BITS["OT"]
    model.edge(clears=[(ot, 0, True)], enable=True)
    assert model.faults == ot
    assert not model.follow(m.RUN_SOFT_START, True)
    # a bit set again at the edge of its clear stays set and gives no event
    assert model.edge({"temp": 700}, clears=[(ot, 0, False)]) == (0, 0) and model.faults == ot
    model.edge({"temp": 300}, clears=[(ot, 0, False)])
    assert model.faults == 0 and model.run == m.RUN_OFF
    assert model.may_start(True) and not model.may_start(False)


def test_edges_power_good_needs_regulate_before_the_sample():
    model = protection_edges({("PGOOD", "DELAY"): 1})
    model.edge({"vout": (1500, 1500)}, enable=True)
    assert not model.prot.pgood
    model.edge({"vout": (1500, 1500)}, enable=True)
    assert model.prot.pgood


def test_edges_power_good_skips_the_sample_of_the_entry_edge():
    model = protection_edges({("PGOOD", "DELAY"): 2})
    assert model.follow(m.RUN_SOFT_STOP, False) and model.follow(m.RUN_OFF, False)
    assert model.follow(m.RUN_SOFT_START, True)
    model.edge(enable=True)
    model.edge(enable=True)

    # sampled at the edge at which SOFT_START becomes REGULATE
    model.edge(registered={"vout": 1500}, enable=True)
    assert model.follow(m.RUN_REGULATE, True)
    model.edge({"vout": (1500, 1500)}, enable=True)
    assert model.prot.pg_count == 0

    rises = []
    for sample in range(2):
        for _ in range(15):
            model.edge(enable=True)
        model.edge({"vout": (1530, 1500)}, enable=True)
        rises.append(model.prot.pgood)
    assert rises == [False, True]


def test_edges_fault_pin_follows_fault():
    model = protection_edges({("OT", "COUNT"): 2})
    ot = 1 << m.FAULT_BITS["OT"]
    adc = 1 << m.FAULT_BITS["ADC"]
    pins = []

    def edge(**inputs):
        model.edge(enable=False, **inputs)
        pins.append((model.faults, model.fault_n))

    edge(judged={"temp": 700})
    edge(judged={"temp": 700})
    edge()
    # an all-clear at the edge at which another bit latches
    edge(judged={"adc": True}, clears=[(0x7FF, 0, False)])
    edge()
    edge(clears=[(0x7FF, 0, False)])
    edge()
    assert pins == [(0, True), (ot, False), (ot, False), (adc, False), (adc, False), (0, True), (0, True)]


def test_output_stage_and_selection_helpers():
    assert m.output_duty(100 << 16, 0, 50, 16384, 0, 65535) == 50
    assert m.output_duty(100 << 16, 200, 50, 16384, 0, 65535) == 50
    assert m.output_duty(100 << 16, 0, 1000, 16384, 200, 60) == 60
    assert m.next_selection(True, 3, 3, False) == (m.LOCK_SET, True)
    assert m.next_selection(False, 3, 3, False) == (3, False)
    assert m.next_selection(False, 3, 3, True) == (3, True)
    assert m.commit_lands(True, False) and not m.commit_lands(True, True) and not m.commit_lands(False, False)
    assert [m.slot_offset(slot, 3, 300) for slot in range(3)] == [0, 100, 200]


def test_error_majority():
    assert m.error_majority(-256, 0, 0) == 0
    assert m.error_majority(128, 0, 128) == 128
    assert m.error_majority(-1, -2, 1) == -1
    assert m.error_majority(0b101010101, 0b010101010, 0b111100000) == 0b111100000 - (1 << 9)


@pytest.mark.parametrize("has_rpr,starts", [(True, []), (False, ["on"])])
def test_main_capture_upset_and_the_transient_engine(has_rpr, starts):
    """An upset of the main's error capture between edge 0 and edge 1 moves
    the main's previous error, and the transient engine detects on the
    majority with the two channel captures, which the minimal set of units
    does not have."""
    c = m.Controller(has_rpr=has_rpr)
    address = MAP.addr("TRE_CFG")
    c.regs.shadow_write(address, MAP.put("TRE_CFG", "EN", 1, MAP.reset("TRE_CFG")))
    c.regs.pending = True
    edges = [1000 + 16 * index for index in range(8)]
    c.capture_flips[edges[6]] = 1 << 7
    for edge in edges:
        c.update(0, m.RUN_REGULATE, edge=edge)
        if edge == edges[6]:
            assert c.pid.e_prev == 128
    assert [event[3] for event in c.tre.events if event[0] == "start"] == starts
