import random

import cocotb

from evr_env import fast_reader
from test_transient_loop import SHADOW_INTEG_W, engine_on, scripted
from top_checks import MAP

SPACING = 16
COUNTERS = ("VIOLATIONS", "REJECTIONS", "ROLLBACKS", "LOCKS")
CHANNELS = ("u_lower", "u_upper")
FINE = MAP.get("RPR_CFG", "FINE", MAP.reset("RPR_CFG"))
GUARD = MAP.get("RPR_GUARD", "GUARD", MAP.reset("RPR_GUARD"))
INTEG_FRACTION = 16
INTEG_W = 36

# error codes of the run: random codes from -3 to 3 on a fixed seed, a few
# codes held below and above the reference, where the channel commands sit
# near the output clamp, and an error held further out, so that the
# integrators move
ERRORS = ("random", -2, 2, 30)

# a channel's copies of the converter codes and loop flags, with the bit
# inverted; the error capture is inverted at its sign bit and its top
# magnitude bit under every error, the other copies at an error of -2
CAPTURE_BITS = (8, 7)
COPIES = {"err_kd_s0": 8, "vin_s0": 9, "run_s0": 0, "hold_s0": 0}

# a channel integrator moved toward the main by a number of duty LSB
MOVES = {"upper40": ("u_upper", -40), "lower40": ("u_lower", 40), "upper60": ("u_upper", -60)}

# updates watched after the deposit
AFTER = 12


class Watch:
    """The voter's pulses and the lock flag of every clock."""

    def __init__(self, dut):
        self.pulses = {name: fast_reader(getattr(dut, f"rpr_{name}")) for name in
                       ("violation", "reject", "rollback_evt", "lock_evt", "stop")}
        self.valid = fast_reader(dut.rpr_vld_s7)
        self.lock = fast_reader(dut.rpr_lock)
        self.events = []
        self.votes = []
        self.lock_clocks = []

    def __call__(self, env, clock):
        if self.valid() == 1:
            self.votes.append(clock)
        seen = tuple(name for name, read in self.pulses.items() if read() == 1)
        if seen:
            self.events.append((clock, seen))
        if self.lock() == 1:
            self.lock_clocks.append(clock)

    def after(self, clock):
        votes = [vote for vote in self.votes if vote > clock]
        return votes, [event for event in self.events if event[0] > clock]


async def counts(env):
    return {name: await env.read_ok(MAP.addr(name)) for name in COUNTERS}


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


async def regulating(dut, error, writes=()):
    env, rules = await scripted(dut, writes)
    watch = Watch(dut)
    env.hooks.append(watch)
    if error == "random":
        rng = random.Random(11)
        env.err_default = lambda env: rng.randint(-3, 3)
    else:
        env.err_default = lambda env: error
    await env.clocks(SPACING * 40)
    return env, rules, watch


async def forced_rollback(env, offset=400):
    """Both channel integrators raised after the re-anchor of an update, so
    the main falls below an accepted pair, three votes are violations and the
    third rolls the main back to the shadow."""
    rpr = env.dut.g_rpr.u_rpr
    clock = env.updates[-1] + SPACING + 10

    def deposit(env):
        for handle in (rpr.u_lower.integ, rpr.u_upper.integ):
            handle.value = (int(handle.value) + offset) & ((1 << SHADOW_INTEG_W) - 1)

    env.at(clock, deposit)
    await env.clocks(SPACING * 8)


async def invert_after_edge0(env, channel, register, bit):
    """One bit of a channel register inverted in the clock after edge 0;
    the clock of the deposit."""
    handle = getattr(env.dut.g_rpr.u_rpr, channel)
    for part in register.split("."):
        handle = getattr(handle, part)
    clock = env.updates[-1] + SPACING

    def deposit(env):
        handle.value = int(handle.value) ^ (1 << bit)

    env.at(clock, deposit)
    await env.clocks(SPACING * AFTER)
    return clock


async def upset_after_rollbacks(dut, error, channel, register, bit, capture):
    """Two rollbacks leave the rollback count at 2 with the relock window
    open, so any violation would enter lock. Then one copy of a channel is
    upset. The pair that read the upset copy is rejected on its own vote (the
    Vin capture, read for the factor of the next update, on that update's
    vote, unless a new capture overwrote it first), nothing else is counted,
    and the loop does not lock."""
    env, rules, watch = await regulating(dut, error)
    for _ in range(2):
        await forced_rollback(env)
    rollbacks = [event[0] for event in watch.events if "rollback_evt" in event[1]]
    before = await counts(env)
    clock = await invert_after_edge0(env, channel, register, bit)
    after = await counts(env)
    change = {name: after[name] - before[name] for name in COUNTERS}
    votes, events = watch.after(clock)
    label = f"{channel}.{register}[{bit}] at {error} error codes"
    dut._log.info(f"{label}: counts {before}, change {change}, votes {votes[:3]}, events {events[:6]}")

    assert len(rollbacks) == 2 and before["ROLLBACKS"] == 2 and before["LOCKS"] == 0, \
        f"the two forced rollbacks gave {before}, WARN.ROLLBACK at {rollbacks}"
    assert not watch.lock_clocks, f"{label}: rpr_lock high from clock {watch.lock_clocks[0]}"
    assert change["LOCKS"] == 0 and change["VIOLATIONS"] == 0 and change["ROLLBACKS"] == 0, f"{label}: {change}"
    reject_votes = [event[0] for event in events if "reject" in event[1]]
    others = [event for event in events if event[1] != ("reject",)]
    assert not others, f"{label}: pulses other than WARN.REJECT after the upset: {others}"
    if capture:
        assert reject_votes == votes[:1], f"{label}: rejections at {reject_votes}, votes from {votes[:2]}"
    else:
        assert reject_votes in ([], votes[:1], votes[1:2]), \
            f"{label}: rejections at {reject_votes}, votes from {votes[:3]}"
    assert change["REJECTIONS"] == len(reject_votes), f"{label}: {change}"
    assert env.fault_n == 1, f"{label}: a fault latched"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
@cocotb.parametrize(error=ERRORS, channel=CHANNELS, bit=CAPTURE_BITS)
async def test_capture_upset_after_rollbacks(dut, error, channel, bit):
    """An error capture of one channel inverted between edge 0 and edge 1
    after two rollbacks: exactly one rejection, on the vote of the same
    update, no violation and no lock ("Shadow inputs")."""
    await upset_after_rollbacks(dut, error, channel, "err_s0", bit, capture=True)


@cocotb.test()
@cocotb.parametrize(channel=CHANNELS, copy=tuple(COPIES))
async def test_copy_upset_after_rollbacks(dut, channel, copy):
    """The second error capture, the Vin capture and the run and hold copies
    of one channel inverted after two rollbacks: at most one rejection, no
    violation and no lock ("Shadow inputs")."""
    await upset_after_rollbacks(dut, -2, channel, copy, COPIES[copy], capture=False)


@cocotb.test()
@cocotb.parametrize(move=tuple(MOVES))
async def test_channel_moved_toward_main_is_reanchored(dut, move):
    """One channel integrator moved toward the main by 40 or 60 duty LSB
    after the re-anchor of an update, at an error of -2 codes, so the
    main stays inside the bounds but leaves the fine band. The first vote
    passes it with no pulse, the second is a rejection that re-anchors both
    channels from the main ("Bounds and vote"), and from the next update on
    both channel integrators hold the main integrator within FINE, with no
    further pulse."""
    channel, offset = MOVES[move]
    env, rules, watch = await regulating(dut, -2)
    rpr = env.dut.g_rpr.u_rpr
    handle = getattr(rpr, channel).integ
    integrators = (fast_reader(rpr.u_lower.integ), fast_reader(rpr.u_upper.integ), fast_reader(env.dut.u_pid.integ))
    spread = []
    env.hooks.append(lambda env, clock: spread.append((clock,) + tuple(read() for read in integrators)))
    before = await counts(env)
    clock = env.updates[-1] + SPACING + 10

    def deposit(env):
        handle.value = (int(handle.value) + offset) & ((1 << SHADOW_INTEG_W) - 1)

    env.at(clock, deposit)
    await env.clocks(SPACING * AFTER)
    after = await counts(env)
    change = {name: after[name] - before[name] for name in COUNTERS}
    votes, events = watch.after(clock)
    label = f"{channel} integrator {offset:+d}"
    dut._log.info(f"{label}: change {change}, votes {votes[:3]}, events {events[:6]}")

    assert events and events[0] == (votes[1], ("reject",)), f"{label}: votes {votes[:3]}, events {events[:4]}"
    assert len(events) == 1, f"{label}: pulses after the re-anchor: {events[1:5]}"
    assert change == {"VIOLATIONS": 0, "REJECTIONS": 1, "ROLLBACKS": 0, "LOCKS": 0}, f"{label}: {change}"

    # channel state against the main, sampled just before each edge 0 from
    # the third update after the deposit on
    edges = [edge for edge in env.updates if edge > votes[1]][1:AFTER - 3]
    apart = []
    for edge in edges:
        _, lower, upper, main = next(row for row in spread if row[0] == edge - 1)
        main = signed(main, INTEG_W) / (1 << INTEG_FRACTION)
        lower, upper = signed(lower, SHADOW_INTEG_W), signed(upper, SHADOW_INTEG_W)
        if not lower - FINE <= main <= upper + FINE:
            apart.append((edge, lower, main, upper))
    assert edges and not apart, f"{label}: main integrator outside the channel pair widened by FINE: {apart[:4]}"
    assert env.fault_n == 1, f"{label}: a fault latched"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
@cocotb.parametrize(error=(2, -2), channel=CHANNELS)
async def test_majority_error_upset(dut, error, channel):
    """The sign bit of one channel's majority error ev_x inverted between edge
    2 and edge 3 of a close update, at errors of 2 and -2 codes. Only that
    channel's anchored values take it ("Re-anchor"), so the bounds do not
    move together: at most one rejection, no violation, no rollback and no
    lock, and every voted command that is not the main's lies inside the
    pair of its own vote."""
    env, rules, watch = await regulating(dut, error)
    rpr = env.dut.g_rpr.u_rpr
    handle = getattr(rpr, channel).err_vote_s2
    commands = []
    vote = rpr.u_vote
    readers = (fast_reader(vote.bound_lo), fast_reader(vote.bound_up), fast_reader(env.dut.pid_duty_s6),
               fast_reader(env.dut.rpr_duty_s7), fast_reader(env.dut.rpr_vld_s7))
    env.hooks.append(lambda env, clock: commands.append((clock,) + tuple(read() for read in readers)))
    before = await counts(env)
    clock = env.updates[-1] + SPACING + 2

    def deposit(env):
        handle.value = int(handle.value) ^ (1 << 8)

    env.at(clock, deposit)
    await env.clocks(SPACING * AFTER)
    after = await counts(env)
    change = {name: after[name] - before[name] for name in COUNTERS}
    votes, events = watch.after(clock)
    label = f"{channel}.err_vote_s2[8] at {error} error codes"
    dut._log.info(f"{label}: change {change}, votes {votes[:3]}, events {events[:6]}")

    moved = []
    for row in commands:
        row_clock, low, high, main, voted, valid = row
        low, high = signed(low, 18), signed(high, 18)
        if row_clock > clock and valid == 1 and voted != main and not low <= voted <= high:
            moved.append((row_clock, low, main, high, voted))
    assert change["ROLLBACKS"] == 0 and change["LOCKS"] == 0, f"{label}: {change}"
    assert change["VIOLATIONS"] == 0 and change["REJECTIONS"] <= 1, f"{label}: {change}"
    assert not watch.lock_clocks, f"{label}: rpr_lock high from clock {watch.lock_clocks[0]}"
    assert not moved, f"{label}: voted commands outside their pair: {moved[:4]}"
    assert env.fault_n == 1, f"{label}: a fault latched"
    assert not rules.findings, "\n".join(rules.findings[:10])


# a guard flag copy set with the error at a rail of the converter and the
# command held at an output clamp, where the marked channel's step parts it
# from the main by more than GUARD
GUARD_CASES = {"u_lower": -256, "u_upper": 255}
RAIL_UPDATES = 2


@cocotb.test()
@cocotb.parametrize(channel=CHANNELS)
async def test_guard_flag_upset(dut, channel):
    """The hand-back flag copy of one channel's windup guard set between
    edge 0 and edge 1, two updates after the error went to a rail and the
    command to an output clamp. That channel alone marks the update, so the
    copy check of the marks rejects the pair of the same update ("Shadow
    inputs"): one rejection, no violation and no lock."""
    env, rules, watch = await regulating(dut, -2)
    rail = GUARD_CASES[channel]
    env.err_default = lambda env: rail
    await env.clocks(SPACING * RAIL_UPDATES)
    before = await counts(env)
    step = getattr(env.dut.g_rpr.u_rpr, channel).u_step
    flag = "u_step.u_guard.handback_s0" if hasattr(step, "u_guard") else "u_step.handback_s0"
    clock = await invert_after_edge0(env, channel, flag, 0)
    after = await counts(env)
    change = {name: after[name] - before[name] for name in COUNTERS}
    votes, events = watch.after(clock)
    label = f"{channel}.{flag} at {rail} error codes"
    dut._log.info(f"{label}: change {change}, votes {votes[:3]}, events {events[:6]}")
    assert not watch.lock_clocks, f"{label}: rpr_lock high from clock {watch.lock_clocks[0]}"
    assert change["VIOLATIONS"] == 0 and change["LOCKS"] == 0 and change["ROLLBACKS"] == 0, f"{label}: {change}"
    assert events and events[0] == (votes[0], ("reject",)), f"{label}: votes {votes[:2]}, events {events[:3]}"
    assert env.fault_n == 1, f"{label}: a fault latched"
    assert not rules.findings, "\n".join(rules.findings[:10])


# bits of the engine's triplicated registers ("Detection") deposited into
# one copy: bits 5 to 8 of e[n-1] and of e[n-2], both armed flags, the ramp
# flag, and the low bit of the override state (idle to all-on)
HISTORY = "g_tre.u_tre.u_history.u_copy0.q"
OVERRIDE = "g_tre.u_tre.u_override.u_copy0.q"
ENGINE_BITS = ([(HISTORY, 12 + bit) for bit in range(5, 9)] + [(HISTORY, 3 + bit) for bit in range(5, 9)]
               + [(HISTORY, 2), (HISTORY, 1), (HISTORY, 0), (OVERRIDE, 25)])


@cocotb.test()
async def test_engine_state_upset(dut):
    """With the engine enabled and the error at 0, one bit of one copy of
    the engine's stored codes, flags or override state inverted in the
    clocks before edge 1 of an update starts no override."""
    env, rules, watch = await regulating(dut, 0, engine_on())
    active = fast_reader(env.dut.tre_active)
    seen = []
    env.hooks.append(lambda env, clock: seen.append(clock) if active() == 1 else None)
    await env.clocks(SPACING * 4)
    assert not seen, f"an override before any upset, from clock {seen[0]}"
    starts = []
    for register, bit in ENGINE_BITS:
        handle = env.dut
        for part in register.split("."):
            handle = getattr(handle, part)
        clock = env.updates[-1] + SPACING + 8

        def deposit(env, handle=handle, bit=bit):
            handle.value = int(handle.value) ^ (1 << bit)

        env.at(clock, deposit)
        await env.clocks(SPACING * 4)
        started = [edge for edge in seen if edge > clock]
        dut._log.info(f"{register}[{bit}] at clock {clock}: tre_active from {started[:1]}")
        if started:
            starts.append((register, bit, started[0]))
    assert not starts, f"overrides started by one upset (register, bit, first clock): {starts}"
    assert env.fault_n == 1, "a fault latched"
    assert not rules.findings, "\n".join(rules.findings[:10])
