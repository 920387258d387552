import cocotb

import evr_model
from evr_env import Env, bring_up, commit, fast_reader
from pins import VOUT_LSB
import loop_tuning
from plant import BuckPlant, Waveform
from plant_rig import MINIMAL, clocks_for, microseconds, write_result
from top_checks import MAP, IntegratorWatch, PhaseCheck, PinRules

STATUS = MAP.addr("STATUS")
ERR_RAIL_HIGH = MAP.const("ERR_MAX")
ERR_RAIL_LOW = MAP.const("ERR_MIN")
VIN_RAIL = 1023
BANK_ALL = 7
MAX_SLEW = (1 << 18) - 1
FRAME = MAP.const("FRAME_LEN")
PREDICTION_MARGIN = 5e-3
BENCH = "loop_corners_min" if MINIMAL else "loop_corners"


def quiet(env):
    return [(MAP.addr("ADC_CFG"), MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG")))]


async def scripted(dut, writes=(), currents=None):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    if currents is not None:
        env.iph_codes = list(currents)
    rules = PinRules()
    env.hooks.append(rules)
    await env.start()
    await env.release_resets()
    await bring_up(env, quiet(env) + list(writes))
    return env, rules


def managed(installed=0xFF, rotate=0, dwell=4, rotate_updates=0):
    word = MAP.put("PHASE_CFG", "INSTALLED", installed, MAP.reset("PHASE_CFG"))
    word = MAP.put("PHASE_CFG", "MANAGE", 1, word)
    word = MAP.put("PHASE_CFG", "ROTATE", rotate, word)
    timing = MAP.put("PH_TIMING", "DWELL", dwell, MAP.reset("PH_TIMING"))
    if rotate_updates:
        timing = MAP.put("PH_TIMING", "ROTATE", rotate_updates, timing)
    return [(MAP.addr("PHASE_CFG"), word), (MAP.addr("PH_TIMING"), timing)]


async def poll_status(env, clocks):
    """Reads STATUS back to back for the given number of clocks."""
    end = env.clock + clocks
    words = []
    while env.clock < end:
        words.append(await env.read_ok(STATUS))
    return words


def high_since(env, phase, since):
    for index, entry in enumerate(env.pin_trace):
        end = env.pin_trace[index + 1][0] if index + 1 < len(env.pin_trace) else env.clock + 1
        if end > since and entry[1] is not None and entry[1] >> phase & 1:
            return max(entry[0], since)
    return None


@cocotb.test()
async def test_rail_codes_with_integrator_clamped(dut):
    """Error codes held at both rails of the error converter, with the Vin code
    at its own rail for part of the time, while the integrator sits at IMAX
    and then at IMIN. Every command and integrator value follows the model,
    the integrator never leaves its clamp, the rails warn without a fault,
    and in the default build the fault-free shadow neither violates nor
    rejects."""
    imin = 8000
    imax = evr_model.RegisterFile().applied.bank().imax
    env, rules = await scripted(dut, [(MAP.bank_addr(BANK_ALL, "IMIN"), imin)])
    watch = IntegratorWatch(imin, imax)
    env.hooks.append(watch)
    await env.write_ok(MAP.addr("WARN"), 0xFFFFFFFF)

    # the integrator winds up to IMAX at +255, and at -256 the anti-windup
    # holds it at IMIN. The Vin code sits at its own rail inside the +255 run.
    script = [ERR_RAIL_HIGH] * 260 + [0] * 30 + [ERR_RAIL_LOW] * 200 + [0] * 40
    env.err_script.extend(script)
    vin_rail_from = env.clock + 16 * 200
    env.at(vin_rail_from, lambda env: setattr(env, "vin_code", VIN_RAIL))
    env.at(vin_rail_from + 16 * 40, lambda env: setattr(env, "vin_code", 600))
    await env.clocks(16 * (len(script) + 4))
    shadow = {}
    if env.has_rpr:
        shadow = {name: await env.read_ok(MAP.addr(name)) for name in ("VIOLATIONS", "REJECTIONS", "ROLLBACKS")}

    # rail to rail on every update, which no plant can do, for the clamps of
    # the derivative and the integrator together
    alternation = [ERR_RAIL_HIGH, ERR_RAIL_LOW] * 12 + [2] * 40
    env.err_script.extend(alternation)
    await env.clocks(16 * (len(alternation) + 8))

    warn = await env.read_ok(MAP.addr("WARN"))
    faults = await env.read_ok(MAP.addr("FAULT"))
    check = PhaseCheck(env)
    check.run()
    check.assert_clean()
    high = imax << 16
    low = imin << 16
    at_high_rail = sum(1 for (_, e, _, integ), _ in check.results if e == ERR_RAIL_HIGH and integ == high)
    at_low_rail = sum(1 for (_, e, _, integ), _ in check.results if e == ERR_RAIL_LOW and integ == low)
    dut._log.info(f"{len(check.results)} updates, {at_high_rail} at +rail with I at IMAX, {at_low_rail} at -rail "
                  f"with I at IMIN, WARN {warn:#x}, {len(check.saturated)} updates in the output clamp")
    assert at_high_rail >= 40, f"only {at_high_rail} updates with the code at +255 and the integrator at IMAX"
    assert at_low_rail >= 40, f"only {at_low_rail} updates with the code at -256 and the integrator at IMIN"
    assert not watch.outside, f"pid_integ outside [IMIN, IMAX]: {watch.outside[:5]}"
    assert faults == 0 and env.fault_n == 1, f"FAULT {faults:#x}"
    assert warn >> MAP.lsb("WARN", "ERR_RAIL") & 1, f"WARN.ERR_RAIL not set: {warn:#x}"
    assert warn >> MAP.lsb("WARN", "RANGE") & 1, f"WARN.RANGE not set by the Vin rail: {warn:#x}"
    assert env.run_state == evr_model.RUN_REGULATE
    assert not any(shadow.values()), f"the shadow acted on a fault-free run at the rails: {shadow}"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_rotation_order_and_faulted_phase(dut):
    """Rotation at two active phases with the presented set compared with the
    model on every STATUS read. A phase OCP on an active phase puts an idle
    phase in its slot, and from then on no rotation brings the faulted phase
    back and it never switches."""
    rotate_updates = 24
    env, rules = await scripted(dut, managed(rotate=1, rotate_updates=rotate_updates), currents=[100] * 8)
    words = await poll_status(env, 16 * rotate_updates * 14)
    masks = [MAP.get("STATUS", "MASK", word) for word in words]
    victim = masks[-1].bit_length() - 1
    since = env.clock
    env.iph_codes[victim] = 450
    words += await poll_status(env, 16 * rotate_updates * 12)
    phase_faults = await env.read_ok(MAP.addr("PHASE_FAULT"))
    faults = await env.read_ok(MAP.addr("FAULT"))

    check = PhaseCheck(env)
    check.run()
    rotations = [(edge, mask) for edge, rule, mask, _ in check.phase_rules if rule == "rotate"]
    replaced = [(edge, mask) for edge, rule, mask, _ in check.phase_rules if rule == "replace"]
    dut._log.info(f"{len(check.status_reads)} STATUS reads, rotations {rotations}, replacements {replaced}")
    check.assert_clean()
    assert phase_faults == 1 << victim and faults == 0, f"PHASE_FAULT {phase_faults:#x}, FAULT {faults:#x}"
    assert len(replaced) == 1, f"replacements {replaced}"
    late = [(edge, mask) for edge, mask in rotations if edge > replaced[0][0] and mask >> victim & 1]
    assert not late, f"a rotation brought the faulted phase {victim} back: {late}"
    before = {mask for edge, mask in rotations if edge < since}
    seen = 0
    for mask in before:
        seen |= mask
    assert seen == 0xFF, f"rotation did not reach every phase before the fault: {sorted(before)}"
    after = [edge for edge, _ in rotations if edge > replaced[0][0]]
    assert len(after) >= 8, f"only {len(after)} rotations after the replacement"
    counts = {MAP.get("STATUS", "COUNT", word) for word in words[len(words) // 4:]}
    assert counts == {2}, f"count left 2 during rotation: {counts}"
    latch = min(edge for edge, _ in replaced)
    switched = high_since(env, victim, latch + 1)
    assert switched is None, f"pwm_o[{victim}] high at clock {switched} after its OCP"
    assert not rules.findings, "\n".join(rules.findings[:10])





class StageFlags:
    """Per clock, the overrides that reach the PWM and the enabled stages,
    kept as their changes for the record of a run."""

    NETS = ("bal_off_i", "bal_end_i", "tre_allon_i", "tre_alloff_i", "switch_i")

    def __init__(self, dut):
        self.readers = {name: fast_reader(getattr(dut.u_dpwm, name)) for name in self.NETS}
        self.changes = []
        self.last = None

    def __call__(self, env, clock):
        values = tuple(read() for read in self.readers.values()) + (env.pwm_en,)
        if values != self.last:
            self.changes.append((clock,) + values)
            self.last = values

    def summary(self, first, last):
        """Clocks in [first, last) with each flag nonzero, and with a stage
        not enabled."""
        counts = dict.fromkeys(self.NETS + ("stage_off",), 0)
        for index, entry in enumerate(self.changes):
            end = self.changes[index + 1][0] if index + 1 < len(self.changes) else last
            span = max(0, min(end, last) - max(entry[0], first))
            for name, value in zip(self.NETS, entry[1:]):
                counts[name] += span if value else 0
            counts["stage_off"] += span if entry[-1] != 0xFF else 0
        return counts


class Prediction(loop_tuning.ClosedLoop):
    """The independent closed loop of the tuning script (the same bit-exact
    compensator, an idealized PWM without balance trim, fixed phases), with
    the reference retargeted at the clocks where the design took a new VID."""

    def __init__(self, bank, plant, retargets):
        super().__init__(bank, plant, regulating=True)
        self.retargets = list(retargets)

    def update(self, clock):
        while self.retargets and self.retargets[0][0] <= clock:
            _, vid, slew = self.retargets.pop(0)
            self.target = vid << 16
            self.ss_slew = slew
        super().update(clock)


def back_in_band(trace, start, end, target, band):
    """Microseconds from start until the output stays within band of target
    up to end, or None if it is outside at end."""
    end = min(end, len(trace))
    last = None
    for clock in range(start, end):
        if abs(trace[clock] - target) > band:
            last = clock
    if last is None:
        return 0.0
    return microseconds(last + 1 - start) if last + 1 < end else None


@cocotb.test()
async def test_saturation_recovery_as_predicted(dut):
    """Overload and release against an output clamp at 1.35 times the nominal
    duty, then a DVID step down to 0.50 V and back up at the fastest slew. The
    command reaches UMAX and UMIN, every command and the integrator match the
    model, the integrator stays in its clamp in every clock, and after each
    of the four events the output returns to the 1% band.

    The output must also follow the independent closed loop of the same
    compensator within 5 mV in every clock. The margin covers that loop's
    idealized PWM without balance trim and one update of timing on the
    fastest ramp (42 mV/us for 48 ns). That loop has no cycle-by-cycle limits
    and never tri-states a stage, so an event is compared only while no
    limit flag has reached the PWM and every stage has stayed enabled since
    the start of the overload."""
    umax = 4500
    low_vid = 1000
    times = {"step": 150e-6, "release": 230e-6, "down": 300e-6, "up": 360e-6, "end": 420e-6}
    load = Waveform.steps(0.0, [(times["step"], 60.0, 1e9), (times["release"], 0.0, 1e9)])
    plant = BuckPlant(vout=0.0, load=load)
    env = Env(dut)
    env.attach_plant(plant)
    rules = PinRules()
    await env.start()
    await env.release_resets()
    since = env.pin_history["rst_n"][-1][0]
    uv = MAP.put("UV", "LIMIT", 600, MAP.reset("UV"))
    bank = MAP.bank_addr(BANK_ALL, "UMAX")
    await bring_up(env, quiet(env) + [
        (MAP.addr("SS_SLEW"), MAX_SLEW),
        (MAP.addr("DVID_SLEW"), MAX_SLEW),
        (MAP.addr("UV"), uv),
        (bank, umax),
    ])
    limits = evr_model.RegisterFile().applied.bank()
    watch = IntegratorWatch(limits.imin, limits.imax)
    flags = StageFlags(dut)
    env.hooks += [rules, watch, flags]
    await env.until(lambda: plant.time >= times["down"], clocks_for(times["down"]), "the DVID step")
    await commit(env, [(MAP.addr("VID"), low_vid)])
    await env.until(lambda: plant.time >= times["up"], clocks_for(100e-6), "the step back")
    await commit(env, [(MAP.addr("VID"), MAP.reset("VID"))])
    await env.until(lambda: plant.time >= times["end"], clocks_for(100e-6), "the end of the run")
    faults = await env.read_ok(MAP.addr("FAULT"))

    check = PhaseCheck(env, since_edge=since)
    check.run()
    check.assert_clean()
    offset = env.clock - plant.clock
    # a landing reaches the reference one update later
    landings = [edge - offset + FRAME for edge in check.landing_edges if (edge - offset) * plant.dt > times["step"]]
    assert len(landings) == 2, f"VID landings {check.landing_edges}"

    words = loop_tuning.reset_bank()
    words["UMAX"] = umax
    twin = BuckPlant(vout=MAP.reset("VID") * VOUT_LSB, load=load)
    prediction = Prediction(words, twin, [(landings[0], low_vid, MAX_SLEW), (landings[1], MAP.reset("VID"), MAX_SLEW)])
    predicted_trace = []
    prediction.run(len(env.vout_trace), lambda clock: predicted_trace.append(twin.vout))

    high = MAP.reset("VID") * VOUT_LSB
    low = low_vid * VOUT_LSB
    windows = {
        "step": (clocks_for(times["step"]), clocks_for(times["release"]), high),
        "release": (clocks_for(times["release"]), landings[0], high),
        "down": (landings[0], landings[1], low),
        "up": (landings[1], len(env.vout_trace), high),
    }
    figures = {}
    followed = True
    for name, (start, end, target) in windows.items():
        end = min(end, len(predicted_trace))
        difference = max(abs(a - b) for a, b in zip(env.vout_trace[start:end], predicted_trace[start:end]))
        flagged = flags.summary(start + offset, end + offset)
        followed = followed and not any(flagged[flag] for flag in ("bal_off_i", "bal_end_i", "stage_off"))
        figures[name] = {
            "back_in_band_us": back_in_band(env.vout_trace, start, end, target, 0.01 * target),
            "closed_loop_back_in_band_us": back_in_band(predicted_trace, start, end, target, 0.01 * target),
            "largest_difference_mv": round(difference * 1e3, 3),
            "compared": followed,
            "clocks_with_flags": flagged,
            "vout_every_2us_mv": [round(value * 1e3, 1) for value in env.vout_trace[start:end:clocks_for(2e-6)]],
            "closed_loop_every_2us_mv": [round(value * 1e3, 1) for value in predicted_trace[start:end:clocks_for(2e-6)]],
        }
    at_umax = sum(1 for _, side in check.saturated if side > 0)
    at_umin = sum(1 for _, side in check.saturated if side < 0)
    write_result(BENCH, "saturation_recovery", figures)
    brief = {name: {key: value for key, value in item.items() if "every" not in key} for name, item in figures.items()}
    dut._log.info(f"saturation recovery: {brief}; {at_umax} updates at UMAX, {at_umin} at UMIN")
    assert faults == 0 and env.fault_n == 1, f"FAULT {faults:#x}"
    assert at_umax and at_umin, "the commands did not reach both output limits"
    assert not watch.outside, f"pid_integ outside its clamp: {watch.outside[:5]}"
    assert figures["step"]["compared"], f"a limit acted in the overload: {figures['step']['clocks_with_flags']}"
    for name, item in figures.items():
        assert item["back_in_band_us"] is not None, f"{name}: the output never returned to the band"
        if item["compared"]:
            assert item["largest_difference_mv"] <= PREDICTION_MARGIN * 1e3, \
                f"{name}: the output parted from the closed loop by {item['largest_difference_mv']} mV"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_every_count_on_a_current_ramp(dut):
    """Total current ramped from 5 A to 300 A and back, shared by the enabled
    stages: the count steps through every value from 1 to 8 and back one at a
    time, each present lands on the update that takes the new bank through
    its recompute, and the presented set and every command follow the model."""
    low, high, updates = 40, 2400, 700

    def total(env):
        position = (env.clock - ramp_start) // 16
        if position < 0:
            return low
        if position < updates:
            return low + (high - low) * position // updates
        if position < 2 * updates:
            return high - (high - low) * (position - updates) // updates
        return low

    def share(env, phase):
        enabled = bin(env.pwm_en or 0).count("1") or 1
        return min(511, total(env) // enabled)

    ramp_start = 1 << 40
    env, rules = await scripted(dut, managed(dwell=8), currents=[5] * 8)
    env.iph_source = share
    for _ in range(200):
        if MAP.get("STATUS", "COUNT", await env.read_ok(STATUS)) == 1:
            break
        await env.clocks(16)
    ramp_start = env.clock
    words = await poll_status(env, 16 * (2 * updates + 80))

    check = PhaseCheck(env)
    check.run()
    check.assert_clean()
    counts = []
    for word in words:
        count = MAP.get("STATUS", "COUNT", word)
        if not counts or counts[-1] != count:
            counts.append(count)
    presents = [edge for edge, rule, _, _ in check.phase_rules if rule == "present" and edge > ramp_start]
    missing = [edge for edge in presents if edge not in check.recompute_edges]
    dut._log.info(f"counts {counts}, {len(presents)} presents, recompute at {len(check.recompute_edges)} updates")
    peak = counts.index(8) if 8 in counts else None
    assert peak is not None and counts[:peak + 1] == list(range(1, 9)), f"counts on the way up: {counts}"
    assert counts[peak:] == list(range(8, 0, -1)), f"counts on the way down: {counts}"
    assert not missing, f"presents without the recompute of their bank switch: {missing[:5]}"
    assert not rules.findings, "\n".join(rules.findings[:10])
