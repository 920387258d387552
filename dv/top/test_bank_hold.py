import cocotb

import supervisor_model
from evr_env import MAX_SLEW, Env, bring_up
from test_rpr_cfg import ERROR_PATTERN, copy_handle, counters, landings, quiet_adc, warn_bits

FRAME = 16
SHADOW_WARN = ("VIOLATION", "REJECT", "ROLLBACK")

# after an edge 2 that puts a switch off, the scrub pass restarts at the
# selected set, and the switch is made at the first edge 2 that comes this
# many clocks or more after it; at updates 16 clocks apart the count and the
# bank then land this many updates late ("Applied registers"), default and
# minimal build
SWITCH_AFTER = {True: 18, False: 13}
UPDATES_LATE = {True: 2, False: 1}
WAIT = 6 * FRAME

# phase current codes: eight phases shed to four at 170 and to three at 150
# (DROP[4] is 640, DROP[5] 880); at three phases 260 on each active phase
# passes ADD[3] of 720 and holds four phases between 640 and 960
CURRENT_FOUR = 170
CURRENT_THREE = 150
CURRENT_ADD = 260
# above OCP_PHASE.LIMIT (440) for a phase OCP
CURRENT_FAULT = 480
NETS = ("phmgr_count", "phmgr_bank", "phmgr_mask", "regs_bank_hold", "regs_recompute")


class Trace:
    """Each of the phase-manager and bank nets, kept as its changes."""

    def __init__(self, env):
        self.changes = {name: [] for name in NETS + ("pwm_en_o",)}
        env.hooks.append(self)

    def __call__(self, env, clock):
        for name in NETS:
            self._keep(name, clock, env.read_net(name))
        self._keep("pwm_en_o", clock, env.pwm_en)

    def _keep(self, name, clock, value):
        changes = self.changes[name]
        if not changes or changes[-1][1] != value:
            changes.append((clock, value))

    def value_at(self, name, clock):
        value = None
        for when, item in self.changes[name]:
            if when > clock:
                break
            value = item
        return value

    def first(self, name, after, test):
        for when, value in self.changes[name]:
            if when > after and test(value):
                return when
        return None


def mask_phases(mask):
    return [phase for phase in range(8) if mask >> phase & 1]


async def managed(dut, current, installed=0xFF):
    """The rail in REGULATE with the phase manager on, no current filter and
    a dwell of four updates, settled at the count that the current gives."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    env.iph_codes = [current] * 8
    await env.start()
    await env.release_resets()
    missing = [name for name in NETS if not hasattr(dut, name)]
    assert not missing, f"nets not found in evr_top: {missing}"
    m = env.map
    phase_cfg = m.put("PHASE_CFG", "INSTALLED", installed, m.put("PHASE_CFG", "MANAGE", 1, m.reset("PHASE_CFG")))
    writes = quiet_adc(env) + [
        (m.addr("PHASE_CFG"), phase_cfg),
        (m.addr("PH_TIMING"), m.put("PH_TIMING", "DWELL", 4, m.reset("PH_TIMING"))),
        (m.addr("PH_FILTER"), 0),
    ]
    trace = Trace(env)
    await bring_up(env, writes)
    env.err_script.extend(ERROR_PATTERN * 200)
    await env.clocks(120 * FRAME)
    await env.write_ok(m.addr("WARN"), (1 << 20) - 1)
    image = supervisor_model.ConfigImage(env.has_rpr, env.has_tre)
    image.commit([(m.addr("SS_SLEW"), MAX_SLEW)] + writes)
    return env, trace, image


def upset_copy_b(env, image, bank):
    """Copy B of KP, the first word of the bank set, is upset in the clock
    after the scrubber has read it, at least three updates ahead, so that no
    normal pass finds it before the edge 2 that puts the switch off."""
    scrubber = supervisor_model.Scrubber(image, landings(env)[-1])
    number, index = image.locate(env.map.bank_addr(bank, "KP"))
    pass_number = 0
    while scrubber.read_edge(number, index, pass_number) < env.clock + 3 * FRAME:
        pass_number += 1
    clock = scrubber.read_edge(number, index, pass_number) + 1
    handle = copy_handle(env.dut, number, index, "b")
    good = image.copy_b[number][index]

    def deposit(env):
        handle.value = good ^ 0x400
    env.at(clock, deposit)
    return clock


def edge_from(env, clock):
    """The first update edge at or after the clock, at the fixed frame."""
    edge = env.updates[-1]
    while edge < clock:
        edge += FRAME
    return edge


def expected_landing(env, held):
    """The edge 0 after the first edge 2 that comes SWITCH_AFTER or more
    clocks after the edge 2 that put the switch off."""
    edges = [edge for edge in env.updates if edge + 2 - held >= SWITCH_AFTER[env.has_rpr]]
    return edges[1] if len(edges) > 1 else None


def landing_edges(env, trace, since, count):
    """Edges of the announce, the first bank hold, the count change and the
    bank switch after the clock: the bank switch is the edge 0 after the rise
    of regs_recompute."""
    announced = trace.first("phmgr_bank", since, lambda value: value == count)
    held = trace.first("regs_bank_hold", since, lambda value: value == 1)
    moved = trace.first("phmgr_count", since, lambda value: value == count)
    recompute = trace.first("regs_recompute", since, lambda value: value == 1)
    switched = None
    if recompute is not None:
        switched = next((edge for edge in env.updates if edge > recompute), None)
    return announced, held, moved, switched


def landing_problems(env, edges, count):
    announced, held, moved, switched = edges
    problems = []
    if announced is None or held != announced + 2:
        problems.append(f"the move to {count} was not put off at the edge 2 of its announce: announce at edge "
                        f"{announced}, regs_bank_hold from {held}")
        return problems
    expected = expected_landing(env, held)
    if moved is None or moved != switched:
        problems.append(f"count {count} at edge {moved} and bank switch at edge {switched}, not on one update")
    if moved != expected:
        problems.append(f"count {count} at edge {moved}, expected at the edge 0 {expected} after the first edge 2 "
                        f"{SWITCH_AFTER[env.has_rpr]} or more clocks after the put-off edge 2 {held}")
    late = UPDATES_LATE[env.has_rpr]
    if moved is not None and moved - announced != (late + 1) * FRAME:
        problems.append(f"count {count} landed {(moved - announced) // FRAME - 1} updates late, against {late} at "
                        f"updates 16 clocks apart")
    return problems


async def outcome(env):
    warned = await warn_bits(env, SHADOW_WARN + ("SCRUB",))
    fault = await env.read_ok(env.map.addr("FAULT"))
    phase_fault = await env.read_ok(env.map.addr("PHASE_FAULT"))
    return warned, fault, phase_fault


async def move_with_upset(dut, start_current, start_count, bank, count, stimulus):
    env, trace, image = await managed(dut, start_current)
    settled = env.read_net("phmgr_count")
    assert settled == start_count, f"count {settled} before the move to {count}, not {start_count}"
    before = await counters(env)
    clock = upset_copy_b(env, image, bank)

    # the move is announced at the first edge 0 after the deposit, and the
    # current is seen at the second edge 0 after it changes
    planned = edge_from(env, clock)
    env.at(planned - 2 * FRAME - 1, stimulus)
    await env.until_clock(planned + WAIT)
    after = await counters(env)
    warned, fault, _ = await outcome(env)

    edges = landing_edges(env, trace, min(clock, planned) - 1, count)
    dut._log.info(f"copy B of bank {bank} KP upset in clock {clock}; announce, hold, count {count} and bank "
                  f"switch at {edges} (announce planned at {planned}), expected landing at "
                  f"{None if edges[1] is None else expected_landing(env, edges[1])}")
    problems = landing_problems(env, edges, count)
    if not warned["SCRUB"]:
        problems.append("no WARN.SCRUB for the repair")
    if any(warned[name] for name in SHADOW_WARN) or after != before:
        problems.append(f"shadow warnings {warned}, counts {before} to {after}")
    if fault:
        problems.append(f"FAULT {fault:#x}")
    assert not problems, "\n".join(problems)


@cocotb.test()
async def test_add_waits_with_bank(dut):
    """DR-49: at three managed phases, copy B of KP of the four-phase bank is
    upset just before the edge 2 of an add. The edge 2 puts the switch off,
    the scrub pass restarts at the set, and the count and the bank change
    together at the edge 0 after the first edge 2 that comes 18 clocks (13
    in the minimal build) or more after it, with no shadow warning."""

    def more_current(env):
        active = mask_phases(env.read_net("phmgr_mask"))
        env.iph_codes = [CURRENT_ADD if phase in active else 0 for phase in range(8)]
    await move_with_upset(dut, CURRENT_THREE, 3, 3, 4, more_current)


@cocotb.test()
async def test_drop_waits_with_bank(dut):
    """DR-49: the same for a drop from four phases to three, with copy B of KP
    of the three-phase bank upset."""

    def less_current(env):
        env.iph_codes = [CURRENT_THREE] * 8
    await move_with_upset(dut, CURRENT_FOUR, 4, 2, 3, less_current)


@cocotb.test()
async def test_fault_replaces_during_wait(dut):
    """DR-49: while an add waits for its put-off bank switch, a phase OCP on an
    active phase tri-states it at once, and the next edge 0 withdraws the
    waiting add and replaces the phase in its slot by an idle one, with the
    count and the bank kept."""
    env, trace, image = await managed(dut, CURRENT_THREE)
    assert env.read_net("phmgr_count") == 3, f"count {env.read_net('phmgr_count')} before the add"
    active = mask_phases(env.read_net("phmgr_mask"))
    clock = upset_copy_b(env, image, 3)
    planned = edge_from(env, clock)
    faulted = active[0]

    def more_current(env):
        env.iph_codes = [CURRENT_ADD if phase in active else 0 for phase in range(8)]

    def fault(env):
        env.iph_codes = [CURRENT_FAULT if phase == faulted else code for phase, code in enumerate(env.iph_codes)]
    # the phase OCP takes about a frame of samples, so it is seen at the first
    # edge 0 after the announce, while the minimal build still waits there
    env.at(planned - 2 * FRAME - 1, more_current)
    env.at(planned - FRAME // 2, fault)
    await env.until_clock(planned - FRAME // 2)
    await env.until(lambda: not env.pwm_en >> faulted & 1, 3 * FRAME, f"tri-state of phase {faulted}")
    tristated = env.clock
    await env.until_clock(planned + WAIT)
    _, _, phase_fault = await outcome(env)

    removed = trace.first("phmgr_mask", planned - 1, lambda mask: not mask >> faulted & 1)
    edges = [edge for edge in env.updates if edge > tristated]
    dut._log.info(f"announce planned at {planned}, phase {faulted} tri-stated in clock {tristated}, out of the mask "
                  f"at edge {removed}; PHASE_FAULT {phase_fault:#x}; mask {trace.changes['phmgr_mask'][-3:]}, "
                  f"bank {trace.changes['phmgr_bank'][-3:]}, hold {trace.changes['regs_bank_hold'][-4:]}, "
                  f"count {trace.changes['phmgr_count'][-3:]}")
    problems = []
    if not phase_fault >> faulted & 1:
        problems.append(f"PHASE_FAULT {phase_fault:#x} does not name phase {faulted}")
    if trace.value_at("phmgr_bank", planned) != 4:
        problems.append(f"no add announced at edge {planned}: phmgr_bank {trace.value_at('phmgr_bank', planned)}")
    if removed is None or removed > edges[0]:
        problems.append(f"phase {faulted} left the mask at edge {removed}, after the first edge 0 {edges[0]} "
                        f"after its tri-state")
    else:
        if trace.value_at("regs_bank_hold", removed - 1) != 1:
            problems.append(f"the add was no longer waiting at the removal edge {removed}, so the test did not "
                            f"reach the case")
        if trace.value_at("phmgr_count", removed) != 3 or bin(trace.value_at("phmgr_mask", removed)).count("1") != 3:
            problems.append(f"the replacement changed the count: {trace.value_at('phmgr_count', removed)}, mask "
                            f"{trace.value_at('phmgr_mask', removed):#x}")
        if trace.value_at("phmgr_bank", removed) != 3:
            problems.append(f"the waiting add was not withdrawn: phmgr_bank {trace.value_at('phmgr_bank', removed)} "
                            f"at edge {removed}")
    assert not problems, "\n".join(problems)


@cocotb.test()
async def test_fault_drop_waits_with_bank(dut):
    """DR-49: with four phases installed and all four active, a phase OCP
    removes an active phase while the set of the three-phase bank has one
    differing copy. The phase is tri-stated at once and stays off, and the
    fault drop, with no idle phase left, waits with its put-off bank switch,
    so the count and the bank land together as for any other move."""
    env, trace, image = await managed(dut, CURRENT_FOUR, installed=0x0F)
    assert env.read_net("phmgr_count") == 4, f"count {env.read_net('phmgr_count')} with four phases installed"
    clock = upset_copy_b(env, image, 2)
    faulted = 0

    def fault(env):
        env.iph_codes = [CURRENT_FAULT if phase == faulted else CURRENT_FOUR for phase in range(8)]
    env.at(clock + 1, fault)
    await env.until_clock(clock + 1)
    await env.until(lambda: not env.pwm_en >> faulted & 1, 6 * FRAME, f"tri-state of phase {faulted}")
    tristated = env.clock
    await env.until_clock(tristated + WAIT)
    warned, fault_word, phase_fault = await outcome(env)

    edges = landing_edges(env, trace, clock, 3)
    enabled_again = trace.first("pwm_en_o", tristated, lambda enable: enable >> faulted & 1)
    dut._log.info(f"copy B of bank 2 KP upset in clock {clock}, phase {faulted} tri-stated in clock {tristated}; "
                  f"announce, hold, count 3 and bank switch at {edges}, expected landing at "
                  f"{None if edges[1] is None else expected_landing(env, edges[1])}; PHASE_FAULT {phase_fault:#x}, "
                  f"FAULT {fault_word:#x}")
    problems = landing_problems(env, edges, 3)
    if not phase_fault >> faulted & 1:
        problems.append(f"PHASE_FAULT {phase_fault:#x} does not name phase {faulted}")
    if edges[0] is not None and edges[0] > edge_from(env, tristated) + FRAME:
        problems.append(f"the fault drop was staged at edge {edges[0]}, later than the second edge 0 after the "
                        f"tri-state in clock {tristated}")
    if enabled_again is not None:
        problems.append(f"pwm_en_o of the faulted phase {faulted} high again in clock {enabled_again}")
    if not warned["SCRUB"]:
        problems.append("no WARN.SCRUB for the repair")
    assert not problems, "\n".join(problems)
