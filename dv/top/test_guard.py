import cocotb

import evr_model
from evr_env import Env, bring_up, commit
from top_checks import MAP, PhaseCheck
from windup_guard import WAIT_LIMIT

FRAME = 16
MAX_SLEW = (1 << 18) - 1
# two codes of 0.5 mV per update
RAMP_SLEW = 131072
VID = MAP.reset("VID")


def quiet():
    return [(MAP.addr("ADC_CFG"), MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG")))]


def engine_on():
    return [(MAP.addr("TRE_CFG"), MAP.put("TRE_CFG", "EN", 1, MAP.reset("TRE_CFG")))]


class Traced(PhaseCheck):
    """The loop check with the model's guard of every update kept as
    (edge, e, ramp flag, hand-back flag, marked, word, writer, run)."""

    def __init__(self, env):
        model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre, shadow=env.has_rpr)
        model.run_at = env.run_at
        super().__init__(env, model)
        self.trace = []
        update = model.update

        def traced(e, run_before, run_compute=None, edge=None):
            duty = update(e, run_before, run_compute, edge)
            flags = model.guard_flags
            self.trace.append((edge, e, flags.ramp, flags.handback, model.marked, model.guard.word, model.writer,
                               run_before))
            return duty
        model.update = traced

    def ramp_updates(self):
        return [index for index, item in enumerate(self.trace) if item[2]]

    def describe(self, first, last):
        return "; ".join(f"e {e}{' ramp' if ramp else ''}{' hand-back' if back else ''}"
                         f"{' marked' if marked else ''} word {word:#05x}"
                         for _, e, ramp, back, marked, word, _, _ in self.trace[first:last])


async def scripted(dut, writes=()):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    await env.start()
    await env.release_resets()
    await bring_up(env, quiet() + list(writes))
    await env.clocks(WAIT_LIMIT * FRAME)
    return env


async def ramp_to(env, vid, slew=RAMP_SLEW, errors=()):
    """Commits a new VID and slew, and scripts the error codes of the updates
    from the landing of the commit on."""
    await commit(env, [(MAP.addr("DVID_SLEW"), slew), (MAP.addr("VID"), vid)])
    env.err_script.extend(errors)


def checked(env):
    check = Traced(env)
    check.run()
    check.assert_clean()
    assert env.fault_n == 1, "a fault latched"
    return check


@cocotb.test()
async def test_held_reference_marks_nothing(dut):
    """DR-66: a new VID with DVID_SLEW at 0 holds the reference away from
    VID, so no ramp flag is set and no update is marked."""
    env = await scripted(dut)
    await ramp_to(env, VID + 40, slew=0, errors=[3, -3, 0, 5] * 40)
    await env.clocks(170 * FRAME)
    check = checked(env)
    after = [item for item in check.trace if item[0] > env.updates[-170]]
    assert after and not any(ramp or marked for _, _, ramp, _, marked, _, _, _ in after), \
        check.describe(-170, -150)
    assert check.reference_at(after[-1][0]) == VID << 16


@cocotb.test()
async def test_ramp_guard_without_a_swing_ends(dut):
    """DR-67: an upward ramp with a lag of 3 and 2 codes that lands with the
    error at 1 and then 0 leaves its negative sign guarded for 127 updates
    only, so a load release of -6, -4 and -2 codes 140 updates after the
    landing takes the full step."""
    env = await scripted(dut)
    await ramp_to(env, VID + 30, errors=[3, 2] * 10 + [1] + [0] * 150 + [-6, -4, -2] + [0] * 10)
    await env.clocks(190 * FRAME)
    check = checked(env)
    ramps = check.ramp_updates()
    assert ramps, "no ramp flag"
    last = ramps[-1]
    after = check.trace[last + 1:]
    words = [word for _, _, _, _, _, word, _, _ in after]
    assert all(word for word in words[:WAIT_LIMIT - 1]) and not any(words[WAIT_LIMIT:]), \
        check.describe(last + WAIT_LIMIT - 2, last + WAIT_LIMIT + 2)
    release = [index for index, item in enumerate(after) if item[1] < 0]
    assert release and release[0] > WAIT_LIMIT and not any(after[index][4] for index in release), \
        check.describe(last + 1 + release[0], last + 4 + release[0])


@cocotb.test()
async def test_handback_at_zero_keeps_the_ramp_guard(dut):
    """DR-68: an override after an upward ramp has landed, handed back at an
    error of 0: the ramp's negative sign stays guarded, so the swing of -2,
    -3 and -1 codes that follows is marked."""
    env = await scripted(dut, engine_on())
    await ramp_to(env, VID + 30, errors=[3, 2] * 9 + [1, 28, 12, 0, 0, -2, -3, -1, 1] + [0] * 20)
    await env.clocks(60 * FRAME)
    check = checked(env)
    backs = [index for index, item in enumerate(check.trace) if item[6] == "hand-back"]
    assert backs, "no hand-back"
    back = backs[0]
    assert back > check.ramp_updates()[-1] and check.trace[back][1] == 0, check.describe(back - 3, back + 1)
    swing = check.trace[back + 1:back + 4]
    assert [item[1] for item in swing] == [-2, -3, -1] and all(item[4] for item in swing), \
        check.describe(back, back + 5)


@cocotb.test()
async def test_load_step_during_a_ramp_keeps_the_ramp_sign(dut):
    """DR-69: a load step during an upward ramp hands back with e > 0, which
    guards the positive sign beside the ramp's negative one, so the swing of
    -3 and -2 codes after the landing is marked."""
    env = await scripted(dut, engine_on())
    await ramp_to(env, VID + 30, errors=[3, 2] * 3 + [30, 12, 5, 5, 3, 1, 3, 1, 2, 2, 2, 2, 2, 1, -3, -2] + [0] * 20)
    await env.clocks(60 * FRAME)
    check = checked(env)
    ramps = check.ramp_updates()
    backs = [index for index, item in enumerate(check.trace) if item[6] == "hand-back"]
    assert backs and ramps[0] < backs[0] < ramps[-1] and check.trace[backs[0]][1] > 0, \
        check.describe(ramps[0], ramps[-1] + 1)
    swing = [index for index, item in enumerate(check.trace) if index > ramps[-1] and item[1] < 0][:2]
    assert [check.trace[index][1] for index in swing] == [-3, -2], check.describe(ramps[-1], ramps[-1] + 8)
    assert all(check.trace[index][4] for index in swing), check.describe(ramps[-1], swing[-1] + 1)


class Lag:
    """Error codes of a loop that lags the reference: 3 and 2 codes toward a
    ramp while the DAC code moves, then the codes given for the end of a ramp
    in that direction, then 0."""

    def __init__(self, after):
        self.after = after
        self.last = None
        self.queue = []
        self.toggle = 0

    def __call__(self, env):
        dac = env.dac_code
        if self.last is not None and dac != self.last:
            direction = 1 if dac > self.last else -1
            self.queue = list(self.after.get(direction, ()))
            self.toggle ^= 1
            value = direction * (3 if self.toggle else 2)
        else:
            value = self.queue.pop(0) if self.queue else 0
        self.last = dac
        return value


@cocotb.test()
async def test_reversed_ramp_guards_its_own_direction(dut):
    """DR-70: an upward ramp that a lower VID reverses before it lands: the
    downward ramp guards the positive sign, so the undershoot of 2 and 3 codes
    after its landing is marked."""
    env = await scripted(dut)
    env.err_default = Lag({-1: [-1, 2, 3, 2, 1]})
    await ramp_to(env, VID + 60)
    await env.clocks(10 * FRAME)
    await ramp_to(env, VID - 20)
    await env.clocks(80 * FRAME)
    check = checked(env)
    ramps = check.ramp_updates()
    downward = [index for index in ramps if not check.trace[index][5] >> 10 & 1]
    assert downward and downward[0] > ramps[0], check.describe(ramps[0], ramps[-1] + 1)
    first_down = downward[0]
    # the ramp word: active with the negative sign up to the reversal, then positive
    assert check.trace[first_down - 1][5] >> 10 == 0b11 and check.trace[first_down][5] >> 10 == 0b10, \
        check.describe(first_down - 2, first_down + 2)
    swing = [index for index, item in enumerate(check.trace) if index > ramps[-1] and item[1] > 0][:3]
    assert [check.trace[index][1] for index in swing] == [2, 3, 2], check.describe(ramps[-1], ramps[-1] + 6)
    assert all(check.trace[index][4] for index in swing), check.describe(ramps[-1], swing[-1] + 1)


@cocotb.test()
async def test_soft_start_and_soft_stop_mark_nothing(dut):
    """DR-71: no update of the soft start is marked; an upward ramp then
    lands without a swing, and the soft stop that follows clears its guard at
    its first update and marks none of its errors of -2 and -3 codes."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    await env.start()
    await env.release_resets()
    env.err_default = lambda env: 3
    await bring_up(env, quiet() + [(MAP.addr("SD_SLEW"), MAX_SLEW)])
    env.err_default = lambda env: 0
    await env.clocks(WAIT_LIMIT * FRAME)
    await ramp_to(env, VID + 30, errors=[3, 2] * 10 + [1, 0, 0, 0])
    await env.clocks(30 * FRAME)
    env.err_script.extend([-2, -3, -3] * 200)
    env.set("en_pin_i", 0)
    await env.until(lambda: env.run_state == evr_model.RUN_OFF, 600 * FRAME, "OFF")
    await env.clocks(4 * FRAME)
    check = checked(env)
    soft_start = [item for item in check.trace if item[7] == evr_model.RUN_SOFT_START]
    soft_stop = [index for index, item in enumerate(check.trace) if item[7] == evr_model.RUN_SOFT_STOP]
    assert len(soft_start) > 100 and not any(item[4] for item in soft_start), "a soft-start update was marked"
    assert soft_start[0][1] == 3 and all(item[5] == 0 for item in soft_start)
    assert len(soft_stop) > 100, f"{len(soft_stop)} soft-stop updates"
    first = soft_stop[0]
    assert check.trace[first - 1][5] >> 11 == 1, check.describe(first - 3, first + 1)
    assert not any(check.trace[index][4] or check.trace[index][5] for index in soft_stop), \
        check.describe(first - 1, first + 4)


@cocotb.test()
async def test_one_code_of_dither_keeps_a_seen_ramp_guard(dut):
    """DR-79: after an upward ramp the errors 3, 1, 0, -1, 0, -2, -5, -9 and
    -12: the single update at 0 after the first error of the guarded sign does
    not end the guard, so -2 to -12 are marked."""
    env = await scripted(dut)
    await ramp_to(env, VID + 30, errors=[3, 2] * 10 + [3, 1, 0, -1, 0, -2, -5, -9, -12, -6, -2, 0, 0] + [0] * 10)
    await env.clocks(50 * FRAME)
    check = checked(env)
    last = check.ramp_updates()[-1]
    after = check.trace[last + 1:]
    start = next(index for index, item in enumerate(after) if item[1] == -1)
    window = after[start:start + 6]
    assert [item[1] for item in window] == [-1, 0, -2, -5, -9, -12], check.describe(last, last + start + 8)
    assert [item[4] for item in window] == [True, False, True, True, True, True], \
        check.describe(last + 1 + start, last + start + 8)
