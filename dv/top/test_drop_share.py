import cocotb

import evr_model
from evr_env import Env, bring_up, commit, fast_reader
from pins import PulseMonitor
from plant_rig import write_result
from top_checks import MAP

BENCH = "drop_share"
MAKE_TARGET = f"make test BENCH={BENCH}"
FRAME = 16
PERIOD = MAP.reset("PWM_PERIOD") & 0x1FF
MIN_ON = MAP.get("PWM_MIN", "MIN_ON", MAP.reset("PWM_MIN"))
MIN_OFF = MAP.get("PWM_MIN", "MIN_OFF", MAP.reset("PWM_MIN"))
INDUCTANCE = MAP.reset("PWM_PERIOD") >> 16 & 0x3FF
VIN_CODE = 600
# the command of 0.75 V from 12 V, held by a zero error
START_DUTY = 3328
# one fine step of dither carry on top of the word
DITHER = 4
# per-phase current codes: 12.5 A holds two phases, 9 A drops to one
HOLD_CURRENT = 100
LOW_CURRENT = 72


def phase_cfg(installed, manage=0, rotate=0, balance=1):
    word = MAP.put("PHASE_CFG", "INSTALLED", installed, MAP.reset("PHASE_CFG"))
    word = MAP.put("PHASE_CFG", "MANAGE", manage, word)
    word = MAP.put("PHASE_CFG", "ROTATE", rotate, word)
    return MAP.put("PHASE_CFG", "BALANCE", balance, word)


def net(dut, name, inner):
    handle = getattr(dut, name, None)
    if handle is None:
        handle = getattr(dut.u_phmgr, inner)
    return fast_reader(handle)


class PinRecord:
    """Every pulse with its fine code, and the presented set of the phase
    manager, per clock."""

    def __init__(self, env):
        self.monitor = PulseMonitor(env.phases)
        self.fine = fast_reader(env.dut.fine_o)
        self.mask = net(env.dut, "phmgr_mask", "phmgr_mask_o")
        self.offset = net(env.dut, "phmgr_offset", "phmgr_offset_o")
        self.sets = []
        self.actions = []

    def __call__(self, env, clock):
        self.monitor.sample(clock, env.pwm or 0, env.pwm_en or 0, self.fine() or 0)
        mask, offset = self.mask(), self.offset()
        if not self.sets or self.sets[-1][1:] != (mask, offset):
            self.sets.append((clock, mask, offset))
            for action in list(self.actions):
                if action(env, clock, mask):
                    self.actions.remove(action)

    def offsets(self, word):
        return [word >> (9 * k) & 0x1FF for k in range(8)]

    def set_before(self, clock):
        return [entry for entry in self.sets if entry[0] < clock][-1]

    def changes(self, since):
        return [(clock, mask, self.offsets(offset)) for clock, mask, offset in self.sets if clock >= since]

    def pulses(self, phase, since, until=None):
        return [pulse for pulse in self.monitor.pulses[phase]
                if pulse.rise >= since and (until is None or pulse.rise <= until)]


def on_units(pulse):
    """On-time in duty LSB: 128 per clock high, 4 per fine step."""
    return (pulse.fall - pulse.rise) * 128 + pulse.fine * 4


def duty_before(env, phase, clock):
    words = [duties[phase] for when, duties in env.phase_commands if when < clock and duties is not None]
    return words[-1]


def within(seen, word):
    return word & ~3 <= seen <= (word & ~3) + DITHER


async def scripted(dut, installed, currents, writes=(), manage=0, rotate=0, balance=1):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    env.vin_code = VIN_CODE
    env.iph_codes = list(currents)
    record = PinRecord(env)
    env.hooks.append(record)
    await env.start()
    await env.release_resets()
    await bring_up(env, [
        (MAP.addr("ADC_CFG"), MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG"))),
        (MAP.addr("PHASE_CFG"), phase_cfg(installed, manage, rotate, balance)),
    ] + list(writes))
    await walk_to_duty(env)
    return env, record


async def walk_to_duty(env, duty=START_DUTY):
    """A positive error walks the integrator up to the command, then the
    error stays 0 and the command holds."""
    def reached():
        return bool(env.commands) and (env.commands[-1][2] or 0) >= duty << 16
    env.err_default = lambda env: 0 if reached() else 20
    await env.until(reached, FRAME * 2000, "the integrator at the command")
    env.err_default = lambda env: 0
    # the derivative state decays by ALPHA per update after the error step
    await env.clocks(FRAME * 250)


def presented_drop(record, since, before, after):
    """The first present after since that takes the count from before to after:
    (clock, old mask, new mask, old offsets, new offsets)."""
    previous = record.set_before(since + 1)
    for clock, mask, offset in record.sets:
        if clock <= since:
            continue
        if bin(previous[1]).count("1") == before and bin(mask).count("1") == after:
            return clock, previous[1], mask, record.offsets(previous[2]), record.offsets(offset)
        previous = (clock, mask, offset)
    return None


def expected_raise(env, before, after, kept, drop, itot, dmax):
    clock, old_mask, new_mask, old_offsets, new_offsets = drop
    duty = duty_before(env, kept, clock + 3)
    raise_fine = evr_model.drop_share_raise(before, after, itot, VIN_CODE, INDUCTANCE, duty, old_offsets[kept],
                                            new_offsets[kept], PERIOD)
    word = evr_model.raised_word(duty, raise_fine, dmax)
    length = PERIOD + min(new_offsets[kept], PERIOD - 1) - min(old_offsets[kept], PERIOD - 1)
    return duty, raise_fine, word, evr_model.pulse_on_time(word, length, MIN_ON, MIN_OFF), length


@cocotb.test()
async def test_dr36_eight_to_one_stretch(dut):
    """DR-36: INSTALLED committed from all eight phases to phase 3 with
    MANAGE clear. Phase 3 moves from slot 3 (offset 156) to slot 0, so its
    raised period lasts 260 clocks, and its pulse is the model's raised word:
    the share for 7/8 of the total current plus the duty word scaled by
    260/416. The next pulse is the plain duty word again."""
    current = 40
    env, record = await scripted(dut, 0xFF, [current] * 8)
    since = env.clock
    await commit(env, [(MAP.addr("PHASE_CFG"), phase_cfg(0x08))])
    await env.clocks(PERIOD * 3)
    drop = presented_drop(record, since, 8, 1)
    assert drop is not None, f"no present from 8 phases to 1: {record.changes(since)}"
    dmax = MAP.get("DUTY_LIMIT", "DMAX", MAP.reset("DUTY_LIMIT"))
    duty, raise_fine, word, on_time, length = expected_raise(env, 8, 1, 3, drop, 8 * current, dmax)
    pulses = record.pulses(3, drop[0] + 1)
    figures = {
        "make_target": MAKE_TARGET, "drop_clock": drop[0], "offsets_before": drop[3], "offsets_after": drop[4],
        "duty": duty, "raise_fine": raise_fine, "raised_word": word, "period_clocks": length,
        "expected_on_units": on_time, "seen_on_units": [on_units(pulse) for pulse in pulses[:3]],
    }
    write_result(BENCH, "dr36", figures)
    dut._log.info(f"DR-36: {figures}")
    assert drop[3][3] == 156 and drop[4][3] == 0, f"offsets of phase 3: {drop[3][3]} to {drop[4][3]}"
    assert len(pulses) >= 2, f"phase 3 pulses after the drop: {pulses}"
    assert within(on_units(pulses[0]), on_time), \
        f"raised pulse {pulses[0]} is {on_units(pulses[0])} duty LSB, model {on_time} (duty {duty}, R {raise_fine})"
    assert within(on_units(pulses[1]), duty), f"pulse after the raised one {pulses[1]}, duty word {duty}"
    assert pulses[1].rise - pulses[0].rise == length, f"raised period {pulses[1].rise - pulses[0].rise} clocks"


@cocotb.test()
async def test_dr40_raise_within_dmax(dut):
    """DR-40: with DMAX at 5000 (39 clocks) and a drop from two fixed phases
    to one, the kept phase's share would take its pulse to about 5100 duty
    LSB; the raised pulse stops at DMAX, and every pulse of the run keeps
    within the larger of its duty word and DMAX and respects MIN_OFF."""
    current = 40
    dmax = 5000
    limits = MAP.put("DUTY_LIMIT", "DMAX", dmax, MAP.reset("DUTY_LIMIT"))
    env, record = await scripted(dut, 0x03, [current] * 8, [(MAP.addr("DUTY_LIMIT"), limits)])
    since = env.clock
    await commit(env, [(MAP.addr("PHASE_CFG"), phase_cfg(0x01))])
    await env.clocks(PERIOD * 3)
    drop = presented_drop(record, since, 2, 1)
    assert drop is not None, f"no present from 2 phases to 1: {record.changes(since)}"
    duty, raise_fine, word, on_time, _ = expected_raise(env, 2, 1, 0, drop, 2 * current, dmax)
    unbounded = duty + 4 * raise_fine
    pulses = record.pulses(0, drop[0] + 1)
    over = [pulse for phase in range(8) for pulse in record.pulses(phase, since)
            if on_units(pulse) > max(duty_before(env, phase, pulse.fall), dmax) + DITHER]
    gaps = record.monitor.short_gaps(MIN_OFF * 3000.0, since)
    figures = {
        "make_target": MAKE_TARGET, "duty": duty, "raise_fine": raise_fine, "word_without_dmax": unbounded,
        "raised_word": word, "expected_on_units": on_time, "seen_on_units": [on_units(pulse) for pulse in pulses[:2]],
    }
    write_result(BENCH, "dr40", figures)
    dut._log.info(f"DR-40: {figures}")
    assert unbounded > dmax, f"the stimulus does not reach DMAX: {figures}"
    assert pulses, "phase 0 did not pulse after the drop"
    assert within(on_units(pulses[0]), on_time), \
        f"raised pulse {pulses[0]} is {on_units(pulses[0])} duty LSB, model {on_time} (DMAX {dmax})"
    assert not over, f"pulses past the larger of the duty word and DMAX: {over[:4]}"
    assert not gaps, f"low times below MIN_OFF: {gaps[:4]}"


async def managed_two(dut, rotate, rotate_updates):
    """Eight phases managed down to two by a scripted 12.5 A per phase, with
    the balance off so that every channel's word is the main command."""
    timing = MAP.put("PH_TIMING", "DWELL", 2, MAP.put("PH_TIMING", "ROTATE", rotate_updates, 0))
    env, record = await scripted(dut, 0xFF, [HOLD_CURRENT] * 8, [
        (MAP.addr("PH_TIMING"), timing),
        (MAP.addr("PH_FILTER"), 0),
    ], manage=1, rotate=rotate, balance=0)
    for _ in range(40):
        if bin(record.sets[-1][1]).count("1") == 2:
            break
        await env.clocks(PERIOD)
    assert bin(record.sets[-1][1]).count("1") == 2, f"not managed down to two phases: {record.changes(0)[-4:]}"
    await env.clocks(PERIOD * 2)
    return env, record


async def after_counter_zero(env, record, phase):
    """Waits for the next rise of a phase whose offset is 0."""
    count = len(record.monitor.pulses[phase])
    while len(record.monitor.pulses[phase]) == count:
        await env.clocks(1)
    return record.monitor.pulses[phase][-1].rise


@cocotb.test()
async def test_dr35_raise_cancelled_by_add(dut):
    """DR-35: a drop from two phases to one right after the kept phase's
    period start, then an add presented two updates later, before the kept
    phase's next period start. The add cancels the pending raise, so that
    period's pulse is the plain duty word and not the raised one."""
    env, record = await managed_two(dut, rotate=0, rotate_updates=0)
    kept = min(k for k in range(8) if record.sets[-1][1] >> k & 1)
    rise = await after_counter_zero(env, record, kept)
    since = env.clock

    env.iph_source = lambda env, phase: LOW_CURRENT

    def add_after_drop(env, clock, mask):
        if bin(mask).count("1") == 1:
            env.iph_source = lambda env, phase: 300
            return True
        return False
    record.actions.append(add_after_drop)
    await env.clocks(PERIOD * 2)
    changes = record.changes(since)
    counts = [bin(mask).count("1") for _, mask, _ in changes]
    assert counts[:2] == [1, 2], f"expected a drop to one phase and an add back to two: {changes[:4]}"
    drop_clock, add_clock = changes[0][0], changes[1][0]
    next_start = rise + PERIOD
    assert add_clock < next_start - 4, f"add at clock {add_clock}, kept phase's next start at {next_start}"
    duty = duty_before(env, kept, next_start)
    dmax = MAP.get("DUTY_LIMIT", "DMAX", MAP.reset("DUTY_LIMIT"))
    raise_fine = evr_model.drop_share_raise(2, 1, 2 * LOW_CURRENT, VIN_CODE, INDUCTANCE, duty, 0, 0, PERIOD)
    pulses = record.pulses(kept, drop_clock + 1, next_start + PERIOD)
    figures = {
        "make_target": MAKE_TARGET, "kept_phase": kept, "period_start_before": rise, "drop_clock": drop_clock,
        "add_clock": add_clock, "duty": duty, "cancelled_raise_fine": raise_fine,
        "seen_on_units": [on_units(pulse) for pulse in pulses],
    }
    write_result(BENCH, "dr35_add", figures)
    dut._log.info(f"DR-35 add: {figures}")
    assert raise_fine > 100, f"the raise to cancel is too small to see: {raise_fine}"
    assert pulses and pulses[0].rise == next_start, f"kept phase pulses {pulses}, next start {next_start}"
    assert all(within(on_units(pulse), duty) for pulse in pulses), \
        f"kept phase pulses {[on_units(pulse) for pulse in pulses]} after a cancelled raise, duty word {duty}"
    assert evr_model.raised_word(duty, raise_fine, dmax) > duty + DITHER


@cocotb.test()
async def test_dr35_rotation_waits_for_raised_period(dut):
    """DR-35: with rotation due at every update, a drop from two phases to one
    keeps the phase in slot 0. The rotation waits one counter cycle of the
    PWM after the present, so the kept phase starts its raised period, with
    the model's raised word, before it is swapped out."""
    env, record = await managed_two(dut, rotate=1, rotate_updates=1)
    since = env.clock
    env.iph_source = lambda env, phase: LOW_CURRENT
    await env.clocks(PERIOD * 3)
    drop = presented_drop(record, since, 2, 1)
    assert drop is not None, f"no drop to one phase: {record.changes(since)[:6]}"
    kept = min(k for k in range(8) if drop[2] >> k & 1)
    dmax = MAP.get("DUTY_LIMIT", "DMAX", MAP.reset("DUTY_LIMIT"))
    duty, raise_fine, word, on_time, _ = expected_raise(env, 2, 1, kept, drop, 2 * LOW_CURRENT, dmax)
    swaps = [(clock, mask) for clock, mask, _ in record.changes(drop[0] + 1) if mask != drop[2]]
    assert swaps, "no rotation after the drop"
    swap_clock = swaps[0][0]
    wait = evr_model.rotation_wait(PERIOD)
    pulses = record.pulses(kept, drop[0] + 1, swap_clock)
    figures = {
        "make_target": MAKE_TARGET, "kept_phase": kept, "drop_clock": drop[0], "swap_clock": swap_clock,
        "updates_to_swap": (swap_clock - drop[0]) / FRAME, "rotation_wait_updates": wait, "duty": duty,
        "raise_fine": raise_fine, "expected_on_units": on_time, "seen_on_units": [on_units(p) for p in pulses],
    }
    write_result(BENCH, "dr35_rotation", figures)
    dut._log.info(f"DR-35 rotation: {figures}")
    assert swap_clock - drop[0] >= wait * FRAME, f"swap {swap_clock - drop[0]} clocks after the drop's present"
    assert pulses, f"the kept phase {kept} had no period start before the swap at {swap_clock}"
    assert within(on_units(pulses[0]), on_time), \
        f"kept phase pulse {pulses[0]} is {on_units(pulses[0])} duty LSB, model raised {on_time} (duty {duty})"
