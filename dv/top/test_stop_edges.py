import cocotb

from evr_env import Env, bring_up, commit, fast_reader
from pins import PulseMonitor
from test_drop_share import net, walk_to_duty
from test_pwm_ends import INDUCTANCE_WORD, XCHK_WIDE, min_word, phase_cfg
from top_checks import MAP

FRAME = 16
PHASES = 8
ALL_PHASES = (1 << PHASES) - 1
FINE_BITS = 5
FINE_MASK = (1 << FINE_BITS) - 1
MIN_ON = 10
RESET_MIN_OFF = 10
DUTY = 7000
CURRENT = 40
OV_CODE = 2000
OCP_CODE = 450
PHASE = 3
WAIT_PERIOD = 128
FIRED_PERIOD = 416
EVENT_ERROR = 30
EVENT_UPDATES = 4
APPLY_CLOCKS = 400
BLANK_UPDATES = 8
SETTLE_FRAMES = 300
AFTER = 40

COMMIT = MAP.addr("COMMIT")
PWM_MIN = MAP.addr("PWM_MIN")
PHASE_CFG = MAP.addr("PHASE_CFG")

OCP_PHASE_WORD = MAP.put("OCP_PHASE", "CBC", 511, MAP.put("OCP_PHASE", "COUNT", 1, MAP.reset("OCP_PHASE")))
SETUP = [
    XCHK_WIDE,
    (PWM_MIN, min_word(MIN_ON, RESET_MIN_OFF)),
    (MAP.addr("OV"), MAP.put("OV", "COUNT", 1, MAP.reset("OV"))),
    (MAP.addr("OCP_PHASE"), OCP_PHASE_WORD),
    (MAP.addr("PH_TIMING"), MAP.put("PH_TIMING", "DWELL", 0xFFFF, MAP.reset("PH_TIMING"))),
    (PHASE_CFG, phase_cfg(balance=0)),
]
TRANSIENT = [
    (MAP.addr("TRE_CFG"), MAP.put("TRE_CFG", "BLANK", BLANK_UPDATES, MAP.put("TRE_CFG", "EN", 1, MAP.reset("TRE_CFG")))),
    (MAP.addr("TRE_TIME"), MAP.put("TRE_TIME", "APPLY", APPLY_CLOCKS, MAP.reset("TRE_TIME"))),
]


class Pins:
    """pwm_o, pwm_en_o, fine_o, fault_n_o, prot_phase_fault_evt and tre_allon
    of every clock, and the pulses they make."""

    def __init__(self, env):
        dut = env.dut
        self.read_fine = fast_reader(dut.fine_o)
        self.read_event = fast_reader(dut.prot_phase_fault_evt)
        self.read_allon = fast_reader(dut.tre_allon) if env.has_tre else (lambda: 0)
        self.monitor = PulseMonitor(env.phases)
        self.pwm = {}
        self.enable = {}
        self.fine = {}
        self.fault_n = {}
        self.event = {}
        self.allon = {}

    def __call__(self, env, clock):
        pwm = env.pwm or 0
        enable = env.pwm_en or 0
        fine = self.read_fine() or 0
        self.pwm[clock] = pwm
        self.enable[clock] = enable
        self.fine[clock] = fine
        self.fault_n[clock] = env.fault_n
        self.event[clock] = self.read_event() or 0
        self.allon[clock] = self.read_allon() or 0
        self.monitor.sample(clock, pwm, enable, fine)

    def high(self, phase, clock):
        return self.pwm[clock] >> phase & 1

    def enabled(self, phase, clock):
        return self.enable[clock] >> phase & 1

    def fine_of(self, phase, clock):
        return self.fine[clock] >> (FINE_BITS * phase) & FINE_MASK

    def row(self, phase, first, last):
        """pwm_o, pwm_en_o and fine_o of one phase per clock, for a report."""
        return [(clock, self.high(phase, clock), self.enabled(phase, clock), self.fine_of(phase, clock))
                for clock in range(first, last + 1)]


def steady(pins, phase, period, count=4):
    """The last pulse of a phase whose last count pulses have one length, one
    kind of falling edge and rises one period apart: (rise, length, stretched)."""
    pulses = pins.monitor.pulses[phase][-count:]
    assert len(pulses) == count, f"phase {phase}: only {len(pulses)} pulses"
    lengths = {pulse.fall - pulse.rise for pulse in pulses}
    stretched = {bool(pulse.fine) for pulse in pulses}
    spacing = {after.rise - before.rise for before, after in zip(pulses, pulses[1:])}
    assert len(lengths) == 1 and len(stretched) == 1 and spacing == {period}, \
        f"phase {phase} not in a steady state: {pulses}"
    return pulses[-1].rise, lengths.pop(), stretched.pop()


def next_pulse(pins, phase, period, after):
    """(rise, fall, stretched) of the first steady pulse of a phase that falls
    after the given clock; fall is the first low clock."""
    rise, length, stretched = steady(pins, phase, period)
    while rise + length <= after:
        rise += period
    return rise, rise + length, stretched


def edge_grid(env):
    """The latest edge 0, after checking that updates come every frame."""
    last = env.updates[-6:]
    assert len(last) == 6 and all(after - before == FRAME for before, after in zip(last, last[1:])), \
        f"edges 0 not one frame apart: {last}"
    return last[-1]


def at_or_after(clock, residue):
    return clock + (residue - clock) % FRAME


def kill_residue(env):
    """An OVP sample is registered at the edge that captures its strobe and
    latches at the next one."""
    start = env.vout.starts[-1][0] - 1
    return (start + env.vout.latency + 2) % FRAME


def ocp_residue(env, phase):
    starts = [entry[0] - 1 for entry in env.iph.starts if entry[1] == phase][-4:]
    assert len(starts) == 4 and all(after - before == FRAME for before, after in zip(starts, starts[1:])), \
        f"current starts of phase {phase} not one frame apart: {starts}"
    return (starts[-1] + env.iph.latency + 2) % FRAME


def installed_residue(env):
    return edge_grid(env) % FRAME


RESIDUES = {
    "kill": kill_residue,
    "phase_fault": lambda env: ocp_residue(env, PHASE),
    "installed": installed_residue,
}


async def commit_at(env, landing):
    """Requests a commit in the middle of the frame before the edge 0 at which
    it must land and checks from COMMIT.PENDING that it landed there."""
    request = await env.apb.write(COMMIT, 1, access_clock=landing - FRAME // 2 - 1)
    assert request.pslverr == 0, f"{request} answered with pslverr"
    reads = []
    for _ in range(40):
        transfer = await env.apb.read(COMMIT)
        reads.append((transfer.edge, transfer.prdata))
        if transfer.prdata == 0:
            break
    pending = [edge for edge, value in reads if value]
    first_clear = reads[-1][0]
    assert reads[-1][1] == 0, f"commit still pending: {reads}"
    last_pending = max(pending, default=request.edge)
    # a read at an edge sees the state before that edge
    landings = [edge for edge in env.updates if last_pending <= edge < first_clear]
    assert landings == [landing], \
        f"commit requested at edge {request.edge} landed at {landings}, expected edge {landing} ({reads})"


def arm_kill(env, target):
    start = target - env.vout.latency - 2
    normal = env.vout_source
    env.vout_source = lambda env: OV_CODE if env.clock == start else normal(env)


def arm_phase_fault(env, target):
    start = target - env.iph.latency - 2
    env.iph_source = lambda env, phase: OCP_CODE if phase == PHASE and env.clock == start else CURRENT


def latch_findings(env, pins, stop, target):
    """Proof that the stop latched at the target edge."""
    findings = []
    if stop == "kill":
        captured = [edge for edge, code, _, _ in env.vout.valids if code == OV_CODE]
        if captured != [target - 1]:
            findings.append(f"OVP sample registered at edges {captured}, expected {target - 1}")
        if (pins.fault_n[target - 1], pins.fault_n[target]) != (1, 0):
            findings.append(f"fault_n_o {pins.fault_n[target - 1]} then {pins.fault_n[target]} around edge "
                            f"{target}, expected the OVP latch at that edge")
    elif stop == "phase_fault":
        captured = [edge for edge, code, tag, _ in env.iph.valids if code == OCP_CODE and tag == PHASE]
        if captured != [target - 1]:
            findings.append(f"phase OCP sample registered at edges {captured}, expected {target - 1}")
        event = [clock for clock in range(target - FRAME, target + FRAME) if pins.event[clock] >> PHASE & 1]
        if event != [target]:
            findings.append(f"prot_phase_fault_evt of phase {PHASE} high in clocks {event}, expected {target}")
        low = [clock for clock in range(target - FRAME, target + 2 * FRAME) if not pins.fault_n[clock]]
        if low:
            findings.append(f"fault_n_o low from clock {low[0]} on a phase OCP with MANAGE set")
    return findings


def stop_findings(pins, stop, phase, fall, target, witness):
    """pwm_o low at the stop edge and after it, pwm_en_o held at that edge and
    then as the override list gives, fine_o unchanged at that edge."""
    findings = []
    raised = [clock for clock in range(fall, target + AFTER) if pins.high(phase, clock)]
    if raised:
        findings.append(f"phase {phase}: pwm_o high in clocks {raised[:8]}, expected low from {fall}")
    if not (pins.enabled(phase, target - 1) and pins.enabled(phase, target)):
        findings.append(f"phase {phase}: pwm_en_o {pins.enabled(phase, target - 1)} before and "
                        f"{pins.enabled(phase, target)} after the stop edge {target}, expected held high")
    if pins.fine_of(phase, target) != pins.fine_of(phase, target - 1):
        findings.append(f"phase {phase}: fine_o {pins.fine_of(phase, target - 1)} changed to "
                        f"{pins.fine_of(phase, target)} at the stop edge {target}")
    after = range(target + 1, target + 9)
    if stop == "kill":
        # the OVP discharge holds the low side of every phase of the active mask
        wrong = [(clock, pins.pwm[clock], pins.enable[clock]) for clock in after
                 if pins.pwm[clock] or pins.enable[clock] != ALL_PHASES]
        if wrong:
            findings.append(f"after the OVP kill at edge {target}: (clock, pwm_o, pwm_en_o) {wrong[:4]}, expected "
                            f"pwm_o 0 and the low side of every phase on")
    else:
        enabled = [clock for clock in after if pins.enabled(phase, clock)]
        if enabled:
            findings.append(f"phase {phase}: pwm_en_o high in clocks {enabled} after the stop edge {target}, "
                            f"expected tri-state from {target + 1}")
    if witness is not None:
        kind, other = witness
        if kind == "high":
            seen = (pins.high(other, target), pins.high(other, target + 1))
            if seen != (1, 0):
                findings.append(f"phase {other} (INSTALLED cleared too): pwm_o {seen} in clocks {target} and "
                                f"{target + 1}, expected its fired pulse to end with last high clock {target}")
        else:
            seen = (pins.enabled(other, target), pins.enabled(other, target + 1))
            if seen != (1, 0):
                findings.append(f"phase {other} (INSTALLED cleared too): pwm_en_o {seen} in clocks {target} and "
                                f"{target + 1}, expected tri-state from {target + 1}")
    return findings


async def start_env(dut, writes, latencies=None):
    env = Env(dut, latencies=latencies)
    env.vout_source = lambda env: env.dac_code
    env.iph_codes = [CURRENT] * PHASES
    pins = Pins(env)
    env.hooks.append(pins)
    await env.start()
    await env.release_resets()
    await bring_up(env, SETUP + list(writes))
    await walk_to_duty(env, DUTY)
    return env, pins


async def manage_for(env, stop, period):
    """A phase OCP with MANAGE set removes the phase without a rail fault."""
    if stop == "phase_fault":
        await commit(env, [(PHASE_CFG, phase_cfg(manage=1, balance=0))])
    await env.clocks(5 * period)
    status = await env.read_ok(MAP.addr("STATUS"))
    assert MAP.get("STATUS", "MASK", status) == ALL_PHASES, f"STATUS {status:#x}"


# waiting rise

async def waiting_rise(env, pins, stop, residue, witness=None):
    """Raises MIN_OFF by a commit that reaches the channels after a pulse of
    the phase has ended and before its next period start, so the rise of that
    period waits for the new MIN_OFF. MIN_OFF is chosen so that the waiting
    rise comes at an edge at which the stop can latch."""
    period = WAIT_PERIOD
    rise, fall, stretched = next_pulse(pins, PHASE, period, env.clock + 3 * FRAME)
    delta = int(stretched)
    natural = rise + period
    lowest = natural - fall - delta + 1
    min_off = lowest + (residue - (fall + lowest + delta)) % FRAME
    target = fall + min_off + delta
    room = natural - 1 + period - min_off - target + 1
    assert room >= MIN_ON + 2 and MIN_ON + min_off <= period, f"no room for a waiting rise: {room}, {min_off}"
    applied = at_or_after(fall, edge_grid(env) % FRAME)
    assert applied <= natural - 2, f"MIN_OFF applied at {applied} misses the period start {natural - 1}"
    geometry = {"rise": rise, "fall": fall, "natural_rise": natural, "min_off": min_off, "stretched": stretched,
                "waiting_rise": target, "min_off_applied": applied}

    await env.write_ok(PWM_MIN, min_word(MIN_ON, min_off))
    await commit_at(env, applied - FRAME)
    if stop == "kill":
        arm_kill(env, target)
    elif stop == "phase_fault":
        arm_phase_fault(env, target)
    elif stop == "installed":
        await env.write_ok(PHASE_CFG, phase_cfg(ALL_PHASES & ~(1 << PHASE) & ~(1 << witness[1]), balance=0))
        await commit_at(env, target - FRAME)
    await env.until_clock(target + AFTER)
    return geometry


def waiting_control_findings(pins, geometry):
    fall, natural, target = geometry["fall"], geometry["natural_rise"], geometry["waiting_rise"]
    findings = []
    if pins.high(PHASE, natural):
        findings.append(f"phase {PHASE} rose at its period start {natural} without waiting")
    raised = [clock for clock in range(fall, target) if pins.high(PHASE, clock)]
    if raised or not pins.high(PHASE, target):
        findings.append(f"phase {PHASE}: waiting rise expected at edge {target}, pins "
                        f"{pins.row(PHASE, natural - 1, target + 1)}")
    return findings


def low_witness(pins, target):
    """A phase, other than the stopped one, low with its stage enabled around
    the target edge of the control run."""
    for other in range(PHASES):
        if other != PHASE and all(not pins.high(other, clock) and pins.enabled(other, clock)
                                  for clock in range(target - 2, target + 4)):
            return other
    return None


async def waiting_rise_case(dut, stop):
    env, pins = await start_env(dut, [(MAP.addr("PWM_PERIOD"), INDUCTANCE_WORD | WAIT_PERIOD)])
    await manage_for(env, stop, WAIT_PERIOD)
    residue = RESIDUES[stop](env)

    control = await waiting_rise(env, pins, None, residue)
    findings = waiting_control_findings(pins, control)
    witness = None
    if stop == "installed":
        other = low_witness(pins, control["waiting_rise"])
        assert other is not None, f"no low phase near the waiting rise at {control['waiting_rise']}"
        witness = ("low", other)

    await commit(env, [(PWM_MIN, min_word(MIN_ON, RESET_MIN_OFF))])
    await env.clocks(6 * WAIT_PERIOD)
    stopped = await waiting_rise(env, pins, stop, residue, witness)
    shape = ("min_off", "stretched")
    moved = stopped["fall"] - control["fall"]
    assert [stopped[key] for key in shape] == [control[key] for key in shape] and moved % WAIT_PERIOD == 0 and \
        all(stopped[key] - control[key] == moved for key in ("natural_rise", "waiting_rise", "min_off_applied")), \
        f"the stopped run does not repeat the control run: {control}, {stopped}"
    target = stopped["waiting_rise"]
    findings += latch_findings(env, pins, stop, target)
    findings += stop_findings(pins, stop, PHASE, stopped["fall"], target, witness)
    dut._log.info(f"{stop} at a waiting rise: control {control}, stopped {stopped}, witness {witness}, "
                  f"pins {pins.row(PHASE, target - 2, target + 2)}")
    assert not findings, "\n".join(findings)


@cocotb.test()
async def test_waiting_rise_kill(dut):
    """PWM_PERIOD 128 and eight fixed phases with pulses of about 55 clocks.
    A commit raises MIN_OFF after a pulse of phase 3 has ended, so its next
    rise waits for MIN_OFF past its period start. A control run shows the
    waiting rise at the edge that the spec gives. The same run is repeated
    with an OVP sample that latches the kill at that edge: pwm_o stays low,
    pwm_en_o stays high for the clock after the edge, fine_o does not change,
    and from the next edge every phase of the mask holds its low side on."""
    await waiting_rise_case(dut, "kill")


@cocotb.test()
async def test_waiting_rise_phase_fault(dut):
    """The waiting rise of phase 3 with MANAGE set, and a phase OCP sample of
    phase 3 that latches its PHASE_FAULT bit at the waiting-rise edge: pwm_o
    stays low, pwm_en_o stays high for the clock after the edge and is low
    from the next one, fine_o does not change, and no rail fault latches."""
    await waiting_rise_case(dut, "phase_fault")


@cocotb.test()
async def test_waiting_rise_installed(dut):
    """The waiting rise of phase 3, and a commit that clears the INSTALLED
    bits of phase 3 and of a phase that is low at that edge, applied at the
    waiting-rise edge (an edge 0). Phase 3 stays low with pwm_en_o high for
    the clock after the edge, and both phases are tri-stated from the next
    edge."""
    await waiting_rise_case(dut, "installed")


# fired rise under all-on

def fired_plan(env, pins, residue):
    """Phase 3 falls shortly before the update S of the load step and is fired
    once it has been low for MIN_OFF clocks (one more after a stretched
    falling edge). MIN_OFF is chosen so that the fired rise comes at an edge
    at which the stop can latch, at least ten clocks after edge 0 of S."""
    period = FIRED_PERIOD
    rise, fall, stretched = next_pulse(pins, PHASE, period, env.clock + 6 * FRAME)
    delta = int(stretched)
    # the last high clock is decided before the clock in which tre_allon is first high
    update = at_or_after(fall - 1, edge_grid(env) % FRAME)
    target = at_or_after(update + 10, residue)
    return {"rise": rise, "fall": fall, "stretched": stretched, "update": update, "fired_rise": target,
            "min_off": target - fall - delta}


def high_witness(pins, update):
    """A phase, other than the stopped one, whose pulse is high from before
    edge 0 of S to past edge 2, so all-on keeps it high."""
    for other in range(PHASES):
        if other == PHASE:
            continue
        rise, fall, _ = next_pulse(pins, other, FIRED_PERIOD, update)
        if rise <= update - 1 and fall >= update + 5:
            return other
    return None


async def fired_rise(env, pins, stop, residue_of, min_off):
    for _ in range(3):
        plan = fired_plan(env, pins, residue_of(env))
        if plan["min_off"] == min_off:
            break
        min_off = plan["min_off"]
        assert 1 <= min_off and MIN_ON + min_off <= FIRED_PERIOD, f"MIN_OFF {min_off} out of range: {plan}"
        await commit(env, [(PWM_MIN, min_word(MIN_ON, min_off))])
        await env.clocks(5 * FIRED_PERIOD)
    else:
        raise AssertionError(f"the plan does not settle: {plan}")
    update, target = plan["update"], plan["fired_rise"]
    witness = None

    # the error of update S and the next ones, above the apply level and the exit level
    error_start = update - env.err.latency - 1
    starts = {error_start + FRAME * n for n in range(EVENT_UPDATES)}
    env.err_default = lambda env: EVENT_ERROR if env.clock in starts else 0
    if stop == "kill":
        arm_kill(env, target)
    elif stop == "phase_fault":
        arm_phase_fault(env, target)
    elif stop == "installed":
        other = high_witness(pins, update)
        assert other is not None, f"no phase high across edge 0 of update S: {plan}"
        witness = ("high", other)
        await env.write_ok(PHASE_CFG, phase_cfg(ALL_PHASES & ~(1 << PHASE) & ~(1 << other), balance=0))
        await commit_at(env, target - FRAME)
    await env.until_clock(target + AFTER)
    plan["witness"] = witness

    fed = [due for _, code, due in env.errors_fed if code == EVENT_ERROR and due is not None and due >= update - FRAME]
    assert fed[:1] == [update], f"load-step sample at edges 0 {fed}, expected {update}"
    allon = [pins.allon[clock] for clock in range(update, target + 1)]
    assert allon[0] == 0 and all(allon[1:]), f"tre_allon from edge {update}: {allon}"
    return plan, min_off


def fired_control_findings(pins, plan):
    fall, update, target = plan["fall"], plan["update"], plan["fired_rise"]
    findings = []
    raised = [clock for clock in range(fall, target) if pins.high(PHASE, clock)]
    if raised or not pins.high(PHASE, target):
        findings.append(f"phase {PHASE}: fired rise expected at edge {target}, pins "
                        f"{pins.row(PHASE, target - 2, target + 1)}")
    # every other phase that has been low long enough rises at edge 2 of S
    plan["fired_at_edge_2"] = []
    for other in range(PHASES):
        pulses = [pulse for pulse in pins.monitor.pulses[other] if pulse.fall <= update + 1]
        if other == PHASE or not pulses or any(pins.high(other, clock) for clock in range(pulses[-1].fall, update + 2)):
            continue
        if update + 2 - pulses[-1].fall >= plan["min_off"] + int(bool(pulses[-1].fine)):
            plan["fired_at_edge_2"].append(other)
            if not pins.high(other, update + 2) or pins.high(other, update + 1):
                findings.append(f"phase {other}: low since {pulses[-1].fall}, fired rise expected at edge "
                                f"{update + 2}, pins {pins.row(other, update, update + 3)}")
    if not plan["fired_at_edge_2"]:
        findings.append(f"no phase low long enough to rise at edge 2 of update S ({update})")
    return findings


async def fired_rise_case(dut, stop):
    env, pins = await start_env(dut, TRANSIENT)
    await manage_for(env, stop, FIRED_PERIOD)
    residue_of = RESIDUES[stop]

    control, min_off = await fired_rise(env, pins, None, residue_of, RESET_MIN_OFF)
    findings = fired_control_findings(pins, control)
    await env.clocks(SETTLE_FRAMES * FRAME)
    stopped, _ = await fired_rise(env, pins, stop, residue_of, min_off)
    target = stopped["fired_rise"]
    findings += latch_findings(env, pins, stop, target)
    findings += stop_findings(pins, stop, PHASE, stopped["fall"], target, stopped["witness"])
    if not all(pins.allon[clock] for clock in range(stopped["update"] + 1, target + 1)):
        findings.append(f"all-on ended before the stop edge {target}")
    dut._log.info(f"{stop} at a fired rise: control {control}, stopped {stopped}, "
                  f"pins {pins.row(PHASE, target - 2, target + 2)}")
    assert not findings, "\n".join(findings)


@cocotb.test()
async def test_fired_rise_kill(dut):
    """A load step (an error of 30 codes on four updates) fires all-on at edge
    1 of update S while phase 3 has just ended its pulse, so it rises MIN_OFF
    clocks after its falling edge. A control run shows that rise, and the rise
    at edge 2 of S of every phase that has been low long enough. The same step
    is repeated with an OVP sample that latches the kill at the fired-rise
    edge: pwm_o stays low, pwm_en_o stays high for the clock after the edge,
    fine_o does not change, and from the next edge every phase of the mask
    holds its low side on."""
    await fired_rise_case(dut, "kill")


@cocotb.test()
async def test_fired_rise_phase_fault(dut):
    """The fired rise of phase 3 with MANAGE set, and a phase OCP sample of
    phase 3 that latches its PHASE_FAULT bit at the fired-rise edge: pwm_o
    stays low, pwm_en_o stays high for the clock after the edge and is low
    from the next one, and fine_o does not change."""
    await fired_rise_case(dut, "phase_fault")


@cocotb.test()
async def test_fired_rise_installed(dut):
    """The fired rise of phase 3 at edge 0 of update S + 1, and a commit that
    lands at edge 0 of S, before the override starts, and clears the
    INSTALLED bits of phase 3 and of a phase whose fired pulse is high across
    that edge. Phase 3 stays low with pwm_en_o high for the clock after the
    edge, and the fired pulse of the other phase ends with that clock."""
    await fired_rise_case(dut, "installed")


# fired rise of a shed phase, whose stage is tri-stated before it

SHED_DWELL = 4


async def shed_to_one(env, mask_of):
    await env.until(lambda: bin(mask_of() or 0).count("1") == 1, 4000 * FRAME, "a shed to one phase")
    await env.clocks(4 * FIRED_PERIOD)
    mask = mask_of()
    assert bin(mask).count("1") == 1, f"phmgr_mask {mask:#04x} moved after the shed"
    return mask


async def shed_event(env, pins, mask_of, stop):
    mask = await shed_to_one(env, mask_of)
    update = edge_grid(env) + 8 * FRAME
    target = update + 2
    shed = [phase for phase in range(PHASES) if not mask >> phase & 1]
    error_start = update - env.err.latency - 1
    starts = {error_start + FRAME * n for n in range(EVENT_UPDATES)}
    env.err_default = lambda env: EVENT_ERROR if env.clock in starts else 0
    if stop == "kill":
        assert at_or_after(update + 1, kill_residue(env)) == target, \
            f"the OVP latch edges do not meet edge 2 of update S ({update})"
        arm_kill(env, target)
    await env.until_clock(target + AFTER)
    allon = [pins.allon[clock] for clock in range(update, target + 1)]
    assert allon[0] == 0 and all(allon[1:]), f"tre_allon from edge {update}: {allon}"
    # low and tri-stated for six frames, far more than MIN_OFF
    idle = [phase for phase in shed if not any(pins.high(phase, clock) or pins.enabled(phase, clock)
                                               for clock in range(update - 6 * FRAME, update + 2))]
    assert idle, f"no shed phase idle before update S ({update}), mask {mask:#04x}"
    return {"update": update, "fired_rise": target, "mask": mask, "idle": idle}


@cocotb.test()
async def test_fired_rise_shed_kill(dut):
    """MANAGE set with a dwell of four updates sheds the rail to one phase,
    and the Vout converter answers in five clocks, so an OVP sample latches
    at edge 2 of an update. A load step then fires all-on at edge 1 of update
    S, and every shed phase, low and tri-stated for a long time, rises with
    its stage enabled at edge 2 (the control run). The same step is repeated
    with an OVP sample that latches the kill at edge 2 of S: no shed phase
    rises or has its stage enabled at that edge or after it, fine_o does not
    change, and from the next edge only the phase of the active mask holds
    its low side on."""
    env, pins = await start_env(dut, TRANSIENT + [
        (MAP.addr("PH_TIMING"), MAP.put("PH_TIMING", "DWELL", SHED_DWELL, MAP.reset("PH_TIMING"))),
        (PHASE_CFG, phase_cfg(manage=1, balance=0)),
    ], latencies={"VOUT": 5})
    mask_of = net(dut, "phmgr_mask", "phmgr_mask_o")

    findings = []
    control = await shed_event(env, pins, mask_of, None)
    update = control["update"]
    for phase in control["idle"]:
        seen = [(pins.high(phase, clock), pins.enabled(phase, clock)) for clock in (update + 1, update + 2)]
        if seen != [(0, 0), (1, 1)]:
            findings.append(f"control: shed phase {phase} (pwm_o, pwm_en_o) {seen} in clocks {update + 1} and "
                            f"{update + 2}, expected a fired rise with its stage enabled at edge {update + 2}")
    await env.clocks(SETTLE_FRAMES * FRAME)

    stopped = await shed_event(env, pins, mask_of, "kill")
    target = stopped["fired_rise"]
    findings += latch_findings(env, pins, "kill", target)
    for phase in stopped["idle"]:
        raised = [clock for clock in range(stopped["update"], target + AFTER) if pins.high(phase, clock)]
        # until the all-in set of the override is presented at edge 0 of S + 2
        enabled = [clock for clock in range(stopped["update"], target + 9) if pins.enabled(phase, clock)]
        if raised or enabled:
            findings.append(f"shed phase {phase}: pwm_o high in clocks {raised[:8]} and pwm_en_o high in clocks "
                            f"{enabled[:8]} around the OVP kill at edge {target}, pins "
                            f"{pins.row(phase, target - 1, target + 2)}")
        if pins.fine_of(phase, target) != pins.fine_of(phase, target - 1):
            findings.append(f"shed phase {phase}: fine_o {pins.fine_of(phase, target - 1)} changed to "
                            f"{pins.fine_of(phase, target)} at the stop edge {target}")
    wrong = [(clock, pins.pwm[clock], pins.enable[clock]) for clock in range(target + 1, target + 9)
             if pins.pwm[clock] or pins.enable[clock] != stopped["mask"]]
    if wrong:
        findings.append(f"after the OVP kill at edge {target}: (clock, pwm_o, pwm_en_o) {wrong[:4]}, expected pwm_o 0 "
                        f"and the low side on for the active mask {stopped['mask']:#04x} only")
    dut._log.info(f"kill at the fired rise of shed phases: control {control}, stopped {stopped}")
    assert not findings, "\n".join(findings)
