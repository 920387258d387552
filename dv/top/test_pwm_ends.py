import random

import cocotb

from evr_env import MAX_SLEW, Env, bring_up, commit, fast_reader
from evr_model import RUN_OFF, RUN_SOFT_START
from pins import PulseMonitor
from plant_rig import write_result
from test_drop_share import net, walk_to_duty
from top_checks import MAP

BENCH = "pwm_ends"
FRAME = 16
PHASES = 8
FINE_BITS = 5
FINE_MASK = (1 << FINE_BITS) - 1
PERIOD_FIELD = 0x1FF
INDUCTANCE_WORD = MAP.reset("PWM_PERIOD") & ~PERIOD_FIELD
XCHK_WIDE = (MAP.addr("ADC_CFG"), MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG")))


class PinTrace:
    """pwm_o, pwm_en_o and fine_o of every clock, and the pulses they make."""

    def __init__(self, env):
        self.fine_reader = fast_reader(env.dut.fine_o)
        self.monitor = PulseMonitor(env.phases)
        self.pwm_of = {}
        self.fine_of = {}

    def __call__(self, env, clock):
        fine = self.fine_reader() or 0
        self.pwm_of[clock] = env.pwm or 0
        self.fine_of[clock] = fine
        self.monitor.sample(clock, env.pwm or 0, env.pwm_en or 0, fine)

    def high(self, phase, clock):
        return self.pwm_of.get(clock, 0) >> phase & 1

    def fine(self, phase, clock):
        return self.fine_of.get(clock, 0) >> (FINE_BITS * phase) & FINE_MASK

    def pulse_at(self, phase, clock):
        """The pulse of a phase that is high in the clock, as (rise, fall)."""
        for pulse in self.monitor.pulses[phase]:
            if pulse.rise <= clock < pulse.fall:
                return pulse.rise, pulse.fall
        rise = self.monitor.rise_clock[phase]
        return (rise, None) if rise is not None and rise <= clock else None

    def pulse_before(self, phase, clock):
        done = [pulse for pulse in self.monitor.pulses[phase] if pulse.fall <= clock]
        return done[-1] if done else None


def phase_cfg(installed=0xFF, manage=0, balance=1):
    word = MAP.put("PHASE_CFG", "INSTALLED", installed, MAP.reset("PHASE_CFG"))
    word = MAP.put("PHASE_CFG", "MANAGE", manage, word)
    word = MAP.put("PHASE_CFG", "ROTATE", 0, word)
    return MAP.put("PHASE_CFG", "BALANCE", balance, word)


def min_word(on, off):
    return MAP.put("PWM_MIN", "MIN_OFF", off, MAP.put("PWM_MIN", "MIN_ON", on, 0))


async def scripted_env(dut, writes, currents=40):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    env.iph_codes = [currents] * PHASES
    trace = PinTrace(env)
    env.hooks.append(trace)
    await env.start()
    await env.release_resets()
    await bring_up(env, [XCHK_WIDE] + list(writes))
    return env, trace


# killed pulses

KILL_DUTY = 7000
OV_CODE = 2000
OCP_CODE = 450


async def rise_after_fine_pulse(env, trace, phases):
    """Waits for a rise of one of the phases whose pulse before ended with a
    nonzero fine code, and returns (phase, rise clock, that pulse)."""
    for _ in range(4 * 416):
        await env.clocks(1)
        for phase in phases:
            if trace.high(phase, env.clock) and not trace.high(phase, env.clock - 1):
                before = trace.pulse_before(phase, env.clock)
                if before is not None and before.fine:
                    return phase, env.clock, before
    raise AssertionError(f"no rise after a pulse with a fine code on phases {phases}")


def killed_pulse_finding(trace, phase, rise, before, last=None):
    """Checks a pulse ended by an override: it is shorter than the one before,
    and fine_o of the phase is 0 in its last high clock and the clock after."""
    pulse = trace.pulse_at(phase, rise)
    if pulse is None or pulse[1] is None:
        return f"phase {phase}: no complete pulse from clock {rise}"
    end = pulse[1] - 1
    seen = {"phase": phase, "rise": rise, "last_high": end, "clocks": end - rise + 1,
            "clocks_before": before.fall - before.rise, "fine_before": before.fine,
            "fine_last": trace.fine(phase, end), "fine_after": trace.fine(phase, end + 1)}
    if last is not None and end != last:
        return f"phase {phase}: last high clock {end}, expected {last} ({seen})"
    if seen["clocks"] >= seen["clocks_before"] - 1:
        return f"phase {phase}: the override did not shorten the pulse ({seen})"
    if seen["fine_last"] or seen["fine_after"]:
        return (f"phase {phase}: fine_o {seen['fine_last']} in the last high clock {end} and {seen['fine_after']} "
                f"after it, expected 0 for a pulse ended by an override ({seen})")
    return seen


@cocotb.test()
async def test_killed_pulse_fine_code(dut):
    """A pulse of a phase is ended in turn by an INSTALLED bit that clears, a
    phase OCP (MANAGE set, no rail fault) and an OVP kill, each in a pulse
    after one that ended at its duty count with a nonzero fine code. fine_o
    of the phase is 0 in the last high clock of the shortened pulse and in
    the clock after it. For the phase OCP and the OVP the latch is at the
    edge after the one that registers the sample, and the last high clock
    is the clock after the latch edge."""
    ocp_phase = MAP.put("OCP_PHASE", "COUNT", 1, MAP.reset("OCP_PHASE"))
    ocp_phase = MAP.put("OCP_PHASE", "CBC", 511, ocp_phase)
    env, trace = await scripted_env(dut, [
        (MAP.addr("OV"), MAP.put("OV", "COUNT", 1, MAP.reset("OV"))),
        (MAP.addr("OCP_PHASE"), ocp_phase),
        (MAP.addr("PH_TIMING"), MAP.put("PH_TIMING", "DWELL", 0xFFFF, MAP.reset("PH_TIMING"))),
    ])
    await walk_to_duty(env, KILL_DUTY)
    results = {}
    findings = []

    # an INSTALLED bit that clears
    installed = list(range(PHASES))
    phase, rise, before = await rise_after_fine_pulse(env, trace, installed)
    await env.write_ok(MAP.addr("PHASE_CFG"), phase_cfg(0xFF & ~(1 << phase)))
    await env.write_ok(MAP.addr("COMMIT"), 1)
    await env.clocks(3 * FRAME + 60)
    result = killed_pulse_finding(trace, phase, rise, before)
    results["installed"] = result
    if isinstance(result, str):
        findings.append(f"INSTALLED: {result}")
    installed.remove(phase)

    # a phase OCP with MANAGE set
    await commit(env, [(MAP.addr("PHASE_CFG"), phase_cfg(0xFF & ~(1 << phase), manage=1))])
    await env.clocks(4 * FRAME)
    phase, rise, before = await rise_after_fine_pulse(env, trace, installed)
    tripped = phase
    env.iph_source = lambda env, k: OCP_CODE if k == tripped else 40
    await env.clocks(3 * FRAME)
    env.iph_source = None
    sample = next(edge for edge, code, tag, _ in env.iph.valids if tag == tripped and code == OCP_CODE)
    await env.clocks(60)
    result = killed_pulse_finding(trace, phase, rise, before, last=sample + 1)
    results["phase_ocp"] = result
    if isinstance(result, str):
        findings.append(f"phase OCP: {result}")
    phase_fault = await env.read_ok(MAP.addr("PHASE_FAULT"))
    fault = await env.read_ok(MAP.addr("FAULT"))
    assert phase_fault == 1 << tripped and fault == 0, f"PHASE_FAULT {phase_fault:#x}, FAULT {fault:#x}"
    installed.remove(phase)

    # the OVP kill
    phase, rise, before = await rise_after_fine_pulse(env, trace, installed)
    env.vout_script.append(OV_CODE)
    await env.clocks(2 * FRAME)
    sample = next(edge for edge, code, _, _ in env.vout.valids if code == OV_CODE)
    await env.clocks(40)
    result = killed_pulse_finding(trace, phase, rise, before, last=sample + 1)
    results["ovp"] = result
    if isinstance(result, str):
        findings.append(f"OVP: {result}")
    fault = await env.read_ok(MAP.addr("FAULT"))
    assert MAP.get("FAULT", "OVP", fault), f"OVP did not latch, FAULT {fault:#x}"

    write_result(BENCH, "killed_pulse_fine", {"make_target": f"make test BENCH={BENCH}", "cases": results})
    dut._log.info(f"killed pulses: {results}")
    assert not findings, "\n".join(findings)


# drop-share raise ended by an add

SHARE_DUTY = 3328
# per-phase current codes: three phases drop to two, two add a third
TWO_LEVEL = 120
THREE_LEVEL = 260
ADD_FROM_THREE = 4000


@cocotb.test()
async def test_add_ends_raise_at_once(dut):
    """MANAGE set, PH_TIMING.DWELL 0, PH_FILTER 0, balance off, and the phase
    current stepping every 16 to 200 clocks between a level that drops three
    phases to two and one that adds the third again. Wherever a channel kept
    by the drop is high, past the end of its plain duty word, in the clock
    in which the count of the channels' mask rises (the clock after the
    present), the raise ends at once: that clock's decision uses the duty
    word, so the pulse has its last high clock no later than the next one."""
    # above three phases every count drops and none adds
    three = MAP.put("PH_THRESH1", "ADD", ADD_FROM_THREE, MAP.reset("PH_THRESH3"))
    more = MAP.put("PH_THRESH1", "DROP", ADD_FROM_THREE, three)
    env, trace = await scripted_env(dut, [
        (MAP.addr("PHASE_CFG"), phase_cfg(manage=1, balance=0)),
        (MAP.addr("PH_TIMING"), MAP.put("PH_TIMING", "DWELL", 0, MAP.reset("PH_TIMING"))),
        (MAP.addr("PH_FILTER"), 0),
        (MAP.ph_thresh_addr(3), three),
    ] + [(MAP.ph_thresh_addr(count), more) for count in range(4, PHASES + 1)], currents=THREE_LEVEL)
    mask_of = net(dut, "phmgr_mask", "phmgr_mask_o")
    presents = []

    def watch(env, clock):
        mask = mask_of()
        if not presents or presents[-1][1] != mask:
            presents.append((clock, mask))
    env.hooks.append(watch)
    await walk_to_duty(env, SHARE_DUTY)
    min_on = MAP.get("PWM_MIN", "MIN_ON", MAP.reset("PWM_MIN"))

    rng = random.Random(61)
    since = env.clock
    level = TWO_LEVEL
    for _ in range(240):
        env.iph_codes = [level] * PHASES
        await env.clocks(rng.randint(16, 200))
        level = THREE_LEVEL if level == TWO_LEVEL else TWO_LEVEL
    await env.clocks(2 * FRAME)

    words = {}
    for clock, duties in env.phase_commands:
        if duties is not None and clock >= since - 4 * FRAME:
            words[clock] = duties
    strobes = sorted(words)

    def word_at(phase, clock):
        earlier = [when for when in strobes if when < clock - 2]
        return words[earlier[-1]][phase] if earlier else None

    cases, findings = [], []
    counts = [(clock, bin(mask).count("1"), mask) for clock, mask in presents if clock > since]
    for (_, count_before, mask_before), (present, count, mask) in zip(counts, counts[1:]):
        if count <= count_before:
            continue
        seen = present + 1
        for phase in range(PHASES):
            if not (mask_before & mask) >> phase & 1 or not trace.high(phase, seen):
                continue
            rise = trace.pulse_at(phase, seen)[0]
            word = word_at(phase, seen)
            words_in_pulse = {word_at(phase, clock) for clock in range(rise, seen + 2)}
            if word is None or len(words_in_pulse) != 1:
                continue
            clocks = seen + 1 - rise + 1
            if clocks < (word >> 7) + 2 or clocks < min_on + 1:
                continue
            case = {"present": present, "phase": phase, "rise": rise, "duty_clocks": word >> 7,
                    "high_clocks_to_next": clocks}
            cases.append(case)
            if trace.high(phase, seen + 2):
                pulse = trace.pulse_at(phase, seen + 2)
                findings.append(f"count {count_before} to {count} presented at clock {present}: phase {phase} "
                                f"risen at {rise} with a duty word of {word >> 7} clocks is high in clock "
                                f"{seen + 2}, last high clock {pulse[1] - 1 if pulse[1] else None}, "
                                f"expected {seen + 1} at the latest")
    write_result(BENCH, "add_ends_raise", {"make_target": f"make test BENCH={BENCH}", "cases": cases,
                                           "findings": findings})
    dut._log.info(f"adds over raised pulses: {cases}")
    assert cases, f"no add came during a raised pulse past its duty word; presents {counts[:12]}"
    assert not findings, "\n".join(findings[:8])


# period ends in a counter cycle with a larger P

FULL_SCALE = [(MAP.addr("INTEG_START"), (1 << 17) - 1),
              (MAP.addr("DUTY_LIMIT"), MAP.put("DUTY_LIMIT", "DMAX", 0xFFFF, MAP.reset("DUTY_LIMIT")))]
FULL_SCALE += [(MAP.bank_addr(bank, "IMAX"), (1 << 17) - 1) for bank in range(9)]
FULL_SCALE += [(MAP.bank_addr(bank, "UMAX"), 0xFFFF) for bank in range(9)]


def slot_offsets(word):
    return [word >> (9 * k) & PERIOD_FIELD for k in range(PHASES)]


class OffsetRecord:
    def __init__(self, dut):
        self.read = net(dut, "phmgr_offset", "phmgr_offset_o")
        self.changes = []

    def __call__(self, env, clock):
        word = self.read()
        if not self.changes or self.changes[-1][1] != word:
            self.changes.append((clock, word))

    def presented(self, clock):
        word = [value for when, value in self.changes if when <= clock][-1]
        return slot_offsets(word)


def zeros_of(trace, since, until, period):
    """Counter zeros from the rises of phase 0 (offset 0) spaced by exactly
    one period, the zero being the clock before the rise."""
    rises = [pulse.rise for pulse in trace.monitor.pulses[0] if since <= pulse.rise <= until]
    return [rise - 1 for rise, after in zip(rises, rises[1:]) if after - rise == period]


async def wrap_to_larger_period(env, trace, offsets, old, new, phases):
    """Commits a larger period with new minimum times early in a counter
    cycle, then rebuilds the counter and every channel's period starts from
    the pins and the presented offsets, and judges each period that starts
    after the new offsets reach the channels by the waiting-rise and skip
    rules."""
    old_period, old_on, old_off = old
    new_period, new_on, new_off = new
    await env.clocks(6 * old_period)
    settled = env.clock
    await env.write_ok(MAP.addr("PWM_PERIOD"), INDUCTANCE_WORD | new_period)
    await env.write_ok(MAP.addr("PWM_MIN"), min_word(new_on, new_off))
    base = zeros_of(trace, settled - 5 * old_period, env.clock, old_period)
    assert base, f"no steady counter cycle of {old_period} clocks before the commit"
    zero = base[-1]
    while (env.clock - zero) % old_period != 2:
        await env.clocks(1)
    written = env.clock
    await env.write_ok(MAP.addr("COMMIT"), 1)
    while await env.read_ok(MAP.addr("COMMIT")):
        pass
    landed = env.clock
    await env.clocks(6 * new_period)
    steady = zeros_of(trace, landed + 2 * new_period, env.clock, new_period)
    assert steady, f"no steady counter cycle of {new_period} clocks after the commit"

    # the first zero of the larger period, the first wrap after the commit lands
    firsts = [steady[0] - new_period * back for back in range(0, 40)]
    firsts = [first for first in firsts
              if (first - zero) % old_period == 0 and written < first <= landed + FRAME + old_period + 1]
    assert len(firsts) == 1, f"counter zero of the first {new_period} cycle not found: {firsts}"
    first = firsts[0]
    zeros = list(range(zero, first, old_period)) + list(range(first, env.clock, new_period))
    length = {z: (old_period if z < first else new_period) for z in zeros}

    def counter(clock):
        start = max(z for z in zeros if z <= clock)
        return start, clock - start

    # new offsets reach the channels one clock after they are presented
    moved = next(clock for clock, word in offsets.changes
                 if clock > written and slot_offsets(word) != offsets.presented(written))
    cases, findings, judged = [], [], 0
    for phase in phases:
        held = offsets.presented(zero - 1)[phase]
        began = False
        starts = []
        for clock in range(zero, zeros[-1]):
            start_of_cycle, count = counter(clock)
            period = length[start_of_cycle]
            if count == 0:
                began = False
            if not began and count == min(held, period - 1):
                began = True
                starts.append((clock, period, held))
                held = offsets.presented(clock - 1)[phase]
        for (start, period, _), (end, _, _) in zip(starts, starts[1:]):
            if start <= moved + 1:
                continue
            previous = trace.pulse_before(phase, start + 1)
            low_from = previous.fall if previous is not None else start
            rise = max(start + 1, low_from + new_off + (1 if previous is not None and previous.fine else 0))
            room = (end - new_off) - rise + 1
            rises = [pulse for pulse in trace.monitor.pulses[phase] if start < pulse.rise <= end]
            cycle_start, count = counter(start)
            next_cycle = end >= cycle_start + period
            offset_in = offsets.presented(start - 1)[phase]
            old_room = None
            if next_cycle and length.get(cycle_start + period, period) > period:
                old_end = cycle_start + period + min(offset_in, period - 1)
                old_room = (old_end - new_off) - rise + 1
            item = {"phase": phase, "start": start, "end": end, "count": count, "rise": rise, "room": room,
                    "waits": rise > start + 1, "room_with_present_p": old_room,
                    "seen": [(pulse.rise, pulse.fall - pulse.rise) for pulse in rises]}
            if old_room is not None and old_room < new_on <= room:
                cases.append(item)
            if room >= new_on + 2:
                judged += 1
                # one pulse from the expected rise, of at least MIN_ON and ending MIN_OFF before the end
                good = len(rises) == 1 and rises[0].rise == rise and new_on <= rises[0].fall - rise \
                    and rises[0].fall - 1 <= end - new_off
                if not good:
                    findings.append(f"phase {phase}: period {start} to {end} (count {count}), one pulse from {rise} "
                                    f"of {new_on} to {room} clocks expected, seen {item['seen']} ({item})")
            elif room <= new_on - 2:
                judged += 1
                if rises:
                    findings.append(f"phase {phase}: period {start} to {end} has no room, seen {item['seen']}")
    return {"written": written, "landed": landed, "first_zero": first, "offsets_moved": moved,
            "judged_periods": judged, "cases": cases, "findings": findings}


@cocotb.test()
async def test_wrap_to_larger_period(dut):
    """Eight fixed phases near full duty (an error of 200 codes held against
    IMAX, UMAX and DMAX at the top) with PWM_PERIOD 76 and MIN_ON/MIN_OFF
    32/27, then one commit of PWM_PERIOD 190 with 20/60 early in a counter
    cycle: a channel that takes its new offset in the last short cycle and
    waits for MIN_OFF keeps its rise when the period, which ends in the 190
    cycle, leaves room. Then seven phases with 247 and 12/235, and one commit
    of 478 with 100/235: a channel that starts at count 176 and takes the
    offset 341 keeps its pulse, because its period lasts 71 + 341 clocks."""
    env, trace = await scripted_env(dut, [
        (MAP.addr("PWM_PERIOD"), INDUCTANCE_WORD | 76),
        (MAP.addr("PWM_MIN"), min_word(32, 27)),
    ] + FULL_SCALE)
    offsets = OffsetRecord(dut)
    env.hooks.append(offsets)

    # the bank switch at the first present recomputes the integrator from a zero command, so a
    # held error carries it to IMAX and the command to UMAX
    def full_duty():
        duties = env.phase_commands[-1][1] if env.phase_commands else None
        return duties is not None and min(duties) >= 243 * 128
    env.err_default = lambda env: 200
    await env.until(full_duty, 4000 * FRAME, "full duty")
    await env.clocks(8 * FRAME)
    assert full_duty(), f"commands {env.phase_commands[-1]} not at full duty"
    waiting = await wrap_to_larger_period(env, trace, offsets, (76, 32, 27), (190, 20, 60), range(PHASES))

    await commit(env, [(MAP.addr("PHASE_CFG"), phase_cfg(0x7F)), (MAP.addr("PWM_PERIOD"), INDUCTANCE_WORD | 247),
                       (MAP.addr("PWM_MIN"), min_word(12, 235))])
    starting = await wrap_to_larger_period(env, trace, offsets, (247, 12, 235), (478, 100, 235), range(7))
    write_result(BENCH, "wrap_to_larger_period", {"make_target": f"make test BENCH={BENCH}",
                                                  "waiting_rise": waiting, "start": starting})
    dut._log.info(f"76 to 190: {waiting}")
    dut._log.info(f"247 to 478: {starting}")
    waits = [case for case in waiting["cases"] if case["waits"]]
    starts = [case for case in starting["cases"] if not case["waits"]]
    assert waits, f"no waiting rise across the wrap to 190 that only the new P leaves room for: {waiting}"
    assert starts, f"no period start across the wrap to 478 that only the new P leaves room for: {starting}"
    findings = waiting["findings"] + starting["findings"]
    assert not findings, "\n".join(findings[:8])


# stops that latch at a period-start rise edge

STOP_PERIOD = MAP.reset("PWM_PERIOD") & PERIOD_FIELD
STOP_DUTY = 3428
STOP_TIMEOUT = 31
STOP_ADC_CFG = (MAP.addr("ADC_CFG"), MAP.put("ADC_CFG", "TIMEOUT", STOP_TIMEOUT, XCHK_WIDE[1]))
OV_FULL = 4095
MIN_ON = MAP.get("PWM_MIN", "MIN_ON", MAP.reset("PWM_MIN"))
ERR_LATENCY_STEP = 7
FAULT_OVP = 1 << MAP.lsb("FAULT", "OVP")
FAULT_OT = 1 << MAP.lsb("FAULT", "OT")
OT_HOT = MAP.get("OT", "LIMIT", MAP.reset("OT")) + 40
TEMP_CODE = 260


def bench_name(env):
    return BENCH if env.has_rpr else f"{BENCH}_min"


def slot_offset(slot, count, period=STOP_PERIOD):
    return (slot * period * -(-65536 // count)) >> 16


class StopRecord:
    """prot_fault_evt, prot_phase_fault_evt, the three copies of the applied
    PHASE_CFG word and the presented offsets, per clock."""

    def __init__(self, env):
        self.fault_evt = {}
        self.phase_evt = {}
        self.applied = {}
        index = (MAP.addr("PHASE_CFG") - MAP.addr("VID")) // 4
        applied = env.dut.u_regs.u_cfg.g_global[index].g_voted.u_applied
        self.copies = [fast_reader(getattr(applied, f"u_copy{copy}").q) for copy in range(3)]
        self.offsets = OffsetRecord(env.dut)

    def __call__(self, env, clock):
        fault = env.read_net("prot_fault_evt")
        phase = env.read_net("prot_phase_fault_evt")
        if fault:
            self.fault_evt[clock] = fault
        if phase:
            self.phase_evt[clock] = phase
        self.applied[clock] = tuple(read() for read in self.copies)
        self.offsets(env, clock)

    def installed(self, phase, clock):
        return [None if word is None else word >> phase & 1 for word in self.applied.get(clock, (None,))]


async def stop_env(dut, writes):
    env, trace = await scripted_env(dut, [STOP_ADC_CFG] + list(writes))
    env.temp_code = TEMP_CODE
    record = StopRecord(env)
    env.hooks.append(record)
    await walk_to_duty(env, STOP_DUTY)
    return env, trace, record


def next_rise(env, trace, record, phase, slot, count, lead):
    """The first period-start rise edge of the phase at least lead clocks
    ahead: the counter zero from the rises of phase 0 (offset 0), plus the
    slot offset, plus the clock whose end the rise is."""
    zeros = zeros_of(trace, env.clock - 4 * STOP_PERIOD, env.clock, STOP_PERIOD)
    assert len(zeros) >= 2, f"no steady counter cycle of {STOP_PERIOD} clocks from the rises of phase 0"
    offset = slot_offset(slot, count)
    presented = record.offsets.presented(env.clock)
    assert presented[phase] == offset, f"phase {phase}: presented offset {presented[phase]}, slot offset {offset}"
    rise = zeros[-1] + offset + 1
    while rise < env.clock + lead:
        rise += STOP_PERIOD
    return rise


def risen_before(trace, record, phase, rise):
    """Findings unless the phase rose at the count of edge rise in each of
    the two counter cycles before, with the presented offsets unchanged."""
    findings = []
    seen = {}
    for back in (1, 2):
        earlier = rise - back * STOP_PERIOD
        pulse = trace.pulse_at(phase, earlier)
        seen[f"pulse_{back}_cycles_before"] = pulse
        if pulse is None or pulse[0] != earlier or pulse[1] is None or pulse[1] - pulse[0] < MIN_ON:
            findings.append(f"phase {phase}: no pulse rising at clock {earlier} ({back} counter cycles before "
                            f"{rise}), seen {pulse}, so the edge is not a rise edge of the phase")
    offsets = {tuple(record.offsets.presented(clock)) for clock in range(rise - 2 * STOP_PERIOD - 2, rise)}
    if len(offsets) != 1:
        findings.append(f"the presented offsets changed in the two counter cycles before {rise}: {offsets}")
    return seen, findings


def stop_findings(env, trace, phase, rise, until, enable_after):
    """Judges the pins of the phase around a stop that latched at edge rise:
    it is low in the clock after edge rise and from then on, keeps its fine
    code and its enable at that edge, and has its enable as
    enable_after(clock) from the next edge to clock until (None where it is
    not judged)."""
    findings = []
    seen = {"rise": rise}
    if trace.high(phase, rise - 1):
        findings.append(f"phase {phase}: high in clock {rise - 1}, before its period start")
    high = [clock for clock in range(rise, until) if trace.high(phase, clock)]
    seen["high_from_rise"] = high[:8]
    if high:
        pulse = trace.pulse_at(phase, high[0])
        findings.append(f"phase {phase}: pwm_o high in clocks {high[:8]} after the stop latched at edge {rise} "
                        f"(pulse {pulse}, fine_o {trace.fine(phase, high[0])}), expected low from that edge")
    fine = (trace.fine(phase, rise - 1), trace.fine(phase, rise))
    seen["fine"] = fine
    if fine[0] != fine[1]:
        findings.append(f"phase {phase}: fine_o {fine[0]} in clock {rise - 1} and {fine[1]} in clock {rise}, "
                        f"expected no change at the stop edge")
    enables = [env.pins_at(clock)[2] >> phase & 1 for clock in range(rise - 1, until)]
    seen["enable_from"] = enables[:4]
    if enables[1] != enables[0]:
        findings.append(f"phase {phase}: pwm_en_o {enables[0]} in clock {rise - 1} and {enables[1]} in clock "
                        f"{rise}, expected no rise and no other change at the stop edge")
    wrong = [clock for clock, level in zip(range(rise + 1, until), enables[2:])
             if enable_after(clock) is not None and level != enable_after(clock)]
    if wrong:
        findings.append(f"phase {phase}: pwm_en_o not as the override list gives in clocks {wrong[:8]} "
                        f"(from clock {rise + 1}: {enables[2:10]})")
    return seen, findings


def period_start_findings(env, trace, record, phase, rise, until, enable_after):
    """stop_findings of a stop at the period-start rise edge rise, with the
    rises of the phase at that count in the two counter cycles before it."""
    seen, findings = stop_findings(env, trace, phase, rise, until, enable_after)
    before, more = risen_before(trace, record, phase, rise)
    seen.update(before)
    return seen, findings + more


def all_low_findings(env, rise, until):
    late = [(clock, env.pins_at(clock)[1]) for clock in range(rise + 1, until) if env.pins_at(clock)[1]]
    if not late:
        return []
    return [f"pwm_o {late[:4]} after edge {rise + 1}, expected every channel low from the edge after the kill"]


def report_stop(dut, env, name, text, phase, seen, findings):
    write_result(bench_name(env), name, {"make_target": f"make test BENCH={bench_name(env)}",
                                         "phase": phase, "seen": seen, "findings": findings})
    dut._log.info(f"{text} of phase {phase}: {seen}")
    assert not findings, "\n".join(findings)


@cocotb.test()
async def test_kill_at_rise_edge(dut):
    """Eight fixed phases at a duty word of about 3428, OV.LIMIT 1800 with
    COUNT 1 and ADC_CFG.TIMEOUT 31. One Vout conversion returns 4095 with its
    valid strobe in the clock before edge R - 1, where R is the edge that
    ends the clock in which the counter holds 364, the offset of phase 7. The
    code is captured at edge R - 1 and judged at edge R, where FAULT.OVP and
    the kill latch. pwm_o[7] stays low at edge R and after it, fine_o[7] and
    pwm_en_o[7] keep their values at edge R, and from edge R + 1 every
    channel is low with the low side of phase 7 on for the discharge."""
    phase = 7
    env, trace, record = await stop_env(dut, [(MAP.addr("OV"), MAP.put("OV", "COUNT", 1, MAP.reset("OV")))])
    rise = next_rise(env, trace, record, phase, phase, PHASES, 3 * STOP_PERIOD)

    # the conversion whose strobe lands in the clock before edge rise - 1
    last = env.vout.starts[-1][0] - 1
    start = rise - 20 + (last - (rise - 20)) % FRAME
    latency = rise - 2 - start
    assert start > env.clock + 1 and 3 <= latency <= 18, f"Vout start {start}, latency {latency}"
    plain_latency = env.vout.latency
    source = env.vout_source
    env.vout_source = lambda env: OV_FULL if env.clock == start else source(env)
    env.at(start, lambda env: setattr(env.vout, "latency", latency))
    env.at(start + 1, lambda env: setattr(env.vout, "latency", plain_latency))
    until = rise + 2 * STOP_PERIOD
    await env.until_clock(until + 2)

    findings = []
    captures = [edge for edge, code, _, _ in env.vout.valids if code == OV_FULL]
    if captures != [rise - 1]:
        findings.append(f"Vout code {OV_FULL} captured at edges {captures}, expected only at {rise - 1}")
    fault_n = [env.pins_at(clock)[3] for clock in range(rise - 1, rise + 2)]
    if fault_n != [1, 0, 0]:
        findings.append(f"fault_n_o {fault_n} in clocks {rise - 1} to {rise + 1}, expected the OVP latch at "
                        f"edge {rise}")
    events = {clock: value for clock, value in record.fault_evt.items() if rise - 4 <= clock <= rise + 4}
    if events != {rise: FAULT_OVP}:
        findings.append(f"prot_fault_evt {events}, expected {FAULT_OVP:#x} in clock {rise} only")
    # the discharge holds the low side on at least until the next Vout sample is judged
    seen, more = period_start_findings(env, trace, record, phase, rise, until,
                                       lambda clock: 1 if clock == rise + 1 else None)
    findings += more
    # every channel low from the next edge
    findings += all_low_findings(env, rise, until)
    fault = await env.read_ok(MAP.addr("FAULT"))
    if fault != FAULT_OVP:
        findings.append(f"FAULT {fault:#x}, expected only OVP {FAULT_OVP:#x}")
    seen.update({"vout_start": start, "vout_latency": latency, "fault_n": fault_n, "fault": fault})
    report_stop(dut, env, "kill_at_rise_edge", "kill at the rise edge", phase, seen, findings)


@cocotb.test()
async def test_phase_fault_at_rise_edge(dut):
    """Eight phases with MANAGE set and a dwell that holds them all, and
    OCP_PHASE.COUNT 1 with the cycle-by-cycle limit out of reach. The
    current latency is set so that samples of phase 4 are captured at edge
    R - 1, where R is the edge that ends the clock in which the counter
    holds 208, the offset of phase 4, and one of them is over the limit. It
    is judged at edge R, where PHASE_FAULT[4] latches with no rail fault.
    pwm_o[4] stays low at edge R and after it, fine_o[4] and pwm_en_o[4] keep
    their values at edge R, and the phase is tri-stated from edge R + 1."""
    phase = 4
    ocp_phase = MAP.put("OCP_PHASE", "COUNT", 1, MAP.reset("OCP_PHASE"))
    ocp_phase = MAP.put("OCP_PHASE", "CBC", 511, ocp_phase)
    env, trace, record = await stop_env(dut, [
        (MAP.addr("OCP_PHASE"), ocp_phase),
        (MAP.addr("PHASE_CFG"), phase_cfg(manage=1)),
        (MAP.addr("PH_TIMING"), MAP.put("PH_TIMING", "DWELL", 0xFFFF, MAP.reset("PH_TIMING"))),
    ])
    rise = next_rise(env, trace, record, phase, phase, PHASES, 3 * STOP_PERIOD)

    # every sample of the phase captured at an edge R - 1 (mod 16), and one over the limit
    last = max(edge - 1 for edge, tag in env.iph.starts if tag == phase)
    latency = 2 + (rise - 4 - last) % FRAME
    env.iph.latency = latency
    start = rise - 2 - latency
    assert (start - last) % FRAME == 0 and start > env.clock + 4 * FRAME, f"current start {start}, last {last}"
    env.iph_source = lambda env, k: OCP_CODE if k == phase and env.clock == start else env.iph_codes[k]
    until = rise + 2 * STOP_PERIOD
    await env.until_clock(until + 2)

    findings = []
    captures = [(edge, tag) for edge, code, tag, _ in env.iph.valids if code == OCP_CODE]
    if captures != [(rise - 1, phase)]:
        findings.append(f"current code {OCP_CODE} captured at (edge, tag) {captures}, expected ({rise - 1}, {phase})")
    events = {clock: value for clock, value in record.phase_evt.items() if rise - 4 <= clock <= rise + 4}
    if events != {rise: 1 << phase}:
        findings.append(f"prot_phase_fault_evt {events}, expected {1 << phase:#x} in clock {rise} only, the "
                        f"PHASE_FAULT latch at edge {rise}")
    fault_n = {env.pins_at(clock)[3] for clock in range(rise - 1, until)}
    if fault_n != {1}:
        findings.append(f"fault_n_o {fault_n} from clock {rise - 1}, expected high with MANAGE set")
    seen, more = period_start_findings(env, trace, record, phase, rise, until, lambda clock: 0)
    findings += more
    phase_fault = await env.read_ok(MAP.addr("PHASE_FAULT"))
    fault = await env.read_ok(MAP.addr("FAULT"))
    if (phase_fault, fault) != (1 << phase, 0):
        findings.append(f"PHASE_FAULT {phase_fault:#x}, FAULT {fault:#x}, expected {1 << phase:#x} and 0")
    seen.update({"current_start": start, "current_latency": latency, "phase_fault": phase_fault, "fault": fault})
    report_stop(dut, env, "phase_fault_at_rise_edge", "phase fault at the rise edge", phase, seen, findings)


async def align_updates(env, residue):
    """Steps the error latency, by at most 7 clocks per conversion, until
    every edge 0 falls on the given clock modulo 16."""
    edge = env.updates[-1]
    target = env.err.latency + (residue - edge) % FRAME
    assert target <= STOP_TIMEOUT, f"error latency {target} above the timeout"
    while env.err.latency != target:
        env.err.latency += min(target - env.err.latency, ERR_LATENCY_STEP)
        await env.clocks(FRAME)
    await env.clocks(3 * FRAME)
    edges = [edge for edge in env.updates if edge > env.clock - 2 * FRAME]
    assert edges and all((edge - residue) % FRAME == 0 for edge in edges), \
        f"edges 0 {edges} not at {residue} modulo {FRAME} with an error latency of {target}"


@cocotb.test()
async def test_installed_clear_at_rise_edge(dut):
    """Eight fixed phases. The error latency is set so that edge 0 falls on
    R, the edge that ends the clock in which the counter holds 156, the
    offset of phase 3, and a commit that clears INSTALLED[3] is written in
    the update two before R. The commit lands at edge 0 of the next update
    (R - 16), and the applied PHASE_CFG takes it one update later, at R.
    pwm_o[3] stays low at edge R and after it, fine_o[3] and pwm_en_o[3] keep
    their values at edge R, and the phase is tri-stated from edge R + 1."""
    phase = 3
    env, trace, record = await stop_env(dut, [])
    rise = next_rise(env, trace, record, phase, phase, PHASES, 0)
    await align_updates(env, rise % FRAME)

    await env.write_ok(MAP.addr("PHASE_CFG"), phase_cfg(0xFF & ~(1 << phase)))
    rise = next_rise(env, trace, record, phase, phase, PHASES, 6 * FRAME)
    assert (rise - env.updates[-1]) % FRAME == 0, f"rise edge {rise}, edges 0 {env.updates[-3:]}"
    written = await env.apb.write(MAP.addr("COMMIT"), 1, access_clock=rise - 2 * FRAME + 3)
    until = rise + 2 * STOP_PERIOD
    await env.until_clock(until + 2)

    findings = []
    if written.pslverr != 0:
        findings.append(f"{written} refused")
    updates = [edge for edge in env.updates if rise - 2 * FRAME <= edge <= rise]
    if updates != [rise - 2 * FRAME, rise - FRAME, rise]:
        findings.append(f"edges 0 {updates} from {rise - 2 * FRAME} to {rise}, expected 16 clocks apart up to {rise}")
    if not rise - 2 * FRAME < written.edge < rise - FRAME:
        findings.append(f"COMMIT access edge {written.edge} not in the update before the landing edge {rise - FRAME}")
    installed = [record.installed(phase, clock) for clock in (rise - FRAME, rise - 1, rise, rise + 1)]
    if installed != [[1] * 3, [1] * 3, [0] * 3, [0] * 3]:
        findings.append(f"applied INSTALLED[{phase}] (three copies) {installed} in clocks {rise - FRAME}, {rise - 1}, "
                        f"{rise} and {rise + 1}, expected to clear at edge {rise}")
    fault_n = {env.pins_at(clock)[3] for clock in range(rise - 1, until)}
    if fault_n != {1}:
        findings.append(f"fault_n_o {fault_n} from clock {rise - 1}, expected high")
    seen, more = period_start_findings(env, trace, record, phase, rise, until, lambda clock: 0)
    findings += more
    pending = await env.read_ok(MAP.addr("COMMIT"))
    faults = (await env.read_ok(MAP.addr("PHASE_FAULT")), await env.read_ok(MAP.addr("FAULT")))
    if pending or faults != (0, 0):
        findings.append(f"COMMIT {pending}, PHASE_FAULT and FAULT {faults}, expected all 0")
    seen.update({"commit_edge": written.edge, "error_latency": env.err.latency, "installed": installed})
    report_stop(dut, env, "installed_clear_at_rise_edge", "INSTALLED clear at the rise edge", phase, seen, findings)


@cocotb.test()
async def test_kill_at_first_rise_edge(dut):
    """Eight fixed phases with INTEG_START at a duty word of 3428, so that
    the command holds that word while the rail is off. The rail is stopped
    and enabled again about 30 clocks before a counter zero Z, and every
    channel becomes active at its first period start after it, where its
    enable and its pulse rise together. Two temperature samples over
    OT.LIMIT are captured at edges R - 17 and R - 1, with R = Z + 365 the
    first period-start rise edge of phase 7, so FAULT.OT and the kill latch
    at edge R. Phases 0 to 6 rise with their enables at their offsets in that
    counter cycle. pwm_o[7] stays low at edge R and after it, fine_o[7] does
    not change, and pwm_en_o[7] does not rise at edge R nor afterwards."""
    phase = 7
    env, trace, record = await stop_env(dut, [
        (MAP.addr("INTEG_START"), STOP_DUTY),
        (MAP.addr("SD_SLEW"), MAX_SLEW),
    ])
    zeros = zeros_of(trace, env.clock - 4 * STOP_PERIOD, env.clock, STOP_PERIOD)
    assert len(zeros) >= 2, f"no steady counter cycle of {STOP_PERIOD} clocks from the rises of phase 0"
    offsets = [slot_offset(slot, PHASES) for slot in range(PHASES)]
    assert record.offsets.presented(env.clock) == offsets, f"presented offsets {record.offsets.presented(env.clock)}"

    # off, with every stage tri-stated
    await env.write_ok(MAP.addr("CTRL"), 0)
    await env.until(lambda: env.run_state == RUN_OFF, 4000 * FRAME, "OFF")
    await env.clocks(FRAME)
    assert env.pwm == 0 and env.pwm_en == 0, f"pwm_o {env.pwm:#x}, pwm_en_o {env.pwm_en:#x} with the rail off"

    zero = zeros[-1]
    while zero < env.clock + 4 * FRAME + STOP_PERIOD - offsets[phase]:
        zero += STOP_PERIOD
    rise = zero + offsets[phase] + 1
    last = env.temp.starts[-1][0] - 1
    latency = 2 + (rise - 4 - last) % FRAME
    env.temp.latency = latency
    hot = {rise - 2 - latency - FRAME, rise - 2 - latency}
    assert all((start - last) % FRAME == 0 and start > env.clock + 1 for start in hot), f"starts {hot}"
    env.temp_code = lambda env: OT_HOT if env.clock in hot else TEMP_CODE
    enabled = await env.apb.write(MAP.addr("CTRL"), 1, access_clock=zero - 30)
    until = rise + STOP_PERIOD
    await env.until_clock(until + 2)

    findings = []
    if enabled.pslverr != 0:
        findings.append(f"{enabled} refused")
    started = [clock for clock, state in env.run_trace if state == RUN_SOFT_START and clock > enabled.edge - 2]
    if not started or not rise - STOP_PERIOD < started[0] <= zero:
        findings.append(f"SOFT_START from clock {started[:1]}, expected after clock {rise - STOP_PERIOD} and by the "
                        f"counter zero {zero}, so that edge {rise} is the first period start of phase {phase}")
    if env.run_at(rise - 1) != RUN_SOFT_START:
        findings.append(f"run state {env.run_at(rise - 1)} in clock {rise - 1}, expected SOFT_START")
    captures = [edge for edge, code, _, _ in env.temp.valids if code == OT_HOT]
    if captures != [rise - 1 - FRAME, rise - 1]:
        findings.append(f"temperature code {OT_HOT} captured at edges {captures}, expected {rise - 1 - FRAME} "
                        f"and {rise - 1}")
    fault_n = [env.pins_at(clock)[3] for clock in range(rise - 1, rise + 2)]
    if fault_n != [1, 0, 0]:
        findings.append(f"fault_n_o {fault_n} in clocks {rise - 1} to {rise + 1}, expected the OT latch at "
                        f"edge {rise}")
    events = {clock: value for clock, value in record.fault_evt.items() if rise - 4 <= clock <= rise + 4}
    if events != {rise: FAULT_OT}:
        findings.append(f"prot_fault_evt {events}, expected {FAULT_OT:#x} in clock {rise} only")

    # the other channels rise with their enables at their first period starts
    firsts = {}
    for other in range(phase):
        first = zero + offsets[other] + 1
        levels = [(trace.high(other, clock), env.pins_at(clock)[2] >> other & 1) for clock in (first - 1, first)]
        pulse = trace.pulse_at(other, first)
        firsts[other] = (first, pulse)
        if levels != [(0, 0), (1, 1)] or pulse is None or pulse[1] is None or pulse[1] - pulse[0] < MIN_ON:
            findings.append(f"phase {other}: (pwm_o, pwm_en_o) {levels} in clocks {first - 1} and {first}, pulse "
                            f"{pulse}, expected its first period start to raise both at edge {first}")

    seen, more = stop_findings(env, trace, phase, rise, until, lambda clock: 0)
    findings += more
    if seen["enable_from"][:2] != [0, 0]:
        findings.append(f"phase {phase}: pwm_en_o {seen['enable_from'][:2]} in clocks {rise - 1} and {rise}, "
                        f"expected low in both")
    findings += all_low_findings(env, rise, until)
    fault = await env.read_ok(MAP.addr("FAULT"))
    if fault != FAULT_OT:
        findings.append(f"FAULT {fault:#x}, expected only OT {FAULT_OT:#x}")
    seen.update({"enable_edge": enabled.edge, "soft_start": started[:1], "zero": zero, "temp_latency": latency,
                 "first_rises": firsts, "fault": fault})
    report_stop(dut, env, "kill_at_first_rise_edge", "kill at the first rise edge", phase, seen, findings)
