import random

import cocotb

import evr_model
from evr_env import Env, LoopCheck, bring_up, commit
from test_prot_top import LATCH_WINDOW, bit, check_no_fault

FRAME = 16


def loop_env(dut, latencies=None):
    env = Env(dut, latencies=latencies)
    env.vout_source = lambda env: env.dac_code
    return env


def quiet_writes(env):
    m = env.map
    return [(m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG")))]


def check_loop(env, dut):
    check = LoopCheck(env, evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre))
    check.run()
    assert not check.mismatches and not check.apb_mismatches, \
        f"{len(check.mismatches)} command and {len(check.apb_mismatches)} register mismatches\n{check.report()}"
    return check


def check_schedule(env, since, until, active):
    """Error, Vout, Vin and temperature starts together every 16 clocks, and a
    current start every second clock, round-robin over the active phases."""
    fixed = [sorted(edge for edge, _ in adc.starts if since <= edge < until)
             for adc in (env.err, env.vout, env.vin, env.temp)]
    assert fixed[0], "no error conversion started"
    assert all(edges == fixed[0] for edges in fixed), f"frame starts differ: {[edges[:3] for edges in fixed]}"
    assert all(b - a == FRAME for a, b in zip(fixed[0], fixed[0][1:])), f"frame starts {fixed[0][:6]}"
    current = sorted((edge, tag) for edge, tag in env.iph.starts if since <= edge < until)
    if not active:
        assert not current, f"current starts {current[:4]} with no active phase"
        return
    frame0 = fixed[0][0]
    for (edge, tag), (next_edge, next_tag) in zip(current, current[1:]):
        assert (edge - frame0) % 2 == 0, f"current start at edge {edge}, an odd frame count"
        assert next_edge - edge == 2, f"current starts at edges {edge} and {next_edge}"
        expected = evr_model.next_current_phase(tag, evr_model.mask_of(active))
        assert next_tag == expected, f"phase {next_tag} after phase {tag}, active {active}"


@cocotb.test()
async def test_frame_schedule_and_total_current(dut):
    """The start schedule of every converter over several installed masks,
    and IOUT and IPHk read against the model with currents of both signs, at
    the rails and summing past the range of Itot."""
    env = loop_env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    rng = random.Random(71)
    # no total or phase OCP at the current rails
    await bring_up(env, quiet_writes(env) + [
        (m.addr("OCP"), m.put("OCP", "LIMIT", 4095, m.reset("OCP"))),
        (m.addr("OCP_PHASE"), m.put("OCP_PHASE", "LIMIT", 511, m.reset("OCP_PHASE"))),
    ])
    reads = [m.addr("IOUT")] + [m.iph_addr(k) for k in range(env.phases)]
    for installed in (0xFF, 0b10010110, 0b00000001, 0b11110000, 0xFF):
        word = m.put("PHASE_CFG", "MANAGE", 0, m.put("PHASE_CFG", "INSTALLED", installed, m.reset("PHASE_CFG")))
        await commit(env, [(m.addr("PHASE_CFG"), word)])
        await env.clocks(FRAME * 4)
        since = env.clock
        for _ in range(12):
            env.iph_codes = [rng.choice((511, -512, rng.randrange(-200, 360))) for _ in range(env.phases)]
            for address in rng.sample(reads, 4):
                await env.read(address)
            await env.clocks(FRAME)
        active = [k for k in range(env.phases) if installed >> k & 1]
        check_schedule(env, since + 4, env.clock - 4, active)
        if env.run_state != evr_model.RUN_REGULATE:
            break
    check_loop(env, dut)


@cocotb.test()
async def test_range_and_rail_warnings(dut):
    """WARN.RANGE on a code at either end of each converter's range and
    WARN.ERR_RAIL on an error code at either rail, never a fault, each
    cleared by writing one and raised again only by the next such code."""
    env = Env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    env.vout_source = lambda env: 1500
    await env.clocks(FRAME * 4)
    range_bit = bit(env, "WARN", "RANGE")
    rail_bit = bit(env, "WARN", "ERR_RAIL")
    repeat_off = m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))
    await commit(env, [(m.addr("ADC_CFG"), repeat_off), (m.addr("ADC_REPEAT"), 0)])
    await env.write_ok(m.addr("WARN"), 0xFFFFFFFF)
    assert await env.read_ok(m.addr("WARN")) == 0, "warnings left with every converter inside its range"
    since = env.clock

    async def expect(mask, what):
        await env.clocks(FRAME * 2)
        seen = await env.read_ok(m.addr("WARN"))
        assert seen & (range_bit | rail_bit) == mask, f"{what}: WARN {seen:#x}"
        await env.write_ok(m.addr("WARN"), range_bit | rail_bit)
        await env.clocks(FRAME * 2)
        seen = await env.read_ok(m.addr("WARN"))
        assert seen & (range_bit | rail_bit) == 0, f"{what}: WARN {seen:#x} after the clear"

    for code in (0, 4095):
        env.vout_script.append(code)
        await expect(range_bit, f"Vout code {code}")
    for code in (0, 1023):
        env.vin_code = code
        await env.clocks(FRAME)
        env.vin_code = 600
        await expect(range_bit, f"Vin code {code}")
    for code in (0, 1023):
        env.temp_code = code
        await env.clocks(FRAME)
        env.temp_code = 260
        await expect(range_bit, f"temperature code {code}")
    for code in (511, -512):
        env.iph_codes[3] = code
        await env.clocks(FRAME)
        env.iph_codes[3] = 40
        await expect(range_bit, f"current code {code}")
    for code in (255, -256):
        env.err_script.append(code)
        await expect(rail_bit, f"error code {code}")
    env.vout_script.extend([1, 4094])
    env.err_script.extend([254, -255])
    await expect(0, "codes one inside each end")
    check_no_fault(env, since, "range and rail codes")
    assert await env.read_ok(m.addr("FAULT")) == 0


def replay_current(env, since, until, words=()):
    """The current converter's checks replayed by the model from the given
    edge, at which no conversion may be in flight, with the reset words but
    for the given (register, word) pairs: every (edge, cause bits) raised,
    and the warning bits."""
    checks = evr_model.AdcChecks()
    cfg = evr_model.Config(dict(evr_model.RegisterFile().applied.words, **dict(words)))
    adc = env.iph
    starts = {}
    for edge, phase in adc.starts:
        if since <= edge <= until:
            starts.setdefault(edge, []).append(phase)
    valids = {}
    for edge, code, tag, asked in adc.valids:
        if since <= edge <= until:
            valids.setdefault(edge, []).append((code, tag))
    raised = []
    for edge in range(since, until + 1):
        for code, tag in valids.get(edge, ()):
            _, _, causes = checks.valid(adc.name, edge, code, cfg, tag)
            if causes:
                raised.append((edge + 1, causes))
        causes = checks.expire(edge, cfg)
        if causes:
            raised.append((edge, causes))
        for phase in starts.get(edge, ()):
            checks.start(adc.name, edge, phase)
    return raised, checks.warn_events


@cocotb.test()
async def test_random_tag_faults(dut):
    """Lost conversions and wrong tags drawn at random, with eight and with
    one active phase: every ADC fault, its edge and cause, and WARN.TAG
    against the model, replayed from the start of each phase set."""
    env = Env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    rng = random.Random(73)
    tag_bit = bit(env, "WARN", "TAG")
    adc_bit = bit(env, "FAULT", "ADC")
    await env.clocks(FRAME * 4)
    for installed in (0xFF, 0b00100000):
        word = m.put("PHASE_CFG", "INSTALLED", installed, m.reset("PHASE_CFG"))
        await commit(env, [(m.addr("PHASE_CFG"), word)])
        await env.clocks(FRAME * 4)
        segment = env.clock
        for trial in range(8):
            await env.write_ok(m.addr("WARN"), tag_bit)
            since = env.clock + 1
            kind = rng.choice(("lost", "wrong", "both"))
            if kind in ("lost", "both"):
                env.iph.drop_next = rng.randrange(1, 4)
            if kind in ("wrong", "both"):
                env.iph.tag_errors = rng.randrange(1, 4)
            await env.clocks(FRAME * 4)
            raised, warn = replay_current(env, segment, env.clock - 2)
            expected = [(edge, causes) for edge, causes in raised if edge >= since]
            falls = [entry[0] for entry in env.pin_trace if entry[0] >= since and entry[3] == 0]
            what = f"mask {installed:#x} trial {trial} ({kind})"
            dut._log.info(f"{what}: fault_n_o fell at {falls[:1]}, model causes {expected}, warnings {warn:#x}")
            if not expected:
                check_no_fault(env, since, what)
                continue
            edge, causes = expected[0]
            assert falls, f"{what}: no fault, model cause {causes:#x} at edge {edge}"
            assert edge <= falls[0] <= edge + LATCH_WINDOW, f"{what}: fault at {falls[0]}, model at {edge}"
            assert await env.read_ok(m.addr("ADC_CAUSE")) == causes
            await env.write_ok(m.addr("FAULT"), adc_bit)
            assert await env.read_ok(m.addr("FAULT")) == 0
            # every cause of this trial is in the cleared latch, so the next
            # trial starts with the fault output high
            await env.clocks(FRAME)
        seen = await env.read_ok(m.addr("WARN"))
        assert seen & tag_bit or not warn & tag_bit, f"WARN {seen:#x}, model warnings {warn:#x}"


@cocotb.test()
async def test_current_repetition_per_phase(dut):
    """The repetition warning of the current converter compares each sample
    with the previous sample of its own phase: every phase taking the same
    new code in each round repeats nothing, and one phase that keeps its code
    warns once its run reaches ADC_REPEAT; WARN.IPH_REPEAT against the model."""
    env = Env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    repeat_bit = bit(env, "WARN", "IPH_REPEAT")
    await commit(env, [(m.addr("ADC_REPEAT"), 3)])
    await env.clocks(FRAME * 4)
    rounds = {k: 0 for k in range(env.phases)}
    held = set()

    def source(env, phase):
        rounds[phase] += 1
        return 40 if phase in held else 10 + rounds[phase] % 200
    env.iph_source = source
    await env.clocks(FRAME * 3)
    await env.write_ok(m.addr("WARN"), repeat_bit)
    segment = env.clock
    await env.clocks(FRAME * 12)
    _, warn = replay_current(env, segment, env.clock - 2, [("ADC_REPEAT", 3)])
    seen = await env.read_ok(m.addr("WARN"))
    assert not warn & repeat_bit, f"the model warns for codes that change every round: {warn:#x}"
    assert not seen & repeat_bit, f"WARN {seen:#x} with every phase's code changing on each of its samples"

    held.add(5)
    await env.clocks(FRAME * 8)
    _, warn = replay_current(env, segment, env.clock - 2, [("ADC_REPEAT", 3)])
    seen = await env.read_ok(m.addr("WARN"))
    assert warn & repeat_bit, "the model gives no repetition warning for a held phase"
    assert seen & repeat_bit, f"WARN {seen:#x} with phase 5 held at one code"
    assert await env.read_ok(m.addr("FAULT")) == 0


def current_samples(env, until):
    """The current converter's checks replayed by the model from reset to edge
    until: (edge, tag, accepted, warning bits, cause bits) for every sample, and
    the latest accepted code of each phase."""
    checks = evr_model.AdcChecks()
    cfg = evr_model.RegisterFile().applied
    adc = env.iph
    valids = {}
    for edge, code, tag, _ in adc.valids:
        valids.setdefault(edge, []).append((code, tag))
    starts = {}
    for edge, phase in adc.starts:
        starts.setdefault(edge, []).append(phase)
    samples = []
    latest = {}
    for edge in range(until + 1):
        for code, tag in valids.get(edge, ()):
            accepted, warn, causes = checks.valid("IPH", edge, code, cfg, tag)
            samples.append((edge, tag, accepted, warn, causes))
            if accepted:
                latest[tag] = code
        checks.expire(edge, cfg)
        for phase in starts.get(edge, ()):
            checks.start("IPH", edge, phase)
    return samples, latest, checks.causes


@cocotb.test()
async def test_current_latency_rise(dut):
    """Eight phases, the current converter at 6 clocks and then at 8 from one
    conversion on. The sample after the step answers its own start by tag and
    the block learns the new latency: no ADC fault, WARN.TAG at the step as the
    model gives it (at most one sample's worth) and none later, and every phase
    register holds the latest code that the model accepted."""
    env = Env(dut, latencies={"IPH": 6})
    await env.start()
    await env.release_resets()
    m = env.map
    adc = env.iph
    tag_bit = bit(env, "WARN", "TAG")
    generation = [0]
    env.iph_source = lambda env, phase: 40 + 8 * generation[0] + phase
    await env.clocks(FRAME * 4)
    await env.write_ok(m.addr("WARN"), tag_bit)
    assert not (await env.read_ok(m.addr("WARN"))) & tag_bit, "WARN.TAG set before the step"

    # the step
    since = env.clock + 1
    adc.latency = 8
    await env.clocks(FRAME * 2)
    samples, _, _ = current_samples(env, env.clock - 2)
    stepped = [sample for sample in samples if sample[0] >= since]
    phases = {phase for edge, phase in adc.starts if edge >= since}
    assert phases == set(range(8)), f"phases started after the step: {sorted(phases)}"
    warned = [sample for sample in stepped if sample[3] & tag_bit]
    assert len(warned) <= 1, f"the model warns on {len(warned)} samples at the step"
    seen = (await env.read_ok(m.addr("WARN"))) & tag_bit
    assert seen == (tag_bit if warned else 0), f"WARN.TAG {seen:#x} at the step, model samples {warned}"
    await env.write_ok(m.addr("WARN"), tag_bit)
    settled = env.clock + 1

    # fresh codes for every phase, read back after two samples of each
    for step in range(1, 5):
        generation[0] = step
        await env.clocks(FRAME * 2)
        samples, latest, causes = current_samples(env, env.clock)
        for phase in range(8):
            value = await env.read_ok(m.iph_addr(phase))
            assert value == latest.get(phase), \
                f"generation {step}: IPH{phase} reads {value}, model's latest accepted code {latest.get(phase)}"
        assert causes == 0, f"generation {step}: model causes {causes:#x}"

    samples, _, _ = current_samples(env, env.clock - 2)
    later = [sample for sample in samples if sample[0] >= since]
    refused = [sample for sample in later if not sample[2]]
    assert later and not refused, f"the model refuses {len(refused)} of {len(later)} samples after the step"
    assert not [sample for sample in later if sample[0] >= settled and sample[3] & tag_bit]
    check_no_fault(env, since, "current latency step of two clocks")
    assert await env.read_ok(m.addr("ADC_CAUSE")) == 0
    assert not (await env.read_ok(m.addr("WARN"))) & tag_bit, "WARN.TAG after the step"
