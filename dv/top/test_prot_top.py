import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import evr_model
from evr_env import Env, bring_up, commit

FRAME = 16
FAULT_ALL = (1 << len(evr_model.FAULT_BITS)) - 1
# a sample counts in the clock of its valid strobe, which leaves open whether
# the latch is at the edge that samples the strobe or at the next one, so the
# latch may follow the sample's valid edge by one edge
LATCH_WINDOW = 1


REPEAT_WARNINGS = ("ERR_REPEAT", "VOUT_REPEAT", "VIN_REPEAT", "IPH_REPEAT", "TEMP_REPEAT")


def bit(env, register, name):
    return 1 << env.map.lsb(register, name)


def field(env, register, name):
    """A field's reset value, as the include places it."""
    return env.map.get(register, name, env.map.reset(register))


async def regulating(dut, writes=(), latencies=None):
    env = Env(dut, latencies=latencies)
    await env.start()
    await env.release_resets()
    await bring_up(env, list(writes))
    return env


def fault_fall(env, since):
    for entry in env.pin_trace:
        if entry[0] >= since and entry[3] == 0:
            return entry[0]
    return None


def latched(env):
    """True in the clock after a latch edge, also for a bit that latches while
    FAULT already holds another one."""
    return env.read_net("prot_fault_evt") != 0


def record_latches(env):
    clocks = []

    def hook(env, clock):
        if latched(env):
            clocks.append(clock)
    env.hooks.append(hook)
    return clocks


def last_valid(adc, code_test, before):
    edges = [edge for edge, code, _, asked in adc.valids if asked is not None and edge <= before and code_test(code)]
    return edges[-1] if edges else None


def check_known(env, what):
    assert not env.unknown, f"{what}: outputs unknown from clock {env.unknown[0][0]}: {env.unknown[0][1]}"


def check_no_fault(env, since, what):
    check_known(env, what)
    fall = fault_fall(env, since)
    assert fall is None, f"{what}: fault_n_o fell in clock {fall}"


def check_kill(env, latch, enabled, what):
    """From the edge after the latch, pwm_o is low and only the given stages
    stay enabled. A stage whose pulse the kill ended may stay enabled for the
    one clock after pwm_o falls that drives the delay-cell extension."""
    check_known(env, what)
    high_at_latch = env.pins_at(latch)[1]
    for clock in range(latch + 1, env.clock + 1):
        _, pwm, pwm_en, _, _, _ = env.pins_at(clock)
        expected = enabled(clock) if callable(enabled) else enabled
        extension = high_at_latch if clock == latch + 1 else 0
        assert pwm == 0, f"{what}: pwm_o {pwm:#x} in clock {clock}, latch at edge {latch}"
        assert pwm_en & ~extension == expected & ~extension and pwm_en & ~(expected | extension) == 0, \
            f"{what}: pwm_en_o {pwm_en:#x} in clock {clock}, expected {expected:#x}"


async def frames(env, count):
    await env.clocks(FRAME * count)


async def expect_latch(env, since, adc, code_test, what, limit=6):
    await env.until(lambda: latched(env), FRAME * limit, what)
    latch = env.clock
    sample = last_valid(adc, code_test, latch)
    assert sample is not None and sample <= latch <= sample + LATCH_WINDOW, \
        f"{what}: latch at edge {latch}, last qualifying sample captured at edge {sample}"
    env.dut._log.info(f"{what}: latched at edge {latch}, {latch - sample} edges after the sample's valid edge")
    return latch


async def clear_with_enable_low(env, register, mask):
    """A clear with enable high is ignored; with enable low it clears."""
    m = env.map
    await env.write_ok(m.addr(register), mask)
    assert await env.read_ok(m.addr(register)) & mask == mask, f"{register} {mask:#x} cleared with enable high"
    await env.write_ok(m.addr("CTRL"), 0)
    await env.clocks(4)
    await env.write_ok(m.addr(register), mask)
    value = await env.read_ok(m.addr(register))
    assert value & mask == 0, f"{register} reads {value:#x} after a clear with enable low"


@cocotb.test()
async def test_ovp_latch_and_discharge(dut):
    """OVP: one sample short does not trip; the latch turns pwm_o low within two
    clocks with the low sides on; a phase below -OCP_NEG is tri-stated until it
    rises above -OCP_NEG/2; Vout below OV_END ends the discharge; the fault
    clears only with enable low."""
    env = await regulating(dut)
    m = env.map
    await env.write_ok(m.addr("IRQ_FAULT_EN"), bit(env, "FAULT", "OVP"))
    limit = field(env, "OV", "LIMIT")
    start = env.clock
    env.vout_script.extend([limit + 1, limit, limit + 1])
    await frames(env, 6)
    check_no_fault(env, start, "OVP after non-consecutive samples")

    env.vout_script.extend([limit + 1, limit + 40])
    env.vout_source = lambda env: limit + 40
    latch = await expect_latch(env, start, env.vout, lambda code: code > limit, "OVP")
    await frames(env, 2)
    check_kill(env, latch, 0xFF, "OVP discharge")
    assert env.pins_at(latch)[4] == 0 and env.pins_at(latch + 1)[4] == 1, "irq_o not one clock after the latch"
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "RUN", status) == evr_model.RUN_FAULT
    assert m.get("STATUS", "DISCHARGE", status) == 1
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "OVP")

    # negative current limit during the discharge
    negative = m.reset("OCP_NEG")
    env.iph_codes[2] = -negative - 1
    await frames(env, 2)
    assert env.pwm_en == 0xFF & ~(1 << 2), f"pwm_en_o {env.pwm_en:#x} with phase 2 below -OCP_NEG"
    env.iph_codes[2] = -(negative // 2) - 20
    await frames(env, 2)
    assert env.pwm_en == 0xFF & ~(1 << 2), "phase 2 enabled again before rising above -OCP_NEG/2"
    env.iph_codes[2] = -(negative // 2) + 20
    await frames(env, 2)
    assert env.pwm_en == 0xFF, "phase 2 not enabled again above -OCP_NEG/2"

    # the end of the discharge
    ov_end = m.reset("OV_END")
    env.vout_source = lambda env: ov_end + 5
    await frames(env, 3)
    assert env.pwm_en == 0xFF
    env.vout_source = lambda env: ov_end - 1
    await frames(env, 2)
    end_sample = last_valid(env.vout, lambda code: code < ov_end, env.clock)
    await frames(env, 1)
    for clock in range(end_sample + 2, env.clock + 1):
        assert env.pins_at(clock)[2] == 0, f"pwm_en_o {env.pins_at(clock)[2]:#x} after Vout fell below OV_END"
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "DISCHARGE", status) == 0
    assert env.fault_n == 0

    await clear_with_enable_low(env, "FAULT", bit(env, "FAULT", "OVP"))
    await env.clocks(3)
    assert env.fault_n == 1 and env.irq == 0
    await env.clocks(10)
    assert env.run_state == evr_model.RUN_OFF


@cocotb.test()
async def test_uvp(dut):
    """UVP in REGULATE: a single low sample does not trip, two do (the minimum
    count), and the rail is tri-stated."""
    env = await regulating(dut)
    m = env.map
    await commit(env, [(m.addr("UV"), m.put("UV", "COUNT", 1, m.reset("UV")))])
    limit = field(env, "UV", "LIMIT")
    start = env.clock
    env.vout_script.extend([limit - 1, limit, limit - 1, limit + 300])
    await frames(env, 6)
    check_no_fault(env, start, "UVP after single low samples (count 1 acts as 2)")
    env.vout_script.extend([limit - 1, limit - 50])
    env.vout_source = lambda env: limit - 50
    latch = await expect_latch(env, start, env.vout, lambda code: code < limit, "UVP")
    await frames(env, 2)
    check_kill(env, latch, 0, "UVP")
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "UVP")
    assert env.pgood == 0


def update_currents(env, since):
    """Total current per update as the model sees it: the latest accepted
    sample of every phase captured before edge 0."""
    latest = [0] * env.phases
    samples = sorted((edge, code, tag) for edge, code, tag, asked in env.iph.valids if asked is not None and tag == asked)
    index = 0
    totals = []
    for _, _, due in env.errors_fed:
        if due is None or due < since:
            continue
        while index < len(samples) and samples[index][0] < due:
            edge, code, tag = samples[index]
            latest[tag] = code - 1024 if code >= 512 else code
            index += 1
        totals.append((due, sum(latest)))
    return totals


async def high_current_updates(env, updates):
    """High phase currents for exactly the given number of updates: every
    phase is sampled high once per round, started so that the rounds return
    between two edges 0."""
    await env.until(lambda: env.clock == env.updates[-1] + FRAME - 4, FRAME * 2, "clock before edge 0")
    # eight phases above the total OCP level between them, each below its own OCP level
    high = field(env, "OCP", "LIMIT") // 8 + 20
    assert high < field(env, "OCP_PHASE", "LIMIT"), f"no phase code between the two OCP levels: {high}"
    env.iph_codes = [high] * 8
    await env.clocks(FRAME * updates)
    env.iph_codes = [40] * 8


def predict_ocp(env, since):
    cfg = evr_model.RegisterFile().applied
    model = evr_model.Protection()
    model.run = evr_model.RUN_REGULATE
    totals = update_currents(env, since)
    for due, total in totals:
        if model.on_update(total, cfg, 0xFF) == "OCP":
            return due, totals
    return None, totals


@cocotb.test()
async def test_total_ocp(dut):
    """Total OCP counts updates: OCP.COUNT - 1 updates over the limit do not
    trip, OCP.COUNT updates do, on the update that makes the count."""
    env = await regulating(dut)
    m = env.map
    count = field(env, "OCP", "COUNT")
    limit = field(env, "OCP", "LIMIT")
    start = env.clock
    await high_current_updates(env, count - 1)
    await frames(env, 4)
    trip, totals = predict_ocp(env, start)
    dut._log.info(f"total current per update: {[total for _, total in totals]}")
    assert trip is None and sum(total > limit for _, total in totals) == count - 1, "stimulus not one update short"
    check_no_fault(env, start, "total OCP one update short")

    start = env.clock
    latches = record_latches(env)
    await high_current_updates(env, count)
    await frames(env, 3)
    trip, totals = predict_ocp(env, start)
    dut._log.info(f"total current per update (edge 0, total): {totals}")
    assert trip is not None, "stimulus did not reach the count"
    latch = latches[0] if latches else None
    assert latch is not None, f"no total OCP after {count} updates over the limit (model trips at edge {trip})"
    assert trip <= latch <= trip + 3, \
        f"total OCP latched at edge {latch}, model trips on the update with edge 0 at {trip} (Itot from edge 1)"
    check_kill(env, latch, 0, "total OCP")
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "OCP")


@cocotb.test()
async def test_phase_ocp(dut):
    """Phase OCP with fixed phases counts the phase's own samples; the phase is
    removed with its PHASE_FAULT bit and FAULT.PHASE_OCP latches, which stops
    the rail; the clears need enable low and bring the phase back."""
    env = await regulating(dut)
    m = env.map
    limit = field(env, "OCP_PHASE", "LIMIT")
    start = env.clock
    env.iph_codes[3] = limit + 1
    await env.clocks(2 * FRAME)
    env.iph_codes[3] = 40
    await frames(env, 4)
    samples = [code for edge, code, tag, asked in env.iph.valids if edge > start and tag == 3]
    assert samples.count(limit + 1) == 2, f"phase 3 samples {samples}: stimulus not two samples over the limit"
    check_no_fault(env, start, "phase OCP one sample short")

    env.iph_codes[3] = limit + 30
    latch = await expect_latch(env, start, env.iph, lambda code: code == limit + 30, "phase OCP")
    env.iph_codes[3] = 40
    await frames(env, 4)
    check_kill(env, latch, 0, "phase OCP with fixed phases")
    assert await env.read_ok(m.addr("PHASE_FAULT")) == 1 << 3
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "PHASE_OCP")
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "RUN", status) == evr_model.RUN_FAULT, f"STATUS {status:#x}"
    assert m.get("STATUS", "MASK", status) == 0xFF & ~(1 << 3), f"STATUS {status:#x}"
    assert m.get("STATUS", "COUNT", status) == 7, f"STATUS {status:#x}"
    recent = [tag for edge, tag in env.iph.starts if edge > env.clock - 3 * FRAME]
    assert 3 not in recent, "the removed phase is still converted"

    await env.write_ok(m.addr("FAULT"), bit(env, "FAULT", "PHASE_OCP"))
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "PHASE_OCP"), "cleared with enable high"
    await clear_with_enable_low(env, "PHASE_FAULT", 1 << 3)
    await env.write_ok(m.addr("FAULT"), bit(env, "FAULT", "PHASE_OCP"))
    assert await env.read_ok(m.addr("FAULT")) == 0, "FAULT.PHASE_OCP not cleared with enable low"
    await frames(env, 3)
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "MASK", status) == 0xFF, f"STATUS {status:#x}: phase not back after the clear"
    assert m.get("STATUS", "RUN", status) == evr_model.RUN_OFF, f"STATUS {status:#x}"
    assert env.fault_n == 1


@cocotb.test()
async def test_over_temperature(dut):
    """Over-temperature: WARN.OT above the warning level, no latch on one
    sample above the limit, a latch on two, and a tri-stated rail."""
    env = await regulating(dut)
    m = env.map
    limit = field(env, "OT", "LIMIT")
    warn = field(env, "OT", "WARN")
    start = env.clock
    env.temp_code = warn + 1
    await frames(env, 3)
    assert (await env.read_ok(m.addr("WARN"))) & bit(env, "WARN", "OT"), "WARN.OT not set above the warning level"
    sequence = iter([limit + 1, warn + 1] * 2)
    env.temp_code = lambda env: next(sequence, warn + 1)
    await frames(env, 6)
    check_no_fault(env, start, "over-temperature on single samples")
    env.temp_code = limit + 1
    latch = await expect_latch(env, start, env.temp, lambda code: code > limit, "over-temperature")
    await frames(env, 2)
    check_kill(env, latch, 0, "over-temperature")
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "OT")
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "RUN", status) == evr_model.RUN_FAULT


@cocotb.test()
async def test_uvlo_brown_out(dut):
    """Vin falls to 0 V for a while and comes back: one low sample does not
    count, switching stops, no fault latches (the error code sits at its rail
    and the Vin code at 0), and soft start runs again."""
    env = await regulating(dut)
    m = env.map
    start = env.clock
    sequence = iter([300])
    env.vin_code = lambda env: next(sequence, 600)
    await frames(env, 5)
    assert env.run_state == evr_model.RUN_REGULATE, "UVLO on a single low Vin sample"
    env.vin_code = 0
    env.err_default = lambda env: 255
    await env.until(lambda: env.run_state == evr_model.RUN_OFF, FRAME * 5, "UVLO")
    off = env.clock
    await frames(env, 120)
    for clock in range(off + 1 + FRAME, env.clock + 1):
        _, pwm, pwm_en, fault_n, _, _ = env.pins_at(clock)
        assert pwm == 0 and pwm_en == 0, f"switching in clock {clock} during UVLO"
        assert fault_n == 1, f"fault_n_o low in clock {clock} during the brown-out"
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "UVLO", status) == 1
    assert await env.read_ok(m.addr("FAULT")) == 0
    assert (await env.read_ok(m.addr("WARN"))) & bit(env, "WARN", "UVLO")
    env.vin_code = 600
    env.err_default = lambda env: 0
    await env.until(lambda: env.run_state == evr_model.RUN_SOFT_START, FRAME * 6, "soft start after UVLO")
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 40000, "REGULATE after UVLO")
    check_no_fault(env, start, "brown-out")
    assert await env.read_ok(m.addr("FAULT")) == 0


ADCS = (("ERR", "err", "ERR_TMO"), ("VOUT", "vout", "VOUT_TMO"), ("VIN", "vin", "VIN_TMO"),
        ("TEMP", "temp", "TEMP_TMO"), ("IPH", "iph", "IPH_TMO"))


def replay_adc(env, adc, since, until):
    """One converter's checks replayed by the model from its recorded starts
    and strobes: (edge of the first cause, its cause bits, warning bits).
    The window must not cut a conversion in two."""
    checks = evr_model.AdcChecks()
    cfg = evr_model.RegisterFile().applied
    starts = [(edge, phase) for edge, phase in adc.starts if since <= edge <= until]
    valids = [(edge, code, tag) for edge, code, tag, asked in adc.valids if since <= edge <= until]
    first = (None, 0)
    for edge in range(since, until + 1):
        for valid_edge, code, tag in valids:
            if valid_edge == edge:
                _, _, causes = checks.valid(adc.name, edge, code, cfg, tag)
                if causes and first[0] is None:
                    # raised in the clock after the edge that completes it
                    first = (edge + 1, causes)
        causes = checks.expire(edge, cfg)
        if causes and first[0] is None:
            first = (edge, causes)
        for start_edge, phase in starts:
            if start_edge == edge:
                checks.start(adc.name, edge, phase)
    return first[0], first[1], checks.warn_events


def predict_adc_fault(env, adc, since, until):
    """First ADC-check cause of one converter, by the model: (edge, cause
    bits) or (None, 0)."""
    edge, causes, _ = replay_adc(env, adc, since, until)
    return edge, causes


async def check_adc_clear(env, what):
    m = env.map
    adc_bit = bit(env, "FAULT", "ADC")
    await env.write_ok(m.addr("FAULT"), adc_bit)
    fault = await env.read_ok(m.addr("FAULT"))
    cause_after = await env.read_ok(m.addr("ADC_CAUSE"))
    assert fault == 0, f"{what}: FAULT {fault:#x} after a clear with enable low"
    assert cause_after == 0, f"{what}: ADC_CAUSE {cause_after:#x} kept after FAULT.ADC cleared"
    await frames(env, 2)
    assert env.fault_n == 1, f"{what}: fault_n_o low after the clear"


@cocotb.test()
async def test_adc_timeouts(dut):
    """A conversion that never returns raises the ADC fault, from the OFF
    state, with its converter's timeout as the model gives. ADC_CAUSE clears
    with FAULT.ADC."""
    env = Env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    adc_bit = bit(env, "FAULT", "ADC")
    await frames(env, 4)
    for _, attribute, cause in ADCS:
        if attribute == "iph":
            continue
        adc = getattr(env, attribute)
        since = env.clock + 1
        already = len(adc.starts)
        adc.drop_next = 1
        await env.until(lambda: latched(env), FRAME * 4, f"{cause} fault")
        latch = env.clock
        dropped = adc.starts[already][0]
        predicted, causes = predict_adc_fault(env, adc, since - FRAME, latch)
        dut._log.info(f"{adc.name}: start at edge {dropped} dropped, fault at edge {latch}, "
                      f"model at edge {predicted} with cause {causes:#x}")
        assert predicted is not None, f"{adc.name}: the model raises no fault for this stimulus"
        assert predicted <= latch <= predicted + LATCH_WINDOW, \
            f"{adc.name}: fault at edge {latch}, model at edge {predicted}"
        assert await env.read_ok(m.addr("FAULT")) == adc_bit
        seen = await env.read_ok(m.addr("ADC_CAUSE"))
        assert seen == causes, f"{adc.name}: ADC_CAUSE {seen:#x}, model {causes:#x}"
        assert causes == bit(env, "ADC_CAUSE", cause)
        await check_adc_clear(env, adc.name)


@cocotb.test()
async def test_adc_current_lost(dut):
    """Lost current conversions are passed over by the next sample of a later
    start: one lost start gives one WARN.TAG and no fault, and TAG_LIMIT
    consecutive lost starts raise the ADC fault with cause TAG."""
    env = Env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    adc = env.iph
    tag_bit = bit(env, "WARN", "TAG")
    limit = max(field(env, "ADC_CFG", "TAG_LIMIT"), 1)
    await frames(env, 4)

    # one lost conversion
    await env.write_ok(m.addr("WARN"), tag_bit)
    since = env.clock + 1
    adc.drop_next = 1
    await frames(env, 4)
    predicted, causes, warn = replay_adc(env, adc, 0, env.clock - 2)
    assert predicted is None, f"the model raises cause {causes:#x} at edge {predicted} for one lost start"
    assert warn & tag_bit, "the model gives no WARN.TAG for one lost start"
    check_no_fault(env, since, "one lost current conversion")
    assert await env.read_ok(m.addr("ADC_CAUSE")) == 0
    assert (await env.read_ok(m.addr("WARN"))) & tag_bit, "no WARN.TAG after a lost current conversion"
    await frames(env, 2)
    check_no_fault(env, since, "samples after one lost current conversion")

    # one short of the limit, then at it
    for lost, faults in ((limit - 1, False), (limit, True)):
        if lost == 0:
            continue
        since = env.clock + 1
        adc.drop_next = lost
        if faults:
            await env.until(lambda: latched(env), FRAME * 4, f"tag fault after {lost} lost starts")
        else:
            await frames(env, 4)
        until = env.clock
        predicted, causes, _ = replay_adc(env, adc, 0, until)
        what = f"{lost} lost current conversions with TAG_LIMIT {limit}"
        dut._log.info(f"{what}: fault_n_o {env.fault_n} at edge {until}, model cause {causes:#x} at {predicted}")
        if not faults:
            assert predicted is None, f"{what}: the model raises cause {causes:#x} at edge {predicted}"
            check_no_fault(env, since, what)
            continue
        assert causes == bit(env, "ADC_CAUSE", "TAG"), f"{what}: model cause {causes:#x}"
        assert predicted <= until <= predicted + LATCH_WINDOW, f"{what}: fault at edge {until}, model at edge {predicted}"
        assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "ADC")
        seen = await env.read_ok(m.addr("ADC_CAUSE"))
        assert seen == causes, f"{what}: ADC_CAUSE {seen:#x}, model {causes:#x}"
        await check_adc_clear(env, what)


@cocotb.test()
async def test_adc_timeout_minimum(dut):
    """A timeout below 2 acts as 2: converters answering in two clocks raise no
    fault with TIMEOUT 0 or 1."""
    env = Env(dut, latencies={"ERR": 2, "VOUT": 2, "VIN": 2, "IPH": 2, "TEMP": 2})
    await env.start()
    await env.release_resets()
    m = env.map
    for timeout in (1, 0):
        start = env.clock
        await commit(env, [(m.addr("ADC_CFG"), m.put("ADC_CFG", "TIMEOUT", timeout, m.reset("ADC_CFG")))])
        await frames(env, 10)
        check_no_fault(env, start, f"TIMEOUT {timeout} with two-clock converters")


@cocotb.test()
async def test_adc_tag(dut):
    """A sample with a wrong tag is a wrong conversion. Its code is discarded
    with one WARN.TAG and its start is charged, so the next sample answers its
    own start and the charged start leaves with no further count. One wrong
    tag stays below TAG_LIMIT, and TAG_LIMIT consecutive wrong tags raise the
    ADC fault with the cause the model gives."""
    env = Env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    tag_bit = bit(env, "WARN", "TAG")
    limit = max(field(env, "ADC_CFG", "TAG_LIMIT"), 1)
    await frames(env, 4)

    start = env.clock
    env.iph.tag_errors = 1
    await frames(env, 3)
    predicted, causes, warn = replay_adc(env, env.iph, 0, env.clock - 2)
    assert predicted is None and warn & tag_bit, \
        f"model: cause {causes:#x} at edge {predicted}, warnings {warn:#x} for one wrong tag"
    check_no_fault(env, start, "one wrong tag")
    assert (await env.read_ok(m.addr("WARN"))) & tag_bit

    env.iph.tag_errors = limit
    for _ in range(FRAME * 3):
        await env.clocks(1)
        if latched(env):
            break
    latch = env.clock if latched(env) else None
    predicted, causes, _ = replay_adc(env, env.iph, 0, env.clock)
    dut._log.info(f"{limit} wrong tags: fault at edge {latch}, model cause {causes:#x} at edge {predicted}")
    assert predicted is not None, f"the model raises no fault for {limit} consecutive wrong tags"
    assert latch is not None, f"no fault for {limit} wrong tags, model cause {causes:#x} at edge {predicted}"
    assert predicted <= latch <= predicted + LATCH_WINDOW, f"fault at edge {latch}, model at edge {predicted}"
    assert causes & bit(env, "ADC_CAUSE", "TAG"), f"model cause {causes:#x} lacks TAG"
    assert await env.read_ok(m.addr("ADC_CAUSE")) == causes


@cocotb.test()
async def test_adc_cross_check(dut):
    """Cross-check in REGULATE: an offset just inside the tolerance never trips,
    XCHK_COUNT - 1 failing frames then a pass do not, XCHK_COUNT do."""
    env = await regulating(dut)
    m = env.map
    count = field(env, "ADC_CFG", "XCHK_COUNT")
    tolerance = field(env, "ADC_CFG", "XCHK_TOL")
    start = env.clock
    # 2 x offset codes against 5 x tolerance error codes
    inside = (5 * tolerance) // 2
    env.vout_source = lambda env: env.dac_code + inside
    await frames(env, count + 4)
    check_no_fault(env, start, "cross-check inside the tolerance")
    env.vout_script.extend([1500 + inside + 1] * (count - 1))
    env.vout_source = lambda env: env.dac_code
    await frames(env, count + 4)
    check_no_fault(env, start, "cross-check one frame short")
    env.vout_source = lambda env: env.dac_code + inside + 1
    await env.until(lambda: latched(env), FRAME * (count + 4), "cross-check fault")
    latch = env.clock
    # a frame is complete once both its error and its Vout code are in
    # a frame is complete once both its error and its Vout code are in; the
    # specification does not fix the edge of a frame check, so the latch only
    # has to come before the next frame completes
    frame_done = max(last_valid(env.vout, lambda code: True, latch), last_valid(env.err, lambda code: True, latch))
    assert frame_done <= latch < frame_done + FRAME, \
        f"cross-check: latch at edge {latch}, frame complete at edge {frame_done}"
    dut._log.info(f"cross-check: latched {latch - frame_done} edges after the frame's last code")
    failing = [edge for edge, code, _, asked in env.vout.valids
               if asked is not None and code == 1500 + inside + 1 and edge > start + FRAME * (2 * count + 8)]
    assert len(failing) == count, f"cross-check latched after {len(failing)} failing frames, count {count}"
    assert await env.read_ok(m.addr("ADC_CAUSE")) == bit(env, "ADC_CAUSE", "XCHECK")
    await frames(env, 1)
    check_kill(env, latch, 0, "cross-check ADC fault")


@cocotb.test()
async def test_repetition_warns(dut):
    """ADC_REPEAT equal samples set the repetition warning of each converter,
    on the sample that makes the count, once per run of repeats, and never a
    fault."""
    env = await regulating(dut)
    m = env.map
    repeat = 20
    await commit(env, [(m.addr("ADC_REPEAT"), repeat)])
    await env.write_ok(m.addr("WARN"), 0x3FFFF)
    # one different code starts a new run on every converter; the runs that
    # were already longer than the new limit when it was committed never
    # reach it exactly and give no warning
    env.err_script.append(1)
    env.vout_script.append(1501)
    env.vin_code, env.temp_code, env.iph_codes = 601, 261, [41] * 8
    await frames(env, 1)
    env.vin_code, env.temp_code, env.iph_codes = 600, 260, [40] * 8
    await frames(env, repeat + 4)
    warn = await env.read_ok(m.addr("WARN"))
    for name in REPEAT_WARNINGS:
        assert warn & bit(env, "WARN", name), f"WARN {warn:#x}: {name} not set"
    env.temp_code = 300
    await frames(env, 1)
    first = env.temp.valids[-1][0]
    assert env.temp.valids[-1][1] == 300
    await env.write_ok(m.addr("WARN"), 0x3FFFF)
    temp_bit = bit(env, "WARN", "TEMP_REPEAT")
    # sample first + 16 k is the k-th repeat
    await env.until_clock(first + FRAME * (repeat - 1) + 2)
    assert (await env.read_ok(m.addr("WARN"))) & temp_bit == 0, f"TEMP_REPEAT after {repeat - 1} repeats"
    await env.until_clock(first + FRAME * repeat + 2)
    assert (await env.read_ok(m.addr("WARN"))) & temp_bit, f"TEMP_REPEAT not set after {repeat} repeats"
    await env.write_ok(m.addr("WARN"), 0x3FFFF)
    await frames(env, repeat + 4)
    warn = await env.read_ok(m.addr("WARN"))
    repeats = sum(bit(env, "WARN", name) for name in REPEAT_WARNINGS)
    assert warn & repeats == 0, f"WARN {warn:#x}: a second warning in one run of repeats"
    assert await env.read_ok(m.addr("FAULT")) == 0


@cocotb.test()
async def test_steady_regulation_no_adc_fault(dut):
    """Long steady regulation with constant codes on every converter raises
    only the repetition warnings (default ADC_REPEAT) and no fault."""
    env = await regulating(dut)
    m = env.map
    start = env.clock
    await frames(env, m.reset("ADC_REPEAT") + 40)
    check_no_fault(env, start, "steady regulation")
    warn = await env.read_ok(m.addr("WARN"))
    for name in REPEAT_WARNINGS:
        assert warn & bit(env, "WARN", name), f"WARN {warn:#x}: {name} not set"
    assert await env.read_ok(m.addr("FAULT")) == 0
    assert await env.read_ok(m.addr("ADC_CAUSE")) == 0
    assert env.run_state == evr_model.RUN_REGULATE
    assert env.pgood == 1


@cocotb.test()
async def test_unsolicited_valid_ignored(dut):
    """A Vout valid strobe with no conversion outstanding is ignored."""
    env = await regulating(dut)
    m = env.map
    await frames(env, 2)
    vout_before = await env.read_ok(m.addr("VOUT"))
    start = env.clock
    for k in range(4):
        last = env.vout.valids[-1][0]
        env.vout.inject(last + 3 + k, 4000)
        await frames(env, 1)
    await frames(env, 2)
    check_no_fault(env, start, "unsolicited Vout strobes over the OV limit")
    value = await env.read_ok(m.addr("VOUT"))
    assert value == vout_before and value != 4000, f"VOUT reads {value}"


@cocotb.test()
async def test_power_good(dut):
    """Power good rises after PGOOD.DELAY in-window samples in REGULATE and
    drops in the clock after a sample leaves the window."""
    env = await regulating(dut)
    m = env.map
    delay = field(env, "PGOOD", "DELAY")
    window = field(env, "PGOOD", "WINDOW")
    entered = [clock for clock, value in env.run_trace if value == evr_model.RUN_REGULATE][-1]
    await env.until(lambda: env.pgood == 1, FRAME * (delay + 4), "power good")
    rise = env.clock
    # a sample counts when the run state is REGULATE before and after its edge
    samples = [edge for edge, _, _, asked in env.vout.valids if asked is not None and entered < edge <= rise]
    assert len(samples) == delay, f"power good after {len(samples)} samples in REGULATE, delay {delay}"
    env.vout_script.append(1500 + window + 1)
    await env.until(lambda: env.pgood == 0, FRAME * 3, "power good drop")
    drop = env.clock
    outside = last_valid(env.vout, lambda code: code == 1500 + window + 1, drop)
    assert drop == outside + 1, f"power good dropped in clock {drop}, sample outside captured at edge {outside}"


# triplicated applied words: the stored bits of each field, packed from bit 0
VOTED_FIELDS = {
    "OV": (("LIMIT", 12), ("COUNT", 4)),
    "OCP": (("LIMIT", 13), ("COUNT", 4)),
    "OCP_PHASE": (("LIMIT", 10), ("COUNT", 4), ("CBC", 10)),
    "ADC_CFG": (("TIMEOUT", 5), ("TAG_LIMIT", 4), ("XCHK_TOL", 8), ("XCHK_COUNT", 4)),
    "OV_END": (("OV_END", 12),),
    "PHASE_CFG": (("INSTALLED", 8), ("MANAGE", 1), ("ROTATE", 1), ("BALANCE", 1), ("DIODE", 1)),
}


def packed(register, values):
    word, shift = 0, 0
    for name, width in VOTED_FIELDS[register]:
        word |= (values.get(name, 0) & ((1 << width) - 1)) << shift
        shift += width
    return word


def voted_copy(env, register, copy):
    index = (env.map.addr(register) - env.map.addr("VID")) // 4
    applied = env.dut.u_regs.u_cfg.g_global[index].g_voted.u_applied
    return getattr(applied, f"u_copy{copy}").q


def hold_copy(env, handle, value, first, clocks):
    """Deposits the value into one copy in every clock of the span, so the copy
    is wrong for whole updates even though the vote rewrites it each edge."""
    def deposit(env):
        handle.value = value
    for clock in range(first, first + clocks):
        env.at(clock, deposit)


@cocotb.test()
async def test_applied_word_upsets(dut):
    """DR-23, DR-38: one copy of the applied OV, OCP, OCP_PHASE and ADC_CFG
    words held at values that every live sample violates (limits of 0 or -512,
    counts of 1, a timeout of 2), and one copy of PHASE_CFG held at 0 (no phase
    installed, MANAGE clear), for two updates per copy trips nothing, leaves
    every phase enabled and sets WARN.TMR. A real phase over-current afterwards
    still latches on the sample that completes its count."""
    env = await regulating(dut)
    m = env.map
    upsets = {
        "OV": packed("OV", {"COUNT": 1}),
        "OCP": packed("OCP", {"COUNT": 1}),
        "OCP_PHASE": packed("OCP_PHASE", {"LIMIT": 0x200, "COUNT": 1, "CBC": 0x200}),
        "ADC_CFG": packed("ADC_CFG", {}),
        "PHASE_CFG": packed("PHASE_CFG", {}),
    }
    assert env.iph.latency > 2 or env.err.latency > 2, "no converter slower than the upset timeout"
    await env.write_ok(m.addr("WARN"), 0xFFFFFFFF)
    start = env.clock
    for copy in range(3):
        first = env.clock + 2
        for register, value in upsets.items():
            hold_copy(env, voted_copy(env, register, copy), value, first, 2 * FRAME)
        await env.clocks(2 * FRAME + 4)
        check_no_fault(env, start, f"copy {copy} of the applied words upset")
        disabled = [clock for clock in range(first, env.clock + 1) if env.pins_at(clock)[2] != 0xFF]
        assert not disabled, f"copy {copy}: pwm_en_o not 0xFF in clocks {disabled[:5]}"
    await frames(env, 2)
    assert await env.read_ok(m.addr("FAULT")) == 0
    assert await env.read_ok(m.addr("PHASE_FAULT")) == 0
    assert await env.read_ok(m.addr("ADC_CAUSE")) == 0
    warn = await env.read_ok(m.addr("WARN"))
    assert warn & bit(env, "WARN", "TMR"), f"WARN {warn:#x}: the copy upsets were not flagged"
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "RUN", status) == evr_model.RUN_REGULATE, f"STATUS {status:#x}"
    assert m.get("STATUS", "MASK", status) == 0xFF, f"STATUS {status:#x}"
    assert [state for clock, state in env.run_trace if clock > start] == [], "the run state moved"

    limit = field(env, "OCP_PHASE", "LIMIT")
    since = env.clock
    env.iph_codes[3] = limit + 30
    await expect_latch(env, since, env.iph, lambda code: code == limit + 30, "phase OCP after the upsets")
    env.iph_codes[3] = 40
    assert await env.read_ok(m.addr("PHASE_FAULT")) == 1 << 3


@cocotb.test()
async def test_timeout_with_upset_copy(dut):
    """DR-23: with one copy of the applied ADC_CFG word held at the longest
    timeout, a lost error conversion still raises the ADC fault at the edge
    that the model gives for the committed timeout."""
    env = await regulating(dut)
    m = env.map
    adc = env.err
    value = packed("ADC_CFG", {"TIMEOUT": 31, "TAG_LIMIT": 15, "XCHK_TOL": 255, "XCHK_COUNT": 15})
    hold_copy(env, voted_copy(env, "ADC_CFG", 1), value, env.clock + 2, 6 * FRAME)
    await frames(env, 1)
    since = env.clock + 1
    already = len(adc.starts)
    adc.drop_next = 1
    await env.until(lambda: latched(env), FRAME * 4, "ERR timeout")
    latch = env.clock
    predicted, causes = predict_adc_fault(env, adc, since - FRAME, latch)
    dut._log.info(f"start at edge {adc.starts[already][0]} dropped, fault at edge {latch}, model at edge {predicted}")
    assert predicted is not None, "the model raises no fault for this stimulus"
    assert predicted <= latch <= predicted + LATCH_WINDOW, f"fault at edge {latch}, model at edge {predicted}"
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "ADC")
    assert await env.read_ok(m.addr("ADC_CAUSE")) == bit(env, "ADC_CAUSE", "ERR_TMO")


@cocotb.test()
async def test_discharge_with_upset_ov_end(dut):
    """DR-38: one copy of the applied OV_END word held at 4095 for two updates
    during an OVP discharge, with Vout above the committed OV_END, does not end
    the discharge. A sample below the committed OV_END still ends it."""
    env = await regulating(dut)
    m = env.map
    limit = field(env, "OV", "LIMIT")
    ov_end = m.reset("OV_END")
    start = env.clock
    env.vout_script.extend([limit + 1, limit + 40])
    env.vout_source = lambda env: limit + 40
    await expect_latch(env, start, env.vout, lambda code: code > limit, "OVP")
    env.vout_source = lambda env: ov_end + 5
    await frames(env, 2)
    assert env.pwm_en == 0xFF, f"pwm_en_o {env.pwm_en:#x} in the discharge"

    await env.write_ok(m.addr("WARN"), 0xFFFFFFFF)
    for copy in range(3):
        first = env.clock + 2
        hold_copy(env, voted_copy(env, "OV_END", copy), packed("OV_END", {"OV_END": 0xFFF}), first, 2 * FRAME)
        await env.clocks(2 * FRAME + 4)
        ended = [clock for clock in range(first, env.clock + 1) if env.pins_at(clock)[2] != 0xFF]
        assert not ended, f"copy {copy}: pwm_en_o not 0xFF in clocks {ended[:5]}"
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "DISCHARGE", status) == 1, f"STATUS {status:#x}: the discharge ended"
    warn = await env.read_ok(m.addr("WARN"))
    assert warn & bit(env, "WARN", "TMR"), f"WARN {warn:#x}: the copy upsets were not flagged"

    env.vout_source = lambda env: ov_end - 1
    await frames(env, 2)
    end_sample = last_valid(env.vout, lambda code: code < ov_end, env.clock)
    await frames(env, 1)
    for clock in range(end_sample + 2, env.clock + 1):
        assert env.pins_at(clock)[2] == 0, f"pwm_en_o {env.pins_at(clock)[2]:#x} after Vout fell below OV_END"
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "DISCHARGE", status) == 0


class PinRecord:
    """pgood_o, fault_n_o, dac_code_o and prot_fault_evt of every clock."""

    def __init__(self, env):
        self.pgood = {}
        self.fault_n = {}
        self.dac = {}
        self.fault_evt = {}
        env.hooks.append(self)

    def __call__(self, env, clock):
        self.pgood[clock] = env.pgood
        self.fault_n[clock] = env.fault_n
        self.dac[clock] = env.dac_code
        event = env.read_net("prot_fault_evt")
        if event:
            self.fault_evt[clock] = event


@cocotb.test()
async def test_power_good_entry_sample(dut):
    """Converters timed so that a Vout strobe is sampled at the edge at which
    SOFT_START becomes REGULATE, with PGOOD.DELAY 2 and Vout in the window
    throughout: the sample of the entry edge does not count, so pgood_o rises
    in the clock after the third in-window sample and not after the second."""
    env = Env(dut, latencies={"ERR": 5, "VOUT": 6})
    await env.start()
    await env.release_resets()
    m = env.map
    delay = 2
    window = 60
    record = PinRecord(env)
    start = env.clock
    word = m.put("PGOOD", "DELAY", delay, m.put("PGOOD", "WINDOW", window, m.reset("PGOOD")))
    await bring_up(env, [(m.addr("PGOOD"), word)])
    entered = [clock for clock, value in env.run_trace if value == evr_model.RUN_REGULATE][-1]
    await env.clocks(FRAME * (delay + 3))
    check_known(env, "power good at the entry edge")

    samples = [(edge, code) for edge, code, _, asked in env.vout.valids if asked is not None and start < edge]
    assert entered in [edge for edge, _ in samples], \
        f"stimulus: REGULATE entered at edge {entered}, Vout strobes at edges {[e for e, _ in samples][-8:]}"

    # the rule worked from the strobes, the run state and the DAC code in the clock of each strobe
    count = 0
    rise = None
    for edge, code in samples:
        regulate = env.run_at(edge - 1) == evr_model.RUN_REGULATE and env.run_at(edge) == evr_model.RUN_REGULATE
        inside = abs(code - record.dac[edge - 1]) <= window
        count = count + 1 if regulate and inside else 0
        if count >= delay:
            rise = edge + 1
            break
    assert rise is not None and rise < env.clock, "stimulus: no power good by the rule within the run"
    assert all(abs(code - record.dac[edge - 1]) <= window for edge, code in samples if edge >= entered), \
        "stimulus: a Vout sample outside the window in REGULATE"
    seen = [clock for clock in range(entered, env.clock + 1) if record.pgood[clock]]
    dut._log.info(f"REGULATE from edge {entered}, pgood_o high from clock {seen[:1]}, by the rule from clock {rise}")
    wrong = [clock for clock in range(entered, env.clock + 1) if record.pgood[clock] != int(clock >= rise)]
    assert not wrong, f"pgood_o {record.pgood[wrong[0]]} in clock {wrong[0]}: high from clock {seen[:1]}, " \
        f"expected from clock {rise} (entry edge {entered}, Vout strobes at {[e for e, _ in samples if e >= entered]})"


def deposit_lock_event(env, clock):
    """rpr_lock_evt high, from its triplicated register, in the first clock
    from the given one in which rpr_vld_s7 is high, because the pulses come
    with the voted strobe. Returns the list that receives that clock."""
    pulses = env.dut.g_rpr.u_rpr.u_vote.u_fault
    copies = [getattr(pulses, f"u_copy{index}").q for index in range(3)]
    placed = []

    def deposit(env):
        if env.read_net("rpr_vld_s7") != 1:
            env.at(env.clock + 1, deposit)
            return
        for handle in copies:
            handle.value = 1 << 1
        placed.append(env.clock)
    env.at(clock, deposit)
    return placed


async def next_update_after(env, edge):
    """Waits for the clock before the first edge 0 after the given edge and returns that edge 0."""
    await env.until(lambda: env.updates and env.updates[-1] > edge, FRAME * 2, f"edge 0 after edge {edge}")
    return env.updates[-1]


@cocotb.test()
async def test_fault_pin_follows_fault(dut):
    """fault_n_o against FAULT clock by clock: low in every clock in which
    FAULT holds a bit, so it falls at the edge at which FAULT becomes nonzero,
    rises at the edge at which it becomes zero and never rises while a bit is
    set on both sides of an edge. The default build raises FAULT.RPR and clears it by a write that
    acts at the edge at which total OCP latches with CTRL.EN high, so FAULT
    goes from {RPR} to {OCP} at one edge. The minimal build has no RPR bit and
    latches OCP from an empty FAULT. With enable low, a write of ones to every
    bit then acts at the edge at which OT latches, and a last clear empties
    FAULT."""
    env = Env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    ocp_limit = 400
    high = 200
    base = env.iph_codes[0]
    assert 7 * base + high > ocp_limit >= 8 * base, "no phase code that takes the total over the limit"
    await bring_up(env, [(m.addr("OCP"), m.put("OCP", "COUNT", 1, m.put("OCP", "LIMIT", ocp_limit, m.reset("OCP"))))])
    record = PinRecord(env)
    rises = []

    async def watch_rises():
        while True:
            await RisingEdge(dut.fault_n_o)
            rises.append(env.clock)
    watcher = cocotb.start_soon(watch_rises())
    await env.clocks(2)
    start = env.clock
    # FAULT after each edge at which it changes, by the clear and latch rules
    changes = []
    rpr = bit(env, "FAULT", "RPR")
    ocp = bit(env, "FAULT", "OCP")
    ot = bit(env, "FAULT", "OT")

    if env.has_rpr:
        placed = deposit_lock_event(env, env.clock + 2)
        await env.clocks(FRAME * 2)
        assert placed, "stimulus: no rpr_vld_s7 for the lock event"
        changes.append((placed[0] + 1, rpr))

    # one phase over the total level from the next start of that phase
    await next_update_after(env, env.clock)
    env.iph_codes[0] = high
    await env.until(lambda: any(tag == 0 and code == high for _, code, tag, _ in env.iph.valids[-8:]),
                    FRAME * 2, "high current sample")
    sample = [edge for edge, code, tag, _ in env.iph.valids if tag == 0 and code == high][0]
    update = await next_update_after(env, sample)
    latch = update + 3
    if env.has_rpr:
        # reaches the protection unit in the clock after its access edge
        env.apb.submit(True, m.addr("FAULT"), rpr, access_clock=latch - 2)
    changes.append((latch, ocp))
    await env.until_clock(latch + 4)
    env.iph_codes[0] = base
    assert await env.read_ok(m.addr("FAULT")) == ocp

    # enable low, then a clear of every bit at the edge at which OT latches
    await env.write_ok(m.addr("CTRL"), 0)
    await frames(env, 1)
    limit = field(env, "OT", "LIMIT")
    normal = env.temp_code
    codes = iter([limit + 20, limit + 20])
    env.temp_code = lambda env: next(codes, normal)
    first = len(env.temp.starts)
    await env.until(lambda: len(env.temp.starts) >= first + 2, FRAME * 3, "two temperature starts")
    second = env.temp.starts[first + 1][0] + env.temp.latency
    latch = second + 1
    env.apb.submit(True, m.addr("FAULT"), FAULT_ALL, access_clock=latch - 2)
    changes.append((latch, ot))
    await env.until_clock(latch + 4)
    assert [edge for edge, code, _, _ in env.temp.valids if code > limit][-2:] == [second - FRAME, second], \
        "stimulus: the two temperature samples over the limit are not where the test placed them"
    assert await env.read_ok(m.addr("FAULT")) == ot

    # a clear that empties FAULT
    transfer = await env.write_ok(m.addr("FAULT"), FAULT_ALL)
    changes.append((transfer.edge + 1, 0))
    await frames(env, 1)
    end = env.clock
    watcher.cancel()
    assert await env.read_ok(m.addr("FAULT")) == 0
    check_known(env, "fault_n_o timing")

    def fault_in(clock):
        value = 0
        for edge, after in changes:
            if edge <= clock:
                value = after
        return value

    previous = {edge: fault_in(edge - 1) for edge, _ in changes}
    events = {edge: after & ~previous[edge] for edge, after in changes if after & ~previous[edge]}
    seen_events = {clock: event for clock, event in record.fault_evt.items() if start <= clock <= end}
    assert seen_events == events, f"prot_fault_evt {seen_events}, expected {events} from FAULT changes {changes}"
    wrong = [clock for clock in range(start + 1, end + 1) if record.fault_n[clock] != int(fault_in(clock) == 0)]
    lines = [f"clock {clock}: fault_n_o {record.fault_n[clock]}, FAULT {fault_in(clock):#x}" for clock in wrong[:6]]
    assert not wrong, f"FAULT changes {changes}\n" + "\n".join(lines)
    # a rising edge of the pin at rising clock edge c + 1 is seen while the count is c
    assert rises == [changes[-1][0] - 1], \
        f"fault_n_o rose while the count was {rises}, expected only at edge {changes[-1][0]}"


def voted(copies):
    first, second, third = (int(handle.value) for handle in copies)
    return (first & second) | (first & third) | (second & third)


async def change_between_edges(dut, copies, value):
    """Deposits value into the first two copies 0.25 ns after a falling clock
    edge and puts their old contents back 0.75 ns later, 0.5 ns before the
    rising edge. Returns fault_n_o before the deposit, and fault_n_o with the
    voted word 0.5 ns after the deposit and after the next rising edge."""
    await FallingEdge(dut.clk)
    before = int(dut.fault_n_o.value)
    kept = [int(handle.value) for handle in copies[:2]]
    await Timer(250, "ps")
    for handle in copies[:2]:
        handle.value = value
    await Timer(500, "ps")
    between = int(dut.fault_n_o.value), voted(copies)

    # the bound checker holds the pin to FAULT at every edge, so the vote
    # must be back before the edge
    await Timer(250, "ps")
    for handle, old in zip(copies[:2], kept):
        handle.value = old
    await RisingEdge(dut.clk)
    await ReadOnly()
    after = int(dut.fault_n_o.value), voted(copies)
    return before, between, after


@cocotb.test()
async def test_fault_pin_between_edges(dut):
    """fault_n_o comes from flip-flops, so it moves only at a rising clock
    edge. With the enable low, the voted FAULT is changed between two edges
    by a deposit into two of its three copies, first from zero to OT and
    then, once OT has latched, from OT to zero. The pin holds 0.5 ns after
    each deposit, follows FAULT after the next rising edge, and rises at the
    edge at which a clear empties FAULT."""
    env = Env(dut)
    await env.start()
    await env.release_resets()
    await env.clocks(FRAME)
    m = env.map
    assert await env.read_ok(m.addr("FAULT")) == 0 and env.fault_n == 1
    fault = dut.u_prot.u_fault
    copies = [getattr(fault, f"u_copy{index}").q for index in range(3)]
    ot = bit(env, "FAULT", "OT")
    steps = []
    steps.append((0, ot) + await change_between_edges(dut, copies, ot))
    await env.clocks(4)

    env.temp_code = field(env, "OT", "LIMIT") + 20
    await env.until(lambda: latched(env), FRAME * 8, "over-temperature latch")
    env.temp_code = 260
    await env.clocks(2)
    steps.append((ot, 0) + await change_between_edges(dut, copies, 0))
    await env.clocks(4)
    dut._log.info("FAULT, deposit, fault_n_o before, (fault_n_o, FAULT) 0.5 ns after the deposit and after the edge: "
                  f"{steps}")
    for held, value, before, between, after in steps:
        assert between[1] == value, f"stimulus: voted FAULT {between[1]:#x} after the deposit of {value:#x}"
        assert before == int(held == 0), f"fault_n_o {before} with FAULT {held:#x}"
        assert between[0] == before, \
            f"fault_n_o went from {before} to {between[0]} between edges, with FAULT {value:#x} deposited"
        assert after == (int(held == 0), held), \
            f"fault_n_o and FAULT {after} after the edge, FAULT {held:#x} put back before it"

    transfer = await env.write_ok(m.addr("FAULT"), FAULT_ALL)
    await env.clocks(4)
    assert env.pins_at(transfer.edge)[3] == 0 and env.pins_at(transfer.edge + 1)[3] == 1, \
        f"fault_n_o around the clear at edge {transfer.edge + 1}: {env.pin_trace[-4:]}"
    assert await env.read_ok(m.addr("FAULT")) == 0
    check_known(env, "fault_n_o between edges")
