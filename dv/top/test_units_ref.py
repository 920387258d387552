import random

import cocotb

import evr_model
from evr_env import Env, LoopCheck, commit
from twins import list_flops, resolve

FRAME = 16


def reference_env(dut):
    env = Env(dut)
    # vout follows the DAC code and the cross-check is wide, so no check trips
    env.vout_source = lambda env: env.dac_code
    env.dac_trace = []

    def record(env, clock):
        env.dac_trace.append((clock, env.dac_code))
    env.hooks.append(record)
    return env


def quiet_writes(env):
    m = env.map
    return [(m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG")))]


async def enable(env, ss_slew):
    m = env.map
    await commit(env, quiet_writes(env) + [(m.addr("SS_SLEW"), ss_slew)])
    await env.write_ok(m.addr("CTRL"), 1)
    env.set("en_pin_i", 1)


async def read_reference(env, updates):
    """REF and DAC read back to back for the given number of updates."""
    m = env.map
    end = env.clock + FRAME * updates
    while env.clock < end:
        await env.read(m.addr("REF"))
        await env.read(m.addr("DAC"))


def check_reference(env, dut):
    model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre)
    check = LoopCheck(env, model)
    check.run()
    assert not check.mismatches and not check.apb_mismatches, \
        f"{len(check.mismatches)} command and {len(check.apb_mismatches)} register mismatches\n{check.report()}"

    # the DAC pin in the clock after each model change at edge 0 + 2
    # the check models only the updates whose edge 0 lies at or before its horizon, so the pin is
    # compared up to edge 0 + 2 of the last of them, where a later update could first move it
    changes = model.timeline.get("DAC", [])
    trace = dict(env.dac_trace)
    horizon = env.clock - check.TRIM_LATENCY - 2
    last = min(max(trace), horizon + 2)
    compared = 0
    for index, (edge, value) in enumerate(changes):
        following = changes[index + 1][0] if index + 1 < len(changes) else last + 1
        for clock in range(edge, min(following, last + 1)):
            assert trace[clock] == value, f"dac_code_o {trace[clock]} in clock {clock}, model {value} from edge {edge}"
            compared += 1
    dut._log.info(f"{len(check.results)} updates and {compared} clocks of dac_code_o checked")
    return model


@cocotb.test()
async def test_soft_start_slews(dut):
    """Soft start at an SS_SLEW of 3, then at a slew that does not divide the
    target, landing exactly on VID; every REF, DAC and DAC pin value against
    the model."""
    env = reference_env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    await enable(env, 3)
    await read_reference(env, 12)
    await commit(env, [(m.addr("SS_SLEW"), 200_003)])
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 40000, "REGULATE")
    await read_reference(env, 6)
    assert await env.read_ok(m.addr("REF")) == m.reset("VID") << 16
    check_reference(env, dut)


@cocotb.test()
async def test_dvid_load_line_and_clamp(dut):
    """DVID up and down, a slew of 0 that holds R, a new VID in mid-ramp, the
    load line at 0, 120 and above 256 with large currents, and the DAC clamp
    at 0 and at 4095."""
    env = reference_env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    await enable(env, (1 << 18) - 1)
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 40000, "REGULATE")
    env.iph_codes = [180, 200, 170, 210, 190, 200, 185, 195]
    steps = (
        (1700, 200_000, 0),
        (1650, 0, 120),
        (1400, 90_001, 120),
        (1600, 500_000, 300),
        (1300, 262_143, 511),
    )
    for vid, slew, loadline in steps:
        await commit(env, [(m.addr("VID"), vid), (m.addr("DVID_SLEW"), slew), (m.addr("LOADLINE"), loadline)])
        await read_reference(env, 14)
    # a new target while the ramp toward the last one runs
    await commit(env, [(m.addr("VID"), 1700), (m.addr("DVID_SLEW"), 70_000), (m.addr("LOADLINE"), 0)])
    await env.clocks(FRAME * 3)
    await commit(env, [(m.addr("VID"), 1550)])
    await read_reference(env, 20)
    # the clamp at the top of the DAC range, with the OV limit out of reach
    env.iph_codes = [-150] * 8
    await commit(env, [(m.addr("OV"), m.put("OV", "LIMIT", 4095, m.reset("OV"))), (m.addr("VID"), 4095),
                       (m.addr("DVID_SLEW"), 262_143), (m.addr("LOADLINE"), 100)])
    await env.until(lambda: env.dac_code == 4095, FRAME * 800, "the DAC clamp at 4095")
    await read_reference(env, 6)
    assert env.run_state == evr_model.RUN_REGULATE, "the rail left REGULATE on the way up"
    codes = {value for _, value in env.dac_trace}
    assert 4095 in codes, f"the DAC code never reached its upper clamp: {min(codes)} to {max(codes)}"
    check_reference(env, dut)


@cocotb.test()
async def test_soft_stop_and_off(dut):
    """Soft stop at an SD_SLEW of 5 and at a fast slew down to 0 with the
    droop still applied, then DAC 0 in OFF whatever the current."""
    env = reference_env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    await enable(env, (1 << 18) - 1)
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 40000, "REGULATE")
    env.iph_codes = [160] * 8
    await commit(env, [(m.addr("SD_SLEW"), 5), (m.addr("LOADLINE"), 200)])
    await env.write_ok(m.addr("CTRL"), 0)
    await read_reference(env, 10)
    await commit(env, [(m.addr("SD_SLEW"), 262_143)])
    await env.until(lambda: env.run_state == evr_model.RUN_OFF, 20000, "OFF")
    await read_reference(env, 8)
    assert env.dac_code == 0, f"DAC code {env.dac_code} in OFF"
    assert 0 in {value for clock, value in env.dac_trace if env.run_at(clock) == evr_model.RUN_SOFT_STOP}, \
        "the droop never clamped the DAC code at 0 during soft stop"
    check_reference(env, dut)


@cocotb.test()
async def test_zero_slews_act_as_one(dut):
    """An SS_SLEW or SD_SLEW of 0 moves R by 1 per update, so both ramps end."""
    env = reference_env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    await enable(env, 0)
    await read_reference(env, 8)
    await commit(env, [(m.addr("SS_SLEW"), (1 << 18) - 1)])
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 40000, "REGULATE")
    await commit(env, [(m.addr("SD_SLEW"), 0)])
    await env.write_ok(m.addr("CTRL"), 0)
    await read_reference(env, 8)
    model = check_reference(env, dut)
    values = [value for _, value in model.timeline["REF"]]
    steps = {after - before for before, after in zip(values, values[1:])}
    assert 1 in steps and -1 in steps, f"R never moved by 1 both ways with a slew of 0: steps {sorted(steps)}"


def tmr_copies(prefix):
    """The copies of every triplicated register under the given instance,
    {register: [copy 0, copy 1, copy 2]}, from the elaborated design."""
    widths, _, _ = list_flops()
    groups = {}
    for name, width in widths.items():
        if not name.startswith(prefix):
            continue
        parts = name.split(".")
        if len(parts) >= 2 and parts[-1] == "q" and parts[-2] in ("u_copy0", "u_copy1", "u_copy2"):
            groups.setdefault(".".join(parts[:-2]), {})[parts[-2]] = (name, width)
    return {register: [copies[f"u_copy{k}"] for k in range(3)] for register, copies in groups.items()
            if len(copies) == 3}


@cocotb.test()
async def test_reference_tmr_upsets(dut):
    """Single-copy upsets deposited into every triplicated register of the
    reference unit while a DVID ramp runs: the voted reference, droop and DAC
    code stay those of the model, the upset copy is rewritten at the next
    edge, and WARN.TMR is set, only after the first upset."""
    env = reference_env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    tmr_bit = 1 << m.lsb("WARN", "TMR")
    assert await env.read_ok(m.addr("WARN")) & tmr_bit == 0, "WARN.TMR set after reset"
    await enable(env, (1 << 18) - 1)
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 40000, "REGULATE")
    assert await env.read_ok(m.addr("WARN")) & tmr_bit == 0, "WARN.TMR set without an upset"
    env.iph_codes = [150] * 8
    await commit(env, [(m.addr("LOADLINE"), 90), (m.addr("VID"), 1600), (m.addr("DVID_SLEW"), 40_000)])

    registers = tmr_copies("u_ref.")
    assert len(registers) >= 3, f"fewer triplicated registers in u_ref than the reference, droop and DAC: {registers}"
    rng = random.Random(31)
    rewrites = []
    loads = []
    for register, copies in sorted(registers.items()):
        for trial in range(6):
            await env.clocks(rng.randrange(3, 2 * FRAME))
            if trial >= 4:
                # into the clock before an edge 0, where the register loads
                # while its upset copy still disagrees
                await env.until(lambda: env.updates[-1] == env.clock + 1, 2 * FRAME, "an update strobe")
                await env.clocks(FRAME - 1)
                loads.append(env.clock + 2)
            victim = rng.randrange(3)
            name, width = copies[victim]
            handle = resolve(dut, name)
            others = [resolve(dut, copies[k][0]) for k in range(3) if k != victim]
            flip = 1 << rng.randrange(width)

            def deposit(env, handle=handle, flip=flip):
                value = int(handle.value)
                handle.value = value ^ flip
            clock = env.clock + 1
            env.at(clock, deposit)
            await env.clocks(2)
            rewrites.append((name, int(handle.value), int(others[0].value), int(others[1].value)))
        await read_reference(env, 2)
    for name, seen, first, second in rewrites:
        assert first == second == seen, f"{name} holds {seen:#x} a clock after the upset, the others {first:#x}"
    assert await env.read_ok(m.addr("WARN")) & tmr_bit, "no WARN.TMR after the upsets"
    assert loads and all(edge in env.updates for edge in loads), f"upsets meant for an edge 0 missed it: {loads}"
    # the checks read no WARN, so the model need not know of the upsets
    check_reference(env, dut)
