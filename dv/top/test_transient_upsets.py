import cocotb

import evr_model
from plant import BuckPlant, load_step
from plant_rig import clocks_for, write_result
from test_transient_loop import (
    LOAD_STEP_LIMIT,
    SETPOINT,
    SETTLE_BAND,
    SETTLE_TIME,
    STEP_HIGH,
    STEP_SLEW,
    engine_on,
    on_plant,
    overrides,
    poll_status,
    profile,
)
from top_checks import MAP, PhaseCheck
from twins import flip_bit, resolve

BENCH = "transient_upsets"
MAKE_TARGET = f"make test BENCH={BENCH}"

# the main's captured error code and the bits whose upset "Shadow inputs"
# gives: the sign bit and the top magnitude bit
ERROR_CAPTURE = "u_adc_if.err_s0_q"
SIGN_BIT = 8
TOP_BIT = 7
APPLY_LEVEL = MAP.get("TRE_APPLY", "LEVEL", MAP.reset("TRE_APPLY"))
APPLY_SLOPE = MAP.get("TRE_APPLY", "SLOPE", MAP.reset("TRE_APPLY"))


class CaptureUpsets:
    """Inverts one bit of the main's error capture in the clock after edge 0
    of the updates that choose(index, start, last three codes) picks, when
    their conversion starts. The
    code of a conversion is fixed at its start, so the update that a load
    step first shows in can be picked before its edge 0."""

    def __init__(self, env, choose):
        self.env = env
        self.choose = choose
        self.handle = resolve(env.dut, ERROR_CAPTURE)
        self.fed = 0
        self.upsets = []
        self.overrides = []
        self.levels = {"on": 0, "off": 0}
        self.since = env.clock
        env.hooks.append(self)

    def __call__(self, env, clock):
        for kind in self.levels:
            level = env.read_net(f"tre_all{kind}")
            if level and not self.levels[kind]:
                self.overrides.append((clock, kind))
            self.levels[kind] = level
        while self.fed < len(env.errors_fed):
            start, _, due = env.errors_fed[self.fed]
            recent = [entry[1] for entry in env.errors_fed[max(0, self.fed - 2):self.fed + 1]]
            bit = self.choose(self.fed, start, recent) if due is not None else None
            self.fed += 1
            if bit is None:
                continue
            self.upsets.append((due, bit))

            def deposit(env, bit=bit):
                flip_bit(self.handle, bit)
            env.at(due, deposit)


def check_against_model(env, upsets, since, watched_from):
    """The loop check with the shadow in the model and each upset given to
    the model at its edge 0, and the model's override starts from the given
    clock on, as the first clock of tre_allon or tre_alloff with the kind."""
    model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre, shadow=True)
    model.run_at = env.run_at
    for edge, bit in upsets:
        model.capture_flips[edge] = 1 << bit
    check = PhaseCheck(env, model, since_edge=since)
    check.run()
    expected = [(event[2] + 1, event[3]) for event in model.tre.events
                if event[0] == "start" and event[2] + 1 > watched_from]
    return check, expected


def upsets_at_edges(env, upsets):
    missing = [edge for edge, _ in upsets if edge not in env.updates]
    assert not missing, f"upsets planned for edges {missing}, which are not edges 0"


@cocotb.test()
async def test_capture_upsets_at_steady_load(dut):
    """The sign bit and then the top magnitude bit of the main's error
    capture inverted just after edge 0, 100 updates apart, at a steady load:
    the main runs the wrong code and is rolled back, and the transient
    engine, which detects on the majority of the three captures, starts no
    override. Every command, vote and override follows the model."""
    plant = BuckPlant(vout=0.0)
    env, rules, since = await on_plant(dut, plant, engine_on())
    await env.until(lambda: env.pgood == 1, clocks_for(100e-6), "power good")
    await poll_status(env, clocks_for(10e-6))
    first = len(env.errors_fed) + 20
    picks = {first: SIGN_BIT, first + 100: TOP_BIT}

    def choose(index, start, recent):
        return picks.get(index)
    upsets = CaptureUpsets(env, choose)
    await env.write_ok(MAP.addr("WARN"), 0xFFFFFFFF)
    await poll_status(env, 16 * 260)
    warn = await env.read_ok(MAP.addr("WARN"))

    upsets_at_edges(env, upsets.upsets)
    check, expected = check_against_model(env, upsets.upsets, since, upsets.since)
    seen = upsets.overrides
    figures = {
        "make_target": MAKE_TARGET,
        "upsets": upsets.upsets,
        "overrides_model": expected,
        "overrides_seen": seen,
        "violation_warned": bool(MAP.get("WARN", "VIOLATION", warn)),
        "writers": check.writers,
    }
    write_result(BENCH, "capture_upsets_steady", figures)
    dut._log.info(f"capture upsets at steady load: {figures}")
    assert len(upsets.upsets) == 2, f"upsets made: {upsets.upsets}"
    assert not expected, f"the model starts overrides at clocks {expected}"
    assert not seen, f"spurious overrides from clocks {seen}"
    assert figures["violation_warned"], f"no WARN.VIOLATION after upsets of the main's capture: {warn:#x}"
    check.assert_clean()
    assert not rules.findings, "\n".join(rules.findings[:10])


async def load_step_with_upset(dut, name, bit):
    """0 to 150 A at 1 A/ns from eight fixed phases, with one bit of the
    main's capture inverted on the update that the step first shows in by
    the apply level or slope."""
    plant = BuckPlant(vout=0.0)
    env, rules, since = await on_plant(dut, plant, engine_on())
    await env.until(lambda: env.pgood == 1, clocks_for(100e-6), "power good")
    await poll_status(env, clocks_for(20e-6))
    step_clock = env.clock + 100
    before = max(abs(value - SETPOINT) for value in env.vout_trace[-clocks_for(5e-6):])

    def choose(index, start, recent):
        if upsets.upsets or start < step_clock:
            return None
        older = recent[-3] if len(recent) >= 3 else 0
        return bit if recent[-1] > APPLY_LEVEL or recent[-1] - older > APPLY_SLOPE else None
    upsets = CaptureUpsets(env, choose)
    first = len(env.vout_trace) + 100
    plant.load_wave = load_step((plant.clock + 100) * plant.dt, 0.0, STEP_HIGH, STEP_SLEW)
    await poll_status(env, clocks_for(SETTLE_TIME + 20e-6))
    trace = env.vout_trace
    peak = max(abs(value - SETPOINT) for value in trace[first:])
    late = max(abs(value - SETPOINT) for value in trace[first + clocks_for(SETTLE_TIME):])

    upsets_at_edges(env, upsets.upsets)
    check, expected = check_against_model(env, upsets.upsets, since, upsets.since)
    seen = upsets.overrides
    figures = {
        "make_target": MAKE_TARGET,
        "upsets": upsets.upsets,
        "error_codes_from_step": [code for start, code, _ in env.errors_fed if start >= step_clock][:12],
        "overrides_model": overrides(check),
        "override_starts_model": expected,
        "override_starts_seen": seen,
        "deviation_before_step_mv": round(before * 1e3, 3),
        "peak_deviation_mv": round(peak * 1e3, 3),
        "vout_every_2us_mv": profile(env, first - clocks_for(4e-6), clocks_for(2e-6)),
        "deviation_after_30us_mv": round(late * 1e3, 3),
        "limit_mv": LOAD_STEP_LIMIT * 1e3,
        "settle_band_mv": SETTLE_BAND * SETPOINT * 1e3,
        "target_met": peak <= LOAD_STEP_LIMIT and late <= SETTLE_BAND * SETPOINT,
        "writers": check.writers,
    }
    write_result(BENCH, name, figures)
    dut._log.info(f"{name}: {figures}")
    assert len(upsets.upsets) == 1, f"upsets made: {upsets.upsets}"
    starts = [event for event in check.model.tre.events if event[0] == "start"]
    assert starts and starts[0][3] == "on", f"the model starts no all-on override on the step: {starts}"
    assert seen == expected, f"override starts (clock, kind) {seen}, model {expected}"
    check.assert_clean()
    assert peak <= LOAD_STEP_LIMIT, f"output moved {peak * 1e3:.2f} mV"
    assert late <= SETTLE_BAND * SETPOINT, f"output {late * 1e3:.2f} mV away 30 us after the step"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_sign_upset_at_load_step(dut):
    """The sign bit of the main's capture inverted on the first update of a
    0 to 150 A step: the main's code turns negative, and the engine still
    starts its all-on override from the majority, not an all-off. The step
    stays within 45 mV and within 1% after 30 us, against the model."""
    await load_step_with_upset(dut, "sign_upset_at_step", SIGN_BIT)


@cocotb.test()
async def test_top_bit_upset_at_load_step(dut):
    """The same step with the top magnitude bit of the main's capture
    inverted on its first update."""
    await load_step_with_upset(dut, "top_bit_upset_at_step", TOP_BIT)
