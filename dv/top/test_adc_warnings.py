from collections import deque

import cocotb

import evr_model
from evr_env import Env, bring_up
from plant_rig import write_result
from top_checks import MAP

BENCH = "adc_warnings"
MAKE_TARGET = f"make test BENCH={BENCH}"
FRAME = 16
TAG_BIT = 1 << MAP.lsb("WARN", "TAG")
ADC_BIT = 1 << MAP.lsb("FAULT", "ADC")
TAG_CAUSE = 1 << MAP.lsb("ADC_CAUSE", "TAG")
# the latch may follow the valid edge of the sample that completes the count
# by one edge
LATCH_WINDOW = 1
QUIET_FRAMES = 6


def phase_cfg(installed):
    word = MAP.put("PHASE_CFG", "INSTALLED", installed, MAP.reset("PHASE_CFG"))
    return MAP.put("PHASE_CFG", "MANAGE", 0, word)


def adc_cfg(tag_limit=None):
    word = MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG"))
    if tag_limit is not None:
        word = MAP.put("ADC_CFG", "TAG_LIMIT", tag_limit, word)
    return word


def retagging(adc):
    """Lets the test give the next conversions of the current ADC another
    tag: each entry of adc.retag maps the phase of one start to the tag that
    comes back with its code."""
    adc.retag = deque()
    original = adc.start

    def start(clock, code, tag=0):
        due = original(clock, code, tag)
        if adc.retag and due is not None:
            new_tag = adc.retag.popleft()(tag)
            when, value, _, asked = adc.pending[-1]
            adc.pending[-1] = (when, value, new_tag & 7, asked)
        return due

    adc.start = start


async def regulating(dut, installed, tag_limit=None):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    retagging(env.iph)
    await env.start()
    await env.release_resets()
    await bring_up(env, [(MAP.addr("ADC_CFG"), adc_cfg(tag_limit)), (MAP.addr("PHASE_CFG"), phase_cfg(installed))])
    await env.clocks(FRAME * QUIET_FRAMES)
    return env


def replay(env, until, tag_limit=None):
    """The current ADC's starts and strobes from reset to the given edge
    through the model's checks: (WARN.TAG count, edge of the first TAG cause
    or None)."""
    checks = evr_model.AdcChecks()
    words = dict(evr_model.RegisterFile().applied.words)
    words["ADC_CFG"] = adc_cfg(tag_limit)
    cfg = evr_model.Config(words)
    adc = env.iph
    starts = deque((edge, phase) for edge, phase in adc.starts if edge <= until)
    valids = deque((edge, code, tag) for edge, code, tag, asked in adc.valids if edge <= until)
    first_cause = None
    for edge in range(0, until + 1):
        while valids and valids[0][0] == edge:
            _, code, tag = valids.popleft()
            _, _, causes = checks.valid("IPH", edge, code, cfg, tag)
            if causes & TAG_CAUSE and first_cause is None:
                first_cause = edge + 1
        checks.expire(edge, cfg)
        while starts and starts[0][0] == edge:
            checks.start("IPH", edge, starts.popleft()[1])
    return checks.tag_warnings, first_cause


async def observed_warnings(env, frames):
    """WARN.TAG polled over APB for the given frames, cleared each time it is
    seen: the clocks at which it was found set."""
    seen = []
    end = env.clock + frames * FRAME
    while env.clock < end:
        if await env.read_ok(MAP.addr("WARN")) & TAG_BIT:
            seen.append(env.clock)
            await env.write_ok(MAP.addr("WARN"), TAG_BIT)
    return seen


async def one_event(env, what, arm):
    """Arms one lost or wrong conversion and checks that it gives exactly one
    WARN.TAG, as the model does, and no fault."""
    await env.write_ok(MAP.addr("WARN"), TAG_BIT)
    assert not await env.read_ok(MAP.addr("WARN")) & TAG_BIT, f"{what}: WARN.TAG set before the event"
    before, _ = replay(env, env.clock - 4)
    arm()
    seen = await observed_warnings(env, 4)
    after, cause = replay(env, env.clock - 4)
    env.dut._log.info(f"{what}: WARN.TAG seen at clocks {seen}, model warnings {after - before}")
    assert after - before == 1, f"{what}: the model gives {after - before} warnings for this stimulus"
    assert cause is None, f"{what}: the model raises TAG at edge {cause}"
    assert len(seen) == 1, f"{what}: WARN.TAG seen set {len(seen)} times after one clear, at clocks {seen}"
    assert env.fault_n == 1 and await env.read_ok(MAP.addr("FAULT")) == 0, f"{what}: a fault latched"
    return {"what": what, "warn_clocks": seen, "model_warnings": after - before}


def next_active(installed):
    """The phase after a given one in the round-robin of the installed set."""
    phases = [k for k in range(8) if installed >> k & 1]
    return lambda tag: phases[(phases.index(tag) + 1) % len(phases)]


def drop_one(env):
    env.iph.drop_next = 1


def retag_one(env, mapping):
    env.iph.retag.append(mapping)


@cocotb.test()
async def test_one_phase_lost_and_wrong(dut):
    """One active phase, whose starts all carry tag 0: a lost conversion and
    a conversion that comes back with the tag of an idle phase each give
    exactly one WARN.TAG and no fault, also with the timeout well above the
    latency."""
    env = await regulating(dut, 0x01)
    results = []
    for round_index in range(3):
        results.append(await one_event(env, f"one phase, lost conversion {round_index}", lambda: drop_one(env)))
        await env.clocks(FRAME * 2)
    for round_index, tag in enumerate((1, 5)):
        results.append(await one_event(env, f"one phase, tag {tag} on a phase-0 conversion",
                                       lambda: retag_one(env, lambda _: tag)))
        await env.clocks(FRAME * 2)
    write_result(BENCH, "one_phase", {"make_target": MAKE_TARGET, "events": results})


@cocotb.test()
async def test_several_phases_lost_and_wrong(dut):
    """Eight active phases: a lost conversion, a wrong tag that names the next
    phase in the round-robin and one that names a phase half a rotation away
    each give exactly one WARN.TAG and no fault."""
    installed = 0xFF
    env = await regulating(dut, installed)
    results = []
    for round_index in range(2):
        results.append(await one_event(env, f"eight phases, lost conversion {round_index}", lambda: drop_one(env)))
        results.append(await one_event(env, f"eight phases, tag of the next phase {round_index}",
                                       lambda: retag_one(env, next_active(installed))))
        results.append(await one_event(env, f"eight phases, tag half a rotation away {round_index}",
                                       lambda: retag_one(env, lambda tag: tag ^ 4)))
    write_result(BENCH, "eight_phases", {"make_target": MAKE_TARGET, "events": results})


@cocotb.test()
async def test_three_phases_next_tag(dut):
    """Three active phases (0, 2 and 5): a wrong tag that names the next
    active phase, also across the wrap from 5 to 0, gives exactly one
    WARN.TAG."""
    installed = 0x25
    env = await regulating(dut, installed)
    for round_index in range(4):
        await one_event(env, f"three phases, tag of the next phase {round_index}",
                        lambda: retag_one(env, next_active(installed)))
        await env.clocks(FRAME + 2 * round_index)


async def consecutive_mismatches(dut, installed, limit, arm_many, what):
    """limit - 1 consecutive mismatches raise no fault, limit of them raise
    the ADC fault with cause TAG at the edge the model gives."""
    env = await regulating(dut, installed, tag_limit=limit)
    arm_many(env, limit - 1)
    await env.clocks(FRAME * 4)
    _, cause = replay(env, env.clock - 4, limit)
    assert cause is None, f"{what}: the model raises TAG at edge {cause} for {limit - 1} mismatches"
    assert env.fault_n == 1 and await env.read_ok(MAP.addr("FAULT")) == 0, \
        f"{what}: {limit - 1} consecutive mismatches latched a fault with TAG_LIMIT {limit}"

    since = env.clock
    arm_many(env, limit)
    for _ in range(FRAME * 4):
        await env.clocks(1)
        if env.fault_n == 0:
            break
    latch = env.clock if env.fault_n == 0 else None
    _, cause = replay(env, env.clock, limit)
    dut._log.info(f"{what}: {limit} consecutive mismatches, latch at edge {latch}, model cause at edge {cause}")
    assert cause is not None and cause > since, f"{what}: the model raises no TAG cause for {limit} mismatches"
    assert latch is not None, f"{what}: no fault for {limit} consecutive mismatches with TAG_LIMIT {limit}"
    assert cause <= latch <= cause + LATCH_WINDOW, f"{what}: fault at edge {latch}, model at edge {cause}"
    assert await env.read_ok(MAP.addr("FAULT")) == ADC_BIT
    assert await env.read_ok(MAP.addr("ADC_CAUSE")) == TAG_CAUSE


@cocotb.test()
async def test_one_phase_lost_count(dut):
    """One active phase with TAG_LIMIT 3: two lost conversions in a row count
    two mismatches, three count three and raise cause TAG."""
    def arm(env, count):
        env.iph.drop_next = count
    await consecutive_mismatches(dut, 0x01, 3, arm, "one phase, lost conversions")


@cocotb.test()
async def test_next_tag_count(dut):
    """Eight active phases with TAG_LIMIT 2: one conversion with the tag of
    the next phase counts one mismatch, two in a row count two and raise
    cause TAG."""
    def arm(env, count):
        for _ in range(count):
            retag_one(env, next_active(0xFF))
    await consecutive_mismatches(dut, 0xFF, 2, arm, "eight phases, tags of the next phase")
