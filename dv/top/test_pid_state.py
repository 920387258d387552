import math
import random
import re
from pathlib import Path

import cocotb

import evr_model
from windup_guard import FIELDS as GUARD_FIELDS
from evr_env import Env, bring_up, read_int
from top_checks import PhaseCheck

FRAME = 16
WARN_ALL = (1 << 20) - 1

# when a deposit lands in its update: early (after edge 2), before a register
# written at edge 3 or later is written again and after the saturation error
# was read at edge 1; late (after edge 10), after every read of the update.
# An early upset is reported with the command of its own update, a late one
# with the next, and the repair is a rollback at the edge 0 after that.
EARLY = 2
LATE = 10

# how an upset of a register other than the late, command-free default is
# made and what it does to the state that the next update carries
EARLY_REGISTERS = ("u_ff.u_factor.recip_next", "u_ff.u_factor.recip_next_ok", "u_out.saterr")
CARRIED = {"integ": "integ", "dstate": "dstate", "err_prev": "err_prev", "u_writer.rollback_pending": "rollback",
           "u_writer.ki_carry": "carry"}
CARRIED.update({f"u_writer.u_guard.{field}": f"guard.{field}" for field in GUARD_FIELDS})
SPEC = Path(__file__).resolve().parents[2] / "doc" / "interface.rst"


def state_registers(spec=SPEC):
    """The registers of the state check's group table, in table order, as
    the main compensator's section names them under u_pid."""
    text = spec.read_text()
    if "\nState check\n" not in text:
        return []
    section = text[text.index("\nState check\n"):]
    table = section[section.index(".. list-table::"):]
    rows = []
    for row in re.split(r"\n   \* - ", table.split("\nNot covered")[0])[1:]:
        cells = re.split(r"\n     - ", row)
        if len(cells) == 3 and cells[0].strip() != "Group":
            rows.extend(re.findall(r"``([\w.]+)``", cells[2]))
    return rows


STATE_REGISTERS = [(name, EARLY if name in EARLY_REGISTERS else LATE, CARRIED.get(name))
                   for name in state_registers()]

MODEL_STATE = {"integ": ("integ", 36), "dstate": ("dstate", 34), "err_prev": ("e_prev", 9)}


def handle_at(scope, path):
    for part in path.split("."):
        match = re.fullmatch(r"(\w+)\[(\d+)\]", part)
        scope = getattr(scope, match.group(1))[int(match.group(2))] if match else getattr(scope, part)
    return scope


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def slow_error(count, amplitude=20, period=40):
    return [round(amplitude * math.sin(2 * math.pi * k / period)) for k in range(count)]


class Pulses:
    """Clocks in which pid_state_err and the shadow's rollback request are high."""

    def __init__(self, env):
        self.state_err = []
        self.rollback = []
        env.hooks.append(self)

    def __call__(self, env, clock):
        if env.read_net("pid_state_err") == 1:
            self.state_err.append(clock)
        if env.read_net("rpr_rollback") == 1:
            self.rollback.append(clock)


def flip_model(kind, bit):
    """The model's own copy of the upset, made before the update that reads it."""

    def action(model):
        if kind == "rollback":
            model.main_rollback = True
            return
        if kind == "carry":
            model.pid.carry ^= 1
            return
        if kind.startswith("guard."):
            model.guard.word ^= 1 << (GUARD_FIELDS[kind.split(".")[1]][0] + bit)
            return
        name, width = MODEL_STATE[kind]
        setattr(model.pid, name, signed(getattr(model.pid, name) ^ (1 << bit), width))
    return action


async def regulating(dut):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    await env.start()
    await env.release_resets()
    m = env.map
    await bring_up(env, [(m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG")))])
    await env.write_ok(m.addr("WARN"), WARN_ALL)
    return env


@cocotb.test()
async def test_state_upsets_reported_and_repaired(dut):
    """A single-bit upset in each register that the main compensator's state
    check covers, one at a time while regulating, raises pid_state_err with
    the command strobe of the update that the state check gives and sets
    WARN.STATE. The shadow answers with a rollback, after which the main
    state and every command are those of the model, which takes the same
    upsets, the same state errors and the shadow's rollback. No other
    pid_state_err pulse is seen."""
    assert STATE_REGISTERS, f"no register table under State check in {SPEC}"
    env = await regulating(dut)
    m = env.map
    pulses = Pulses(env)
    env.err_script.extend(slow_error(12 * len(STATE_REGISTERS) + 200))
    await env.clocks(20 * FRAME)
    start = env.clock
    model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre, shadow=True)
    model.run_at = env.run_at
    rng = random.Random(83)
    expected = []
    missing_warn = []
    made = []
    for name, when, kind in STATE_REGISTERS:
        handle = handle_at(dut.u_pid, name)
        width = len(handle)
        bit = rng.randrange(width)
        edge = env.updates[-1] + 2 * FRAME
        clock = edge + when
        reported = edge if when < 6 else edge + FRAME

        def deposit(env, handle=handle, bit=bit, name=name):
            value = read_int(handle)
            if value is not None:
                handle.value = value ^ (1 << bit)
            made.append((name, bit, env.clock, value))
        env.at(clock, deposit)
        if kind is not None:
            model.deposits[edge + FRAME] = flip_model(kind, bit)
        model.state_errors.add(reported)
        expected.append((name, bit, reported + 6))
        await env.until_clock(reported + 4 * FRAME)
        warn = await env.read_ok(m.addr("WARN"))
        if not m.get("WARN", "STATE", warn):
            missing_warn.append((name, bit, warn))
        await env.write_ok(m.addr("WARN"), WARN_ALL)
    await env.clocks(8 * FRAME)
    unknown = [entry for entry in made if entry[3] is None]
    dut._log.info(f"{len(made)} upsets; pid_state_err in clocks {pulses.state_err}")

    seen = [clock for clock in pulses.state_err if clock >= start]
    wanted = [clock for _, _, clock in expected]
    missed = [entry for entry in expected if entry[2] not in seen]
    extra = [clock for clock in seen if clock not in wanted]
    check = PhaseCheck(env, model)
    check.run()
    repairs = sorted(edge for edge, case in check.votes if edge in model.state_errors)
    problems = []
    if unknown:
        problems.append(f"registers unknown at their upset: {unknown}")
    if missed:
        problems.append(f"no pid_state_err for the upsets (register, bit, expected clock): {missed}")
    if extra:
        problems.append(f"pid_state_err in clocks {extra} with no upset reported there")
    if missing_warn:
        problems.append(f"WARN.STATE not set after (register, bit, WARN): {missing_warn}")
    if len(repairs) != len(STATE_REGISTERS):
        problems.append(f"the model took {len(repairs)} repairs")
    if check.mismatches or check.apb_mismatches:
        problems.append(f"{len(check.mismatches)} command and {len(check.apb_mismatches)} register mismatches "
                        f"with the model\n{check.report()}")
    assert not problems, "\n".join(problems)


@cocotb.test()
async def test_fault_free_state_check_quiet(dut):
    """No pid_state_err pulse and no WARN.STATE through soft start, regulation
    with a moving error, a commit of new gains (recompute), a rail-to-rail
    error step into the output clamp and back."""
    env = await regulating(dut)
    m = env.map
    pulses = Pulses(env)
    env.err_script.extend(slow_error(200) + [255] * 60 + [-256] * 30 + slow_error(100))
    await env.clocks(100 * FRAME)
    kp = m.reset("BANK7_KP") * 5 // 4
    await env.write_ok(m.bank_addr(7, "KP"), kp)
    await env.write_ok(m.addr("COMMIT"), 1)
    await env.clocks(300 * FRAME)
    warn = await env.read_ok(m.addr("WARN"))
    check = PhaseCheck(env, evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre, shadow=True))
    check.model.run_at = env.run_at
    check.run()
    assert not pulses.state_err, f"pid_state_err in clocks {pulses.state_err[:10]}"
    assert not m.get("WARN", "STATE", warn), f"WARN {warn:#x}"
    assert "recompute" in check.writers, f"no recompute in the run: {check.writers}"
    check.assert_clean()


# the guard flops of the main and of each channel under evr_top, as "Testbench nets" names them
MAIN_GUARD = "u_pid.u_writer.u_guard"
CHANNEL_GUARDS = {"lo": "g_rpr.u_rpr.u_lower.u_step.u_guard", "up": "g_rpr.u_rpr.u_upper.u_step.u_guard"}
GUARD_FLAGS = ("regulate_s0", "ramp_up_s0", "ramp_down_s0", "handback_s0", "mark_s1")
MAIN_CARRY = ("u_pid.u_writer.ki_carry", "u_pid.u_writer.ki_round_s1")


def guard_word(dut, scope):
    """The state word of one guard assembled from its field registers, None
    where one is missing or unknown."""
    word = 0
    for field, (bit, width) in GUARD_FIELDS.items():
        try:
            value = read_int(handle_at(dut, f"{scope}.{field}"))
        except AttributeError:
            return None
        if value is None:
            return None
        word |= (value & ((1 << width) - 1)) << bit
    return word


def guard_flops():
    """(owner, path, bit, when) of every guard flop: the word early and late
    in the frame, the flags, the mark and the carry late."""
    flops = []
    for owner, scope in (("main", MAIN_GUARD),) + tuple(CHANNEL_GUARDS.items()):
        for field, (_, width) in GUARD_FIELDS.items():
            for bit in range(width):
                flops.append((owner, f"{scope}.{field}", bit, LATE))
                flops.append((owner, f"{scope}.{field}", bit, EARLY))
        for name in GUARD_FLAGS:
            flops.append((owner, f"{scope}.{name}", 0, LATE))
    flops += [("main", path, 0, LATE) for path in MAIN_CARRY]
    return flops


def flip_guard(owner, path, bit):
    """The model's copy of an upset of a word field, made before the edge 0
    after the deposit."""
    field = path.split(".")[-1]

    def action(model):
        guard = model.guard if owner == "main" else model.shadow.guards[owner]
        guard.word ^= 1 << (GUARD_FIELDS[field][0] + bit)
    return action


@cocotb.test()
async def test_guard_upsets_restored(dut):
    """A single-bit upset of every windup guard flop of the main and of both
    shadow channels, one at a time while regulating with an error that
    changes sign, made after edge 2 and after edge 10 of an update. An upset
    of the main is reported by pid_state_err with the command strobe that the
    state check gives and repaired by the rollback, which loads the majority
    of the three words. An upset of a channel word read at edge 1 is masked,
    because the channel takes the main's word at the next edge 8, and the
    votes of the two updates that follow it pass the main's command. Where
    the upset word changes the channel's mark, the copy check rejects that
    one pair, which also passes the main's command. Three
    updates after each upset the three words are equal, and every command is
    that of the model, which takes the same upsets."""
    env = await regulating(dut)
    assert env.has_rpr, "the guard upsets need the shadow of the default build"
    pulses = Pulses(env)
    flops = guard_flops()
    env.err_script.extend(slow_error(6 * len(flops) + 200, amplitude=12, period=24))
    await env.clocks(20 * FRAME)
    start = env.clock
    model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre, shadow=True)
    model.run_at = env.run_at
    expected = []
    channel_windows = []
    differences = []
    missing = []
    for owner, path, bit, when in flops:
        try:
            handle = handle_at(dut, path)
        except AttributeError:
            missing.append(path)
            continue
        edge = env.updates[-1] + 2 * FRAME
        field = path.split(".")[-1]
        word_field = field in GUARD_FIELDS

        def deposit(env, handle=handle, bit=bit):
            value = read_int(handle)
            if value is not None:
                handle.value = value ^ (1 << bit)
        env.at(edge + when, deposit)
        if owner == "main":
            reported = edge if when < 6 else edge + FRAME
            model.state_errors.add(reported)
            expected.append((path, bit, when, reported + 6))
            if when == LATE and word_field:
                model.deposits[edge + FRAME] = flip_guard(owner, path, bit)
            elif path == MAIN_CARRY[0]:
                model.deposits[edge + FRAME] = flip_model("carry", bit)
        else:
            # read at the next edge 1 only from after edge 8
            if when == LATE and word_field:
                model.deposits[edge + FRAME] = flip_guard(owner, path, bit)
            channel_windows.append((path, bit, when, edge + FRAME, edge + 2 * FRAME))

        def compare(env, path=path, bit=bit, when=when):
            words = {"main": guard_word(dut, MAIN_GUARD)}
            words.update({name: guard_word(dut, scope) for name, scope in CHANNEL_GUARDS.items()})
            if len(set(words.values())) != 1 or None in words.values():
                differences.append((path, bit, when, words))
        env.at(edge + 3 * FRAME + LATE, compare)
        await env.until_clock(edge + 4 * FRAME)
    await env.clocks(8 * FRAME)

    check = PhaseCheck(env, model)
    check.run()
    seen = [clock for clock in pulses.state_err if clock >= start]
    wanted = [clock for _, _, _, clock in expected]
    votes = dict(check.votes)
    problems = []
    if missing:
        problems.append(f"guard nets named by the specification not found: {missing}")
    undetected = [entry for entry in expected if entry[3] not in seen]
    if undetected:
        problems.append(f"main guard upsets with no pid_state_err (path, bit, edge, clock): {undetected}")
    extra = [clock for clock in seen if clock not in wanted]
    if extra:
        problems.append(f"pid_state_err in clocks {extra} with no main upset reported there")
    unmasked = []
    for path, bit, when, *window in channel_windows:
        cases = [votes.get(edge) for edge in window]
        if any(case not in ("inside", "close", "reject") for case in cases) or cases.count("reject") > 1:
            unmasked.append((path, bit, when, cases))
    if unmasked:
        problems.append(f"channel guard upsets not masked by the votes after them: {unmasked}")
    if differences:
        problems.append(f"guard words differ three updates after the upset: {differences[:6]}")
    if check.mismatches or check.apb_mismatches:
        problems.append(f"{len(check.mismatches)} command and {len(check.apb_mismatches)} register mismatches "
                        f"with the model\n{check.report()}")
    dut._log.info(f"{len(flops)} guard upsets, {len(expected)} of the main; pid_state_err in {len(seen)} clocks")
    assert not problems, "\n".join(problems)
