import random
from collections import deque

import cocotb

import evr_model
from evr_env import bring_up, commit
from regmap import RegMap
from test_prot_random import applied
from test_prot_top import FRAME, bit, check_known, check_no_fault, expect_latch, field, frames, regulating
from test_units_ref import tmr_copies
from twins import resolve


def quiet_writes(dut):
    """The widest cross-check tolerance, so a Vout away from the DAC code
    raises no ADC fault."""
    from regmap import RegMap
    m = RegMap()
    return [(m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG")))]


async def recover(env):
    """Clears every fault with enable low and brings the rail up again."""
    m = env.map
    await env.write_ok(m.addr("CTRL"), 0)
    env.set("en_pin_i", 0)
    await env.clocks(4)
    await env.write_ok(m.addr("FAULT"), 0xFFFFFFFF)
    await env.write_ok(m.addr("PHASE_FAULT"), 0xFF)
    await env.until(lambda: env.run_state == evr_model.RUN_OFF, FRAME * 2000, "OFF")
    assert await env.read_ok(m.addr("FAULT")) == 0
    await bring_up(env)


async def count_run(env, register, count, feed, over, what):
    """With the count field at count, a run one sample short followed by a
    sample inside trips nothing, and a full run latches at its last sample."""
    m = env.map
    word = m.put(register, "COUNT", count, m.reset(register))
    await commit(env, [(m.addr(register), word)])
    # the applied word loads at the edge 0 after the landing
    await frames(env, 2)
    minimum = {"OV": 1, "UV": 2, "OT": 2}[register]
    need = max(count, minimum)
    start = env.clock
    adc = feed(need - 1, True)
    await frames(env, need + 3)
    check_no_fault(env, start, f"{what}, count {count}: {need - 1} samples")
    feed(need, False)
    latch = await expect_latch(env, start, adc, over, f"{what}, count {count}", limit=need + 4)
    runs = [edge for edge, code, _, asked in adc.valids if asked is not None and start < edge <= latch and over(code)]
    assert len(runs) == 2 * need - 1, f"{what}, count {count}: latched after {len(runs)} samples over, " \
                                      f"{need - 1} + {need} expected"
    await recover(env)


@cocotb.test()
async def test_detection_counts(dut):
    """OVP, UVP and over-temperature latch on exactly COUNT consecutive
    samples, with counts below the minimum acting as the minimum and a
    count of 15, and a sample inside the limit restarts the run."""
    env = await regulating(dut, quiet_writes(dut))
    m = env.map
    ov_limit = field(env, "OV", "LIMIT")
    uv_limit = field(env, "UV", "LIMIT")
    ot_limit = field(env, "OT", "LIMIT")

    def vout_run(code):
        def feed(samples, then_inside):
            env.vout_script.extend([code] * samples + ([1500] if then_inside else []))
            return env.vout
        return feed

    def temp_run(samples, then_inside):
        values = deque([ot_limit + 3] * samples + ([260] if then_inside else []))
        env.temp_code = lambda env: values.popleft() if values else 260
        return env.temp

    for count in (0, 1, 4, 15):
        await count_run(env, "OV", count, vout_run(ov_limit + 2), lambda code: code > ov_limit, "OVP")
    for count in (1, 3):
        await count_run(env, "UV", count, vout_run(uv_limit - 2), lambda code: code < uv_limit, "UVP")
    for count in (0, 5):
        await count_run(env, "OT", count, temp_run, lambda code: code > ot_limit, "over-temperature")


@cocotb.test()
async def test_phase_runs(dut):
    """Phase OCP runs are counted per phase over its own samples: with COUNT 1
    no phase at its limit trips, with COUNT 3 two samples over, one inside and
    two over again trip nothing, interleaved runs of two phases trip nothing
    until one phase has three in a row, which latches at its third sample."""
    env = await regulating(dut)
    m = env.map
    limit = field(env, "OCP_PHASE", "LIMIT")
    scripts = {k: deque() for k in range(env.phases)}
    env.iph_source = lambda env, phase: scripts[phase].popleft() if scripts[phase] else 40

    async def set_count(count):
        await commit(env, [(m.addr("OCP_PHASE"), m.put("OCP_PHASE", "COUNT", count, m.reset("OCP_PHASE")))])
        await frames(env, 2)

    await set_count(1)
    start = env.clock
    # four phases at the limit keep the total below the total OCP level
    for k in range(4):
        scripts[k].extend([limit] * 3)
    await frames(env, 6)
    check_no_fault(env, start, "phase samples at the limit with COUNT 1")

    await set_count(3)
    start = env.clock
    scripts[2].extend([limit + 1, limit + 1, 40, limit + 1, limit + 1, 40])
    scripts[5].extend([limit + 5, limit + 5, 0, limit + 5, limit + 5])
    await frames(env, 10)
    check_no_fault(env, start, "phase OCP runs one sample short")

    scripts[6].extend([limit + 9] * 3)
    latch = await expect_latch(env, start, env.iph, lambda code: code == limit + 9, "phase OCP on phase 6", limit=8)
    third = [edge for edge, code, tag, asked in env.iph.valids if tag == 6 and code == limit + 9 and edge > start][2]
    assert third <= latch, f"phase OCP latched at edge {latch}, before the third sample at edge {third}"
    assert await env.read_ok(m.addr("PHASE_FAULT")) == 1 << 6


@cocotb.test()
async def test_signed_current_limits(dut):
    """The total and phase current compares are signed: a negative OCP.LIMIT
    trips on a positive total and not on a total below it, and a negative
    OCP_PHASE.LIMIT trips on a sample of zero."""
    env = await regulating(dut)
    m = env.map
    negative = -100 & 0x1FFF
    env.iph_codes = [-20] * env.phases
    await frames(env, 4)
    start = env.clock
    await commit(env, [(m.addr("OCP"), m.put("OCP", "LIMIT", negative, m.reset("OCP")))])
    await frames(env, 8)
    check_no_fault(env, start, "a total of -160 A codes below a limit of -100")
    env.iph_codes = [0] * env.phases
    await env.until(lambda: env.fault_n == 0, FRAME * 8, "total OCP with a negative limit")
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "OCP")
    env.iph_codes = [40] * env.phases
    await commit(env, [(m.addr("OCP"), m.reset("OCP"))])
    await recover(env)

    env.iph_codes = [-30] * env.phases
    await frames(env, 2)
    await commit(env, [(m.addr("OCP_PHASE"), m.put("OCP_PHASE", "LIMIT", -5 & 0x3FF, m.reset("OCP_PHASE")))])
    start = env.clock
    await frames(env, 6)
    check_no_fault(env, start, "phase samples of -30 below a phase limit of -5")
    env.iph_codes[4] = 0
    await env.until(lambda: env.fault_n == 0, FRAME * 6, "phase OCP with a negative limit")
    assert await env.read_ok(m.addr("PHASE_FAULT")) == 1 << 4


@cocotb.test()
async def test_arming(dut):
    """Samples over the OVP and OCP limits in OFF trip nothing and leave no
    count behind: after the enable the latch needs a full run of samples
    taken in the running states."""
    env = await regulating(dut)
    m = env.map
    ov_limit = field(env, "OV", "LIMIT")
    await commit(env, [(m.addr("SD_SLEW"), (1 << 18) - 1)])
    await env.write_ok(m.addr("CTRL"), 0)
    await env.until(lambda: env.run_state == evr_model.RUN_OFF, FRAME * 2000, "OFF")
    await commit(env, [(m.addr("OV"), m.put("OV", "COUNT", 3, m.reset("OV")))])
    start = env.clock
    env.vout_source = lambda env: ov_limit + 5
    env.iph_codes = [field(env, "OCP_PHASE", "LIMIT") + 4] * env.phases
    await frames(env, 8)
    check_no_fault(env, start, "OVP and OCP samples in OFF")
    env.iph_codes = [40] * env.phases
    await frames(env, 2)
    await env.write_ok(m.addr("CTRL"), 1)
    await env.until(lambda: env.fault_n == 0, FRAME * 10, "OVP after the enable")
    latch = env.clock
    armed = [clock for clock, state in env.run_trace if state == evr_model.RUN_SOFT_START and clock > start][0]
    runs = [edge for edge, code, _, asked in env.vout.valids if asked is not None and armed < edge <= latch]
    assert len(runs) >= 3, f"OVP latched at edge {latch} after {len(runs)} samples in soft start, count 3"
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "OVP")


@cocotb.test()
async def test_uvlo_hysteresis(dut):
    """UVLO sets after UVLO.COUNT samples below OFF, stays set between OFF
    and ON, and clears after COUNT samples above ON, after which soft start
    runs again; STATUS.UVLO follows."""
    env = await regulating(dut, quiet_writes(dut))
    m = env.map
    off = field(env, "UVLO", "OFF")
    on = field(env, "UVLO", "ON")
    await commit(env, [(m.addr("UVLO"), m.put("UVLO", "COUNT", 3, m.reset("UVLO")))])
    await frames(env, 2)
    codes = deque([off - 1, off - 1, 600, off - 1, off - 1])
    env.vin_code = lambda env: codes.popleft() if codes else 600
    await frames(env, 8)
    assert env.run_state == evr_model.RUN_REGULATE, "UVLO after two low samples with COUNT 3"
    env.vin_code = off - 1
    await env.until(lambda: env.run_state == evr_model.RUN_OFF, FRAME * 5, "UVLO")
    low = [edge for edge, code, _, _ in env.vin.valids if code == off - 1]
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "UVLO", status) == 1
    env.vin_code = (off + on) // 2 if on > off + 1 else on
    await frames(env, 8)
    assert m.get("STATUS", "UVLO", await env.read_ok(m.addr("STATUS"))) == 1, "UVLO cleared between OFF and ON"
    codes = deque([on + 1, on + 1, on, on + 1, on + 1])
    env.vin_code = lambda env: codes.popleft() if codes else on
    await frames(env, 8)
    assert m.get("STATUS", "UVLO", await env.read_ok(m.addr("STATUS"))) == 1, "UVLO cleared by runs of two samples"
    env.vin_code = on + 1
    await env.until(lambda: env.run_state == evr_model.RUN_SOFT_START, FRAME * 5, "soft start after UVLO")
    assert await env.read_ok(m.addr("FAULT")) == 0
    assert len(low) >= 3


@cocotb.test()
async def test_protection_tmr_upsets(dut):
    """Single-copy upsets in every triplicated register of the protection
    unit while regulating: no fault, no change of run state or power good,
    the copy is rewritten at the next edge, and WARN.TMR is set."""
    env = await regulating(dut)
    m = env.map
    await env.until(lambda: env.pgood == 1, FRAME * 200, "power good")
    await env.write_ok(m.addr("WARN"), 0xFFFFFFFF)
    tmr_bit = bit(env, "WARN", "TMR")
    assert await env.read_ok(m.addr("WARN")) & tmr_bit == 0
    registers = tmr_copies("u_prot.")
    assert len(registers) >= 10, f"only {len(registers)} triplicated registers found in u_prot"
    rng = random.Random(91)
    start = env.clock
    rewrites = []
    for register, copies in sorted(registers.items()):
        for _ in range(3):
            await env.clocks(rng.randrange(2, FRAME))
            victim = rng.randrange(3)
            name, width = copies[victim]
            handle = resolve(dut, name)
            others = [resolve(dut, copies[k][0]) for k in range(3) if k != victim]
            flip = 1 << rng.randrange(width)

            def deposit(env, handle=handle, flip=flip):
                handle.value = int(handle.value) ^ flip
            env.at(env.clock + 1, deposit)
            await env.clocks(2)
            rewrites.append((name, int(handle.value), int(others[0].value), int(others[1].value)))
    for name, seen, first, second in rewrites:
        assert first == second == seen, f"{name} holds {seen:#x} a clock after the upset, the others {first:#x}"
    check_no_fault(env, start, "single-copy upsets in the protection unit")
    assert [state for clock, state in env.run_trace if clock > start] == [], "the run state moved"
    assert all(entry[5] == 1 for entry in env.pin_trace if entry[0] > start), "power good dropped"
    assert await env.read_ok(m.addr("FAULT")) == 0
    assert await env.read_ok(m.addr("WARN")) & tmr_bit, "no WARN.TMR after the upsets"
    dut._log.info(f"{len(rewrites)} upsets in {len(registers)} registers")


@cocotb.test()
async def test_discharge_negative_limit(dut):
    """During an OVP discharge each active phase keeps its low side on until
    its latest sample falls below -OCP_NEG, is tri-stated until the sample
    rises above floor(-OCP_NEG/2), and every phase is tri-stated once Vout
    falls below OV_END. Two phases cross the limit at different times, one
    of them at the limit exactly, which is not below it."""
    env = await regulating(dut, quiet_writes(dut))
    m = env.map
    negative = 120
    await commit(env, [(m.addr("OCP_NEG"), negative)])
    await frames(env, 2)
    ov_limit = field(env, "OV", "LIMIT")
    env.vout_source = lambda env: ov_limit + 40
    await env.until(lambda: env.fault_n == 0, FRAME * 6, "OVP")
    await frames(env, 2)
    assert env.pwm_en == 0xFF, f"pwm_en_o {env.pwm_en:#x} at the start of the discharge"
    release = -(negative // 2) if negative % 2 == 0 else -(negative // 2) - 1
    steps = (
        ({1: -negative}, 0xFF),
        ({1: -negative - 1}, 0xFF & ~0x02),
        ({1: release, 6: -negative - 30}, 0xFF & ~0x42),
        ({1: release + 1, 6: -negative - 30}, 0xFF & ~0x40),
        ({6: release + 1}, 0xFF),
    )
    for codes, expected in steps:
        env.iph_codes = [10] * env.phases
        for phase, code in codes.items():
            env.iph_codes[phase] = code
        await frames(env, 2)
        assert env.pwm_en == expected, f"pwm_en_o {env.pwm_en:#x} with currents {codes}, expected {expected:#x}"
    ov_end = m.reset("OV_END")
    env.vout_source = lambda env: ov_end - 1
    await frames(env, 3)
    assert env.pwm_en == 0, f"pwm_en_o {env.pwm_en:#x} after Vout fell below OV_END"


# an odd limit, so floor(-OCP_NEG/2) differs from the truncated half
NEGATIVE_LIMIT = 151


def negative_limit_writes(dut):
    return quiet_writes(dut) + [(RegMap().addr("OCP_NEG"), NEGATIVE_LIMIT)]


def predicted_enables(env, cfg, since, first, last):
    """pwm_en_o per clock from first to last as the model gives it: in the
    clock after edge c, the state after the samples captured up to edge
    c - 2, in capture order, with all eight phases active. The model runs
    from REGULATE, which the rail holds at clock since, and takes every
    current sample from reset and the Vout samples captured after since.
    Each clock also holds the last current sample of every phase that the
    prediction took (capture edge, code)."""
    for edge, _, tag, asked in env.iph.valids:
        if edge <= last:
            assert asked is not None and tag == asked, \
                f"current sample at edge {edge} with tag {tag}, asked {asked}: not an accepted sample"
    for edge, _, _, asked in env.vout.valids:
        if since < edge <= last:
            assert asked is not None, f"Vout strobe at edge {edge} with no start behind it"
    samples = [(edge, "VOUT", code, None) for edge, code, _, _ in env.vout.valids if since < edge <= last]
    samples += [(edge, "IPH", evr_model.signed(code, env.iph.width), tag) for edge, code, tag, _ in env.iph.valids
                if edge <= last]
    samples.sort(key=lambda sample: sample[0])
    model = evr_model.Protection(env.phases)
    model.uvlo = False
    model.run = evr_model.RUN_REGULATE
    latest = [None] * env.phases
    predicted = {}
    index = 0
    for clock in range(1, last + 1):
        while index < len(samples) and samples[index][0] <= clock - 2:
            edge, kind, code, tag = samples[index]
            if kind == "VOUT":
                # power good is not predicted, so the DAC code is left out
                model.on_vout(code, code, cfg)
            else:
                model.on_iph(tag, code, cfg)
                latest[tag] = (edge, code)
            index += 1
        if clock >= first:
            predicted[clock] = (model.pwm_enable_mask(0xFF), tuple(latest))
    return predicted


def check_enables(env, predicted, what, latch=None):
    """pwm_o low and pwm_en_o as predicted in every clock, where a phase whose
    pulse the kill at edge latch ended keeps pwm_en_o high in the clock after
    that edge; returns the falls and rises of the predicted bits per phase."""
    check_known(env, what)
    mismatches = []
    falls = [0] * env.phases
    rises = [0] * env.phases
    before = None
    for clock in sorted(predicted):
        expected, latest = predicted[clock]
        if latch is not None and clock == latch + 1:
            expected |= env.pins_at(latch)[1]
        _, pwm, pwm_en, _, _, _ = env.pins_at(clock)
        if pwm != 0:
            mismatches.append(f"clock {clock}: pwm_o {pwm:#x} during the discharge")
        for k in range(env.phases):
            seen_bit = pwm_en >> k & 1
            expected_bit = expected >> k & 1
            if seen_bit != expected_bit:
                sample = "none" if latest[k] is None else f"captured at edge {latest[k][0]}, code {latest[k][1]}"
                mismatches.append(f"clock {clock}, phase {k}: pwm_en_o bit {seen_bit}, expected {expected_bit} "
                                  f"(last sample of the phase {sample})")
            if before is not None and before >> k & 1 != expected_bit:
                if expected_bit:
                    rises[k] += 1
                else:
                    falls[k] += 1
        before = expected
    assert not mismatches, f"{what}: {len(mismatches)} differences, first:\n" + "\n".join(mismatches[:6])
    return falls, rises


@cocotb.test()
async def test_discharge_negative_limit_timing(dut):
    """During an OVP discharge, with a seeded random sequence of current codes
    on five phases around -OCP_NEG and floor(-OCP_NEG/2), exactly at both and
    one above the re-enable level, pwm_en_o of every phase in every clock of
    the window equals the reference model's negative-limit state after the
    current samples captured up to two edges before, and pwm_o stays low.
    The window sees at least 20 falls and 20 rises on at least three phases,
    and after it FAULT holds only OVP and STATUS.DISCHARGE is still set."""
    env = await regulating(dut, negative_limit_writes(dut))
    m = env.map
    cfg = applied(negative_limit_writes(dut))
    release = (-NEGATIVE_LIMIT) // 2
    ov_limit = field(env, "OV", "LIMIT")
    start = env.clock
    env.vout_source = lambda env: ov_limit + 40
    latch = await expect_latch(env, start, env.vout, lambda code: code > ov_limit, "OVP")
    await frames(env, 1)
    first = env.clock

    # random codes per phase
    pools = (
        (-NEGATIVE_LIMIT - 1, -NEGATIVE_LIMIT - 25, -400),
        (-NEGATIVE_LIMIT, -100, release),
        (release + 1, 0, 60),
    )
    drawn = {k: random.Random(57 + k) for k in (0, 2, 3, 5, 7)}

    def current(env, phase):
        if phase not in drawn:
            return 10
        return drawn[phase].choice(drawn[phase].choice(pools))
    env.iph_source = current
    await frames(env, 64)
    last = env.clock
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "OVP")
    assert m.get("STATUS", "DISCHARGE", await env.read_ok(m.addr("STATUS"))) == 1

    predicted = predicted_enables(env, cfg, start, first, last)
    falls, rises = check_enables(env, predicted, "negative limit in the discharge")
    codes = [evr_model.signed(code, env.iph.width) for edge, code, _, _ in env.iph.valids if first - 2 <= edge <= last - 2]
    for code in (-NEGATIVE_LIMIT, release, release + 1):
        assert codes.count(code) >= 5, f"only {codes.count(code)} samples at code {code} in the window"
    flipped = [k for k in range(env.phases) if falls[k] and rises[k]]
    assert sum(falls) >= 20 and sum(rises) >= 20 and len(flipped) >= 3, \
        f"window from clock {first} to {last}: falls {falls}, rises {rises}"
    dut._log.info(f"latch at edge {latch}, clocks {first} to {last}: falls {falls}, rises {rises}")


@cocotb.test()
async def test_discharge_starts_with_negative_limit_state(dut):
    """A phase whose last current sample before the OVP latch is below
    -OCP_NEG starts the discharge tri-stated from the edge after the latch,
    stays so through a sample at floor(-OCP_NEG/2), and is enabled again in
    the clock after the second edge after the capture of its first sample
    above it. A phase last sampled at -OCP_NEG, and one that fell below it
    and came back before the latch, hold their low sides on. Every clock
    from the edge after the latch matches the reference model."""
    env = await regulating(dut, negative_limit_writes(dut))
    cfg = applied(negative_limit_writes(dut))
    release = (-NEGATIVE_LIMIT) // 2
    ov_limit = field(env, "OV", "LIMIT")
    env.iph_codes[3] = -NEGATIVE_LIMIT - 10
    env.iph_codes[5] = -NEGATIVE_LIMIT
    env.iph_codes[6] = -300
    await frames(env, 2)
    env.iph_codes[6] = release + 1
    await frames(env, 3)
    start = env.clock
    env.vout_source = lambda env: ov_limit + 40
    latch = await expect_latch(env, start, env.vout, lambda code: code > ov_limit, "OVP")
    await frames(env, 2)
    env.iph_codes[3] = release
    await frames(env, 2)
    env.iph_codes[3] = release + 1
    await frames(env, 3)
    last = env.clock

    phase_3 = [(edge, evr_model.signed(code, env.iph.width)) for edge, code, tag, _ in env.iph.valids if tag == 3]
    before = [code for edge, code in phase_3 if edge < latch]
    assert before and before[-1] < -NEGATIVE_LIMIT, f"phase 3 samples before the latch: {before[-3:]}"
    back = [edge for edge, code in phase_3 if edge > latch and code > release][0]
    assert any(code == release for edge, code in phase_3 if latch < edge < back), \
        "no sample at the re-enable level before the return"
    ended = env.pins_at(latch)[1] >> 3 & 1
    for clock in range(latch + 1, last + 1):
        expected = int(clock >= back + 2 or (clock == latch + 1 and ended))
        seen = env.pins_at(clock)[2] >> 3 & 1
        assert seen == expected, f"clock {clock}: phase 3 pwm_en_o bit {seen}, expected {expected} " \
                                 f"(latch at edge {latch}, first sample above {release} captured at edge {back})"
    check_enables(env, predicted_enables(env, cfg, start, latch + 1, last), "discharge start", latch)
