import math
import random
import re
from pathlib import Path

import cocotb

import evr_model
from windup_guard import NEGATIVE, NONE, POSITIVE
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
           "u_writer.guard_neg": "guard_neg", "u_writer.guard_pos": "guard_pos", "u_writer.guard_seen": "guard_seen"}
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
GUARD_SIGNS = {"guard_neg": NEGATIVE, "guard_pos": POSITIVE}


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
        if kind == "guard_seen":
            model.guard.seen = not model.guard.seen
            return
        if kind in GUARD_SIGNS:
            # the guard state is carried, and neither the rollback nor the
            # re-anchor restores it ("Windup guard"), so the model takes the
            # same upset; both sign flops set has no meaning and is not made
            flipped = GUARD_SIGNS[kind]
            assert model.guard.guarded in (NONE, flipped), f"{kind} upset with the guard at {model.guard.guarded}"
            model.guard.guarded = NONE if model.guard.guarded == flipped else flipped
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
