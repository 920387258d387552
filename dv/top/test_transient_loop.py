import random

import cocotb

import evr_model
import rpr_model
from evr_env import Env, bring_up, fast_reader
from pins import VOUT_LSB
from plant import BuckPlant, Waveform, load_step
from plant_rig import clocks_for, microseconds, write_result
from top_checks import MAP, IntegratorWatch, PhaseCheck, PinRules

BENCH = "transient_loop"
MAKE_TARGET = f"make test BENCH={BENCH}"
STATUS = MAP.addr("STATUS")

# targets from the requirements
LOAD_STEP_LIMIT = 45e-3
SETTLE_TIME = 30e-6
SETTLE_BAND = 0.01
STEP_HIGH = 150.0
STEP_SLEW = 1.0

SETPOINT = MAP.reset("VID") * VOUT_LSB
MAX_SLEW = (1 << 18) - 1
SHADOW_INTEG_W = 20
BOUND_W = 18
VOTE_EDGE = evr_model.COMMAND_EDGE + 1
HELD_ERROR = 30


def quiet():
    return [(MAP.addr("ADC_CFG"), MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG")))]


def engine_on(word=None):
    word = MAP.reset("TRE_CFG") if word is None else word
    return [(MAP.addr("TRE_CFG"), MAP.put("TRE_CFG", "EN", 1, word))]


def managed(installed=0xFF, dwell=4):
    word = MAP.put("PHASE_CFG", "INSTALLED", installed, MAP.reset("PHASE_CFG"))
    word = MAP.put("PHASE_CFG", "MANAGE", 1, word)
    timing = MAP.put("PH_TIMING", "DWELL", dwell, MAP.reset("PH_TIMING"))
    return [(MAP.addr("PHASE_CFG"), word), (MAP.addr("PH_TIMING"), timing)]


async def scripted(dut, writes=(), currents=None):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    if currents is not None:
        env.iph_codes = list(currents)
    rules = PinRules()
    env.hooks.append(rules)
    await env.start()
    await env.release_resets()
    await bring_up(env, quiet() + list(writes))
    return env, rules


async def on_plant(dut, plant, writes=()):
    env = Env(dut)
    env.attach_plant(plant)
    rules = PinRules()
    await env.start()
    await env.release_resets()
    since = env.pin_history["rst_n"][-1][0]
    await bring_up(env, quiet() + [(MAP.addr("SS_SLEW"), MAX_SLEW)] + list(writes))
    env.hooks.append(rules)
    return env, rules, since


async def poll_status(env, clocks):
    end = env.clock + clocks
    words = []
    while env.clock < end:
        words.append(await env.read_ok(STATUS))
    return words


def overrides(check):
    """(kind, start edge, hand-back edge) of every override in the model."""
    found = []
    start = None
    for event in check.model.tre.events:
        if event[0] == "start":
            start = event
        elif event[0] == "handback" and start is not None:
            found.append((start[3], start[2], event[2]))
            start = None
    return found


def profile(env, first, stride):
    return [round(value * 1e3, 1) for value in env.vout_trace[first::stride]]


def deviation(env, first, settle):
    trace = env.vout_trace
    peak = max(abs(value - SETPOINT) for value in trace[first:])
    late = max(abs(value - SETPOINT) for value in trace[settle:])
    late_at = max(range(settle, len(trace)), key=lambda index: abs(trace[index] - SETPOINT))
    return peak, late, microseconds(late_at - first)


async def load_step_against_model(dut, name, manage):
    plant = BuckPlant(vout=0.0)
    writes = engine_on()
    if manage:
        writes += managed(dwell=416)
    env, rules, since = await on_plant(dut, plant, writes)
    await env.until(lambda: env.pgood == 1, clocks_for(100e-6), "power good")
    watch = IntegratorWatch(*[getattr(evr_model.RegisterFile().applied.bank(), item) for item in ("imin", "imax")])
    env.hooks.append(watch)
    words = await poll_status(env, clocks_for(180e-6 if manage else 20e-6))
    count_before = MAP.get("STATUS", "COUNT", words[-1])

    first = len(env.vout_trace) + 100
    before = max(abs(value - SETPOINT) for value in env.vout_trace[-clocks_for(5e-6):])
    plant.load_wave = load_step((plant.clock + 100) * plant.dt, 0.0, STEP_HIGH, STEP_SLEW)
    words += await poll_status(env, clocks_for(SETTLE_TIME + 20e-6))
    peak, late, late_at = deviation(env, first, first + clocks_for(SETTLE_TIME))
    edge_of_first = env.clock - (len(env.vout_trace) - first)
    phase_faults = await env.read_ok(MAP.addr("PHASE_FAULT"))

    check = PhaseCheck(env, since_edge=since)
    check.run()
    events = overrides(check)
    rules_seen = [(edge, rule) for edge, rule, _, _ in check.phase_rules if edge >= edge_of_first]
    figures = {
        "make_target": MAKE_TARGET,
        "count_before_step": count_before,
        "count_after": MAP.get("STATUS", "COUNT", words[-1]),
        "deviation_before_step_mv": round(before * 1e3, 3),
        "peak_deviation_mv": round(peak * 1e3, 3),
        "vout_every_2us_mv": profile(env, first - clocks_for(4e-6), clocks_for(2e-6)),
        "deviation_after_30us_mv": round(late * 1e3, 3),
        "worst_after_30us_at_us": late_at,
        "moves_after_step_us": [(rule, microseconds(edge - edge_of_first)) for edge, rule in rules_seen
                                if rule != "present"],
        "overrides": events,
        "phase_faults": phase_faults,
        "phase_rules_after_step": rules_seen[:12],
        "updates_checked": len(check.results),
        "status_reads_checked": len(check.status_reads),
        "writers": check.writers,
        "marked_updates": len(check.marked_edges),
    }
    write_result(BENCH, name, figures)
    dut._log.info(f"{name}: {figures}")
    check.assert_clean()
    assert env.fault_n == 1, "a fault latched"
    assert events and events[0][0] == "on", f"no all-on override on the step: {events}"
    assert check.writers.get("hand-back"), f"no hand-back preset: {check.writers}"
    # the windup guard acts on the hand-back update unless its error is zero
    assert check.marked_edges and check.marked_edges[0] >= check.handback_edges[0], \
        f"no update marked from the hand-back at {check.handback_edges[0]}: {check.marked_edges[:5]}"
    assert not watch.outside, f"pid_integ outside its clamp: {watch.outside[:5]}"
    assert peak <= LOAD_STEP_LIMIT, f"output moved {peak * 1e3:.2f} mV"
    assert late <= SETTLE_BAND * SETPOINT, f"output {late * 1e3:.2f} mV away 30 us after the step"
    assert not rules.findings, "\n".join(rules.findings[:10])
    return check, events, count_before


@cocotb.test()
async def test_load_step_eight_against_model(dut):
    """0 to 150 A at 1 A/ns with the transient engine on and eight fixed phases,
    with every command, hold and hand-back preset against the model: within
    45 mV, and within 1% after 30 us."""
    await load_step_against_model(dut, "load_step_eight_model", manage=False)


@cocotb.test()
async def test_load_step_one_against_model(dut):
    """The same step from one phase: the apply event brings in every healthy
    phase, the full-count bank lands during the override through one
    recompute, and the loop follows the model throughout."""
    check, events, count_before = await load_step_against_model(dut, "load_step_one_model", manage=True)
    assert count_before == 1, f"not shed to one phase before the step (count {count_before})"
    _, start, handback = events[0]
    all_in = [edge for edge, rule, _, _ in check.phase_rules if rule == "all-in" and edge > start]
    assert all_in and all_in[0] < handback, f"all-in at {all_in}, override {start} to {handback}"
    assert all_in[0] + 16 in check.recompute_edges, f"recompute {check.recompute_edges}, all-in {all_in[0]}"


@cocotb.test()
async def test_dvid_shed_during_release_override(dut):
    """A DVID ramp down from 0.75 V to 0.65 V, and a load release from 100 A to
    10 A during it that starts an all-off override. The filtered current
    crosses the drop levels while the reference moves: no move is made while
    the override holds, the drops follow one per dwell while the ramp runs,
    and every command and presented set follows the model."""
    release_levels = MAP.put("TRE_RELEASE", "LEVEL", 10, MAP.put("TRE_RELEASE", "SLOPE", 8, 0))
    plant = BuckPlant(vout=0.0, load=100.0)
    writes = engine_on() + managed(dwell=104) + [(MAP.addr("TRE_RELEASE"), release_levels)]
    env, rules, since = await on_plant(dut, plant, writes)
    words = await poll_status(env, clocks_for(60e-6))
    assert MAP.get("STATUS", "COUNT", words[-1]) == 4, f"not at four phases at 100 A: {words[-1]:#x}"

    low_vid = 1300
    slew = 31457
    await env.write_ok(MAP.addr("DVID_SLEW"), slew)
    await env.write_ok(MAP.addr("VID"), low_vid)
    await env.write_ok(MAP.addr("COMMIT"), 1)
    ramp_from = env.clock
    release = (plant.clock + clocks_for(4e-6)) * plant.dt
    plant.load_wave = Waveform.steps(100.0, [(release, 10.0, 1e9)])
    words += await poll_status(env, clocks_for(50e-6))
    final = abs(env.vout_trace[-1] - low_vid * VOUT_LSB)
    trace_from = len(env.vout_trace) - clocks_for(56e-6)

    check = PhaseCheck(env, since_edge=since)
    check.run()
    high_ref = MAP.reset("VID") << 16
    low_ref = low_vid << 16

    def moving(edge):
        value = check.reference_at(edge)
        return value is not None and low_ref < value < high_ref

    events = [event for event in overrides(check) if event[1] > ramp_from]
    drops = [edge for edge, rule, _, _ in check.phase_rules if rule == "drop" and edge > ramp_from]
    held_moves = [(edge, rule) for edge, rule, _, _ in check.phase_rules
                  if rule in ("add", "drop") and env.transient_at(edge - 1)]
    figures = {
        "make_target": MAKE_TARGET,
        "overrides": events,
        "drops": drops,
        "drops_while_ramping": [edge for edge in drops if moving(edge)],
        "final_error_mv": round(final * 1e3, 3),
        "vout_every_2us_mv": profile(env, trace_from, clocks_for(2e-6)),
        "errors_every_4_updates": [code for clock, code, _ in env.errors_fed if clock > ramp_from][::4],
        "count_at_end": MAP.get("STATUS", "COUNT", words[-1]),
        "updates_checked": len(check.results),
        "status_reads_checked": len(check.status_reads),
        "marked_while_ramping": sum(1 for edge in check.marked_edges if moving(edge)),
    }
    write_result(BENCH, "dvid_shed_release", figures)
    dut._log.info(f"dvid, release and shed: {figures}")
    check.assert_clean()
    assert env.fault_n == 1, "a fault latched"
    assert events and events[0][0] == "off" and moving(events[0][1]), f"no all-off override during the ramp: {events}"
    assert not held_moves, f"moves by current during an override: {held_moves}"
    assert len(figures["drops_while_ramping"]) >= 2, f"drops {drops}, while ramping {figures['drops_while_ramping']}"
    assert all(edge >= events[0][2] for edge in drops), f"a drop before the hand-back at {events[0][2]}: {drops}"
    assert figures["count_at_end"] == 1, f"count {figures['count_at_end']} at 10 A"
    assert figures["marked_while_ramping"], "no update of the ramp marked by the windup guard"
    assert final <= SETTLE_BAND * low_vid * VOUT_LSB, f"output {final * 1e3:.1f} mV from 0.65 V at the end"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_dvid_ramp_alone_starts_no_override(dut):
    """The DVID ramp of the test above at 100 A with no load release, and the
    release level at 10 codes: the loop follows the ramp, so no override
    starts, and every command follows the model."""
    release_levels = MAP.put("TRE_RELEASE", "LEVEL", 10, MAP.put("TRE_RELEASE", "SLOPE", 8, 0))
    plant = BuckPlant(vout=0.0, load=100.0)
    writes = engine_on() + managed(dwell=104) + [(MAP.addr("TRE_RELEASE"), release_levels)]
    env, rules, since = await on_plant(dut, plant, writes)
    await poll_status(env, clocks_for(60e-6))

    low_vid = 1300
    await env.write_ok(MAP.addr("DVID_SLEW"), 31457)
    await env.write_ok(MAP.addr("VID"), low_vid)
    await env.write_ok(MAP.addr("COMMIT"), 1)
    ramp_from = env.clock
    await poll_status(env, clocks_for(30e-6))
    final = abs(env.vout_trace[-1] - low_vid * VOUT_LSB)

    check = PhaseCheck(env, since_edge=since)
    check.run()
    events = [event for event in overrides(check) if event[1] > ramp_from]
    errors = [code for clock, code, _ in env.errors_fed if clock > ramp_from]
    figures = {
        "make_target": MAKE_TARGET,
        "overrides": events,
        "error_range": (min(errors), max(errors)),
        "final_error_mv": round(final * 1e3, 3),
        "marked_updates": sum(1 for edge in check.marked_edges if edge > ramp_from),
    }
    write_result(BENCH, "dvid_ramp_alone", figures)
    dut._log.info(f"dvid ramp alone: {figures}")
    check.assert_clean()
    assert env.fault_n == 1, "a fault latched"
    assert not events, f"the ramp started overrides: {events}"
    assert figures["marked_updates"], "no update of the ramp marked by the windup guard"
    assert final <= SETTLE_BAND * low_vid * VOUT_LSB, f"output {final * 1e3:.1f} mV from 0.65 V at the end"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_fast_dvid_up_ramp_starts_no_override(dut):
    """DR-33: an upward DVID ramp from 0.75 V to 0.85 V at 40 mV/us, the top
    of the required range, at 100 A with eight fixed phases, the reset bank
    and the reset apply levels. The DVID flag raises the apply level by LAG
    while the loop lags the reference, so no override starts, and every
    command follows the model."""
    plant = BuckPlant(vout=0.0, load=100.0)
    env, rules, since = await on_plant(dut, plant, engine_on())
    await poll_status(env, clocks_for(60e-6))

    high_vid = 1700
    slew = 251658
    assert slew > MAP.reset("DVID_FAST"), "the ramp is not faster than DVID_FAST"
    await env.write_ok(MAP.addr("DVID_SLEW"), slew)
    await env.write_ok(MAP.addr("VID"), high_vid)
    await env.write_ok(MAP.addr("COMMIT"), 1)
    ramp_from = env.clock
    await poll_status(env, clocks_for(30e-6))
    final = abs(env.vout_trace[-1] - high_vid * VOUT_LSB)

    check = PhaseCheck(env, since_edge=since)
    check.run()
    events = [event for event in overrides(check) if event[1] > ramp_from]
    errors = [code for clock, code, _ in env.errors_fed if clock > ramp_from]
    level = MAP.get("TRE_APPLY", "LEVEL", MAP.reset("TRE_APPLY"))
    figures = {
        "make_target": MAKE_TARGET,
        "overrides": events,
        "error_range": (min(errors), max(errors)),
        "updates_above_apply_level": sum(1 for code in errors if code > level),
        "errors_every_4_updates": errors[::4],
        "peak_vout_mv": round(max(env.vout_trace[-clocks_for(30e-6):]) * 1e3, 1),
        "final_error_mv": round(final * 1e3, 3),
        "marked_updates": sum(1 for edge in check.marked_edges if edge > ramp_from),
    }
    write_result(BENCH, "fast_dvid_up_ramp", figures)
    dut._log.info(f"fast dvid up ramp: {figures}")
    check.assert_clean()
    assert env.fault_n == 1, "a fault latched"
    assert not events, f"the ramp started overrides: {events}"
    assert figures["marked_updates"], "no update of the ramp marked by the windup guard"
    assert final <= SETTLE_BAND * high_vid * VOUT_LSB, f"output {final * 1e3:.1f} mV from 0.85 V at the end"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_commit_and_fault_drop_during_release(dut):
    """An all-off override held by a negative error: a commit written during it
    waits, and a phase OCP during it drops the count from two to one with no
    idle phase left. The drop and its bank switch land during the override,
    the commit lands at the hand-back, and every command, the recompute and
    the hand-back preset follow the model."""
    release_time = MAP.put("TRE_TIME", "RELEASE", 1500, MAP.reset("TRE_TIME"))
    writes = managed(installed=0b11) + [(MAP.addr("TRE_TIME"), release_time)] + engine_on()
    env, rules = await scripted(dut, writes, currents=[200, 200] + [0] * 6)
    env.err_default = lambda env: 1
    await env.clocks(16 * 30)
    words = [await env.read_ok(STATUS)]
    assert MAP.get("STATUS", "COUNT", words[0]) == 2, f"STATUS {words[0]:#x}"

    env.err_script.extend([-60, -70, -60] + [-30] * 60 + [0] * 10)
    await env.until(lambda: env.transient_at(env.clock) == 1, 10 * 16, "tre_active")
    await env.write_ok(MAP.bank_addr(0, "KP"), 2600)
    await env.write_ok(MAP.addr("COMMIT"), 1)
    env.iph_codes[1] = 450
    while env.transient_at(env.clock) == 1:
        words.append(await env.read_ok(STATUS))
    words += await poll_status(env, 16 * 12)
    phase_faults = await env.read_ok(MAP.addr("PHASE_FAULT"))
    faults = await env.read_ok(MAP.addr("FAULT"))

    check = PhaseCheck(env)
    check.run()
    dut._log.info(f"writers {check.writers}, rules {check.phase_rules}, landings {check.landing_edges}, "
                  f"recompute {check.recompute_edges}, hand-back {check.handback_edges}")
    check.assert_clean()
    events = overrides(check)
    assert events and events[-1][0] == "off", f"overrides {events}"
    _, start, handback = events[-1]
    drops = [edge for edge, rule, _, _ in check.phase_rules if rule == "fault drop"]
    assert drops and start < drops[0] < handback, f"fault drop at {drops}, override {start} to {handback}"
    assert drops[0] + 16 in check.recompute_edges, f"recompute {check.recompute_edges}, drop {drops[0]}"
    assert handback in check.landing_edges, f"landings {check.landing_edges}, hand-back {handback}"
    assert phase_faults == 0b10 and faults == 0, f"PHASE_FAULT {phase_faults:#x}, FAULT {faults:#x}"
    assert MAP.get("STATUS", "COUNT", words[-1]) == 1 and MAP.get("STATUS", "MASK", words[-1]) == 1
    assert not rules.findings, "\n".join(rules.findings[:10])


class VoteRecord:
    """Bounds, main command and voted command of every vote."""

    def __init__(self, dut):
        vote = dut.g_rpr.u_rpr.u_vote
        self.bound_lo = fast_reader(vote.bound_lo)
        self.bound_up = fast_reader(vote.bound_up)
        self.votes = []

    def __call__(self, env, clock):
        if env.read_net("rpr_vld_s7") != 1:
            return
        self.votes.append((clock, self.bound_lo(), env.read_net("pid_duty_s6"), self.bound_up(),
                           env.read_net("rpr_duty_s7")))


def signed_bound(value):
    return rpr_model.to_signed(value, BOUND_W)


def shadow_check(env, deposits):
    """The loop check with the shadow in the model, the given channel upsets
    applied to the model before the edge 0 that reads them, and the model's
    vote of every update kept by its edge."""
    model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre, shadow=True)
    model.run_at = env.run_at
    model.deposits.update(deposits)
    votes = {}
    update = model.update

    def update_and_keep(e, run_before, run_compute=None, edge=None):
        duty = update(e, run_before, run_compute, edge)
        if model.vote is not None:
            votes[edge] = model.vote
        return duty
    model.update = update_and_keep
    check = PhaseCheck(env, model)
    check.run()
    return check, votes


def bounds_against_model(record, votes):
    """Votes whose registered bounds differ from the model's."""
    differing = []
    for clock, low, _, high, _ in record.votes:
        vote = votes.get(clock - VOTE_EDGE)
        if vote is not None and (signed_bound(low), signed_bound(high)) != (vote.bound_lo, vote.bound_up):
            differing.append((clock, (signed_bound(low), signed_bound(high)), (vote.bound_lo, vote.bound_up)))
    return differing


@cocotb.test()
async def test_shadow_upset_inverts_bounds(dut):
    """The sign bit and the next bit of the upper channel's integrator flip
    after the re-anchor of an update, with the error held at 30 codes so the
    integrators stand far above IMIN and no command is held. The next update
    clamps the upset integrator to IMIN, so its pair is inverted (L above U),
    it is rejected and the main command passes. The channels are then
    re-anchored, every later main command lies inside its bounds, and the
    bounds and the voted command equal the model's on every update."""
    env, rules = await scripted(dut)
    record = VoteRecord(dut)
    env.hooks.append(record)
    env.err_default = lambda env: HELD_ERROR
    await env.clocks(16 * 60)
    edge0 = env.updates[-1]
    handle = env.dut.g_rpr.u_rpr.u_upper.integ
    upset_clock = edge0 + 16 + 10
    flip = (1 << (SHADOW_INTEG_W - 1)) | (1 << (SHADOW_INTEG_W - 2))

    def deposit(env):
        handle.value = int(handle.value) ^ flip

    def model_upset(model):
        channel = model.shadow.channels["up"]
        channel.integ = rpr_model.to_signed(channel.integ ^ flip, SHADOW_INTEG_W)

    env.at(upset_clock, deposit)
    await env.clocks(16 * 30)
    counts = {name: await env.read_ok(MAP.addr(name)) for name in ("VIOLATIONS", "REJECTIONS", "ROLLBACKS")}
    warn = await env.read_ok(MAP.addr("WARN"))

    upset_edge = min(edge for edge in env.updates if edge > upset_clock)
    check, votes = shadow_check(env, {upset_edge: model_upset})
    after = [vote for vote in record.votes if vote[0] > upset_clock]
    cases = [votes[vote[0] - VOTE_EDGE].case for vote in after if vote[0] - VOTE_EDGE in votes]
    inverted = [vote for vote in after if signed_bound(vote[1]) > signed_bound(vote[3])]
    outside = [vote for vote in after[1:] if not signed_bound(vote[1]) <= vote[2] <= signed_bound(vote[3])]
    differing = bounds_against_model(record, votes)
    dut._log.info(f"votes after the upset: {after[:4]}, model cases {cases[:4]}, counts {counts}")
    check.assert_clean()
    assert not differing, f"bounds (clock, RTL, model): {differing[:4]}"
    assert cases and cases[0] == "reject" and votes[upset_edge].inverted, f"model cases after the upset {cases[:4]}"
    assert inverted and inverted[0] == after[0], f"the first pair after the upset is not inverted: {after[:3]}"
    assert len(inverted) == 1, f"more than one inverted pair: {inverted[:4]}"
    assert after[0][4] == after[0][2], f"the rejected pair did not pass the main command: {after[0]}"
    assert all(vote[4] == vote[2] for vote in after), f"the vote replaced a main command: {after[:4]}"
    assert not outside, f"main commands outside later bounds: {outside[:4]}"
    assert counts == {"VIOLATIONS": 0, "REJECTIONS": 1, "ROLLBACKS": 0}, counts
    assert warn >> MAP.lsb("WARN", "REJECT") & 1 and not warn >> MAP.lsb("WARN", "VIOLATION") & 1, f"WARN {warn:#x}"
    assert env.fault_n == 1
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_shadow_offset_forces_violations(dut):
    """Both channel integrators are raised by 400 duty LSB after the
    re-anchor of an update, so the main falls outside an accepted pair:
    below its bounds, or, while a channel command is held, with its
    integrator below the channel state widened by GUARD. The voter passes
    the midpoint of the channel commands on three votes, requests one
    rollback, and the main is inside again on the next update. No vote of
    the run passes a command outside an accepted pair, and the bounds, the
    main and the voted commands equal the model's."""
    offset = 400
    env, rules = await scripted(dut)
    lower = env.dut.g_rpr.u_rpr.u_lower
    upper = env.dut.g_rpr.u_rpr.u_upper
    record = VoteRecord(dut)
    channel_duty = (fast_reader(lower.duty_o), fast_reader(upper.duty_o))
    duties = {}
    env.hooks += [record, lambda env, clock: duties.__setitem__(clock, tuple(read() for read in channel_duty))]
    rng = random.Random(7)
    env.err_default = lambda env: rng.randint(-3, 3)
    await env.clocks(16 * 40)
    upset_clock = env.updates[-1] + 16 + 10

    def deposit(env):
        for handle in (lower.integ, upper.integ):
            value = int(handle.value)
            handle.value = (value + offset) & ((1 << SHADOW_INTEG_W) - 1)

    def model_upset(model):
        for channel in model.shadow.channels.values():
            channel.integ = rpr_model.to_signed(channel.integ + offset, SHADOW_INTEG_W)

    env.at(upset_clock, deposit)
    await env.clocks(16 * 20)
    counts = {name: await env.read_ok(MAP.addr(name)) for name in ("VIOLATIONS", "REJECTIONS", "ROLLBACKS", "LOCKS")}
    faults = await env.read_ok(MAP.addr("FAULT"))

    upset_edge = min(edge for edge in env.updates if edge > upset_clock)
    check, votes = shadow_check(env, {upset_edge: model_upset})
    width = MAP.get("RPR_GUARD", "WIDTH", MAP.reset("RPR_GUARD"))
    passed_outside = []
    outside = []
    for clock, low, main, high, voted in record.votes:
        low, high = signed_bound(low), signed_bound(high)
        if low > high or high - low > width:
            continue
        if not low <= voted <= high:
            passed_outside.append((clock, low, main, high, voted))
        vote = votes.get(clock - VOTE_EDGE)
        if clock > upset_clock and vote is not None and not (low <= main <= high and vote.state_ok):
            duty_lo, duty_up = duties[clock - 1]
            outside.append((clock, low, main, high, voted, (duty_lo + duty_up) >> 1, vote.held, vote.case))
    after = [vote for vote in record.votes if vote[0] > upset_clock]
    cases = [(votes[vote[0] - VOTE_EDGE].case, votes[vote[0] - VOTE_EDGE].rollback) for vote in after[:4]]
    differing = bounds_against_model(record, votes)
    dut._log.info(f"votes with the main outside: {outside}, model cases {cases}, counts {counts}")
    check.assert_clean()
    assert not differing, f"bounds (clock, RTL, model): {differing[:4]}"
    assert not passed_outside, f"votes that passed a command outside an accepted pair: {passed_outside[:4]}"
    assert len(outside) == 3 and [vote[0] for vote in outside] == [vote[0] for vote in after[:3]], \
        f"main outside on {outside}, votes after the upset {after[:5]}"
    assert all(vote[4] == vote[5] for vote in outside), f"the voter did not pass the midpoint: {outside}"
    assert cases == [("violation", False), ("violation", False), ("violation", True), ("close", False)], cases
    assert counts == {"VIOLATIONS": 3, "REJECTIONS": 0, "ROLLBACKS": 1, "LOCKS": 0}, counts
    assert faults == 0 and env.fault_n == 1, f"FAULT {faults:#x}"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_no_phase_left_during_all_on(dut):
    """Two installed phases, both carrying a current above the phase OCP level
    during an all-on override. The first latch drops the count with no idle
    phase left, the second leaves no healthy phase, so FAULT.NO_PHASE
    latches, the override ends one clock after the latch, and the hand-back
    update takes the start value, which outranks the preset. Every command
    up to the latch and the writers follow the model."""
    apply_time = MAP.put("TRE_TIME", "APPLY", 1500, MAP.reset("TRE_TIME"))
    writes = managed(installed=0b11) + [(MAP.addr("TRE_TIME"), apply_time)] + engine_on()
    env, rules = await scripted(dut, writes, currents=[200, 200] + [0] * 6)
    events = []
    env.hooks.append(lambda env, clock: events.append((clock, env.read_net("prot_fault_evt")))
                     if env.read_net("prot_fault_evt") else None)
    env.err_default = lambda env: 1
    await env.clocks(16 * 30)

    env.err_script.extend([70, 60, 50] + [30] * 80)
    await env.until(lambda: env.transient_at(env.clock) == 1, 10 * 16, "tre_active")
    env.iph_codes[0] = 450
    env.iph_codes[1] = 450
    await env.until(lambda: env.fault_n == 0, 16 * 16, "a rail fault")
    await env.clocks(16 * 6)
    faults = await env.read_ok(MAP.addr("FAULT"))
    phase_faults = await env.read_ok(MAP.addr("PHASE_FAULT"))

    check = PhaseCheck(env)
    check.run()
    no_phase = 1 << MAP.lsb("FAULT", "NO_PHASE")
    latched = [clock for clock, bits in events if bits & no_phase]
    dut._log.info(f"fault events {events}, writers {check.writers}, rules {check.phase_rules}, "
                  f"hand-back {check.handback_edges}, transient {env.transient[-4:]}")
    check.assert_clean()
    assert faults == no_phase and phase_faults == 0b11, f"FAULT {faults:#x}, PHASE_FAULT {phase_faults:#x}"
    assert len(latched) == 1, f"NO_PHASE events {events}"
    clock = latched[0]
    assert env.transient_at(clock) == 1 and env.transient_at(clock + 1) == 0, \
        f"tre_active {env.transient_at(clock)} in the clock after the latch edge and " \
        f"{env.transient_at(clock + 1)} one clock later"
    assert any(rule == "fault drop" for _, rule, _, _ in check.phase_rules), check.phase_rules
    handback = [edge for edge in check.handback_edges if edge > clock]
    assert not handback, f"a hand-back preset was written after the fault at {handback}"
    assert check.model.tre.events[-1][0] == "handback", check.model.tre.events[-2:]
    late = [entry for entry in env.pin_trace if entry[0] > clock + 1 and entry[1]]
    assert not late, f"pwm_o high after the kill: {late[:3]}"
    assert not rules.findings, "\n".join(rules.findings[:10])
