import cocotb

import supervisor_model
from evr_env import MAX_SLEW, Env, bring_up
from test_rpr_cfg import ERROR_PATTERN, copy_handle, counters, landings, quiet_adc, warn_bits

FRAME = 16
SHADOW_WARN = ("VIOLATION", "REJECT", "ROLLBACK")

# longest put-off switch with one upset, in updates, default and minimal
# build ("Applied registers")
LONGEST_WAIT = {True: 12, False: 9}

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


def upset_copy_b(env, image, bank, lead=4):
    """Copy B of KP, the first word of the bank set, is upset in the clock
    after the scrubber has read it, so that the next pass is the one that
    finds it. The clock of the deposit and the edge of the rewrite."""
    scrubber = supervisor_model.Scrubber(image, landings(env)[-1])
    number, index = image.locate(env.map.bank_addr(bank, "KP"))
    pass_number = 0
    while scrubber.read_edge(number, index, pass_number) < env.clock + lead:
        pass_number += 1
    clock = scrubber.read_edge(number, index, pass_number) + 1
    _, rewrite = scrubber.first_catch(number, index, clock + 1)
    handle = copy_handle(env.dut, number, index, "b")
    good = image.copy_b[number][index]

    def deposit(env):
        handle.value = good ^ 0x400
    env.at(clock, deposit)
    return clock, rewrite


def edge_from(env, clock):
    """The first update edge at or after the clock, at the fixed frame."""
    edge = env.updates[-1]
    while edge < clock:
        edge += FRAME
    return edge


def expected_landing(env, rewrite):
    """The edge 0 after the first edge 2 that sees the repaired set."""
    edges = [edge for edge in env.updates if edge + 2 > rewrite]
    return edges[1] if len(edges) > 1 else None


def landing_edges(env, trace, clock, count):
    """Edges of the count change and of the bank switch after the clock: the
    bank switch is the edge 0 after the rise of regs_recompute."""
    moved = trace.first("phmgr_count", clock, lambda value: value == count)
    announced = trace.first("phmgr_bank", clock, lambda value: value == count)
    recompute = trace.first("regs_recompute", clock, lambda value: value == 1)
    switched = None
    if recompute is not None:
        switched = next((edge for edge in env.updates if edge > recompute), None)
    held = trace.first("regs_bank_hold", clock, lambda value: value == 1)
    return moved, announced, switched, held


async def move_with_upset(dut, start_current, start_count, bank, count, stimulus):
    env, trace, image = await managed(dut, start_current)
    m = env.map
    settled = env.read_net("phmgr_count")
    assert settled == start_count, f"count {settled} before the move to {count}, not {start_count}"
    before = await counters(env)
    clock, rewrite = upset_copy_b(env, image, bank, lead=3 * FRAME)

    # the move is announced at the first edge 0 after the deposit, so its edge
    # 2 is put off just after the scrubber read the word, which gives the
    # longest wait; the current is seen at the second edge 0 after it changes
    planned = edge_from(env, clock)
    env.at(planned - 2 * FRAME - 1, stimulus)
    await env.until_clock(rewrite + (LONGEST_WAIT[env.has_rpr] + 4) * FRAME)
    after = await counters(env)
    warned = await warn_bits(env, SHADOW_WARN + ("SCRUB",))
    fault = await env.read_ok(m.addr("FAULT"))

    moved, announced, switched, held = landing_edges(env, trace, min(clock, planned) - 1, count)
    expected = expected_landing(env, rewrite)
    dut._log.info(f"copy B of bank {bank} KP upset in clock {clock}, rewrite at edge {rewrite}; announce at "
                  f"{announced} (planned {planned}), bank hold from {held}, count {count} at edge {moved}, bank switch at edge "
                  f"{switched}, expected landing at edge {expected}, "
                  f"{None if None in (moved, announced) else (moved - announced) // FRAME - 1} updates late")
    problems = []
    if announced is None or held is None or not announced < held < rewrite:
        problems.append(f"the move was not announced and held before the rewrite: announce {announced}, "
                        f"hold {held}, rewrite {rewrite}")
    if moved is None or moved != switched:
        problems.append(f"count {count} at edge {moved} and bank switch at edge {switched}, not on one update")
    if moved != expected:
        problems.append(f"count {count} at edge {moved}, expected at the edge 0 {expected} after the first edge 2 "
                        f"that sees the set rewritten at edge {rewrite}")
    if announced is not None and moved is not None and moved - announced > (LONGEST_WAIT[env.has_rpr] + 1) * FRAME:
        problems.append(f"the move landed {(moved - announced) // FRAME} updates after its announce, against at "
                        f"most {LONGEST_WAIT[env.has_rpr] + 1}")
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
    upset just after the scrubber read it and just before the edge 2 of an
    add. The add waits with its put-off bank switch, and the count and the
    bank change together at the edge 0 after the first edge 2 that sees the
    repaired set, at most the longest wait of the build late, with no shadow
    warning."""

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
async def test_fault_removal_not_delayed(dut):
    """DR-49: while an add waits for its put-off bank switch, a phase OCP on an
    active phase tri-states it at once, and the next edge 0 withdraws the
    waiting add and replaces the phase in its slot, long before the repair,
    with the count and the bank kept."""
    env, trace, image = await managed(dut, CURRENT_THREE)
    m = env.map
    assert env.read_net("phmgr_count") == 3, f"count {env.read_net('phmgr_count')} before the add"
    active = mask_phases(env.read_net("phmgr_mask"))
    clock, rewrite = upset_copy_b(env, image, 3)

    def more_current(env):
        env.iph_codes = [CURRENT_ADD if phase in active else 0 for phase in range(8)]
    env.at(clock + 1, more_current)
    await env.until(lambda: env.read_net("regs_bank_hold") == 1, 12 * FRAME, "bank hold after the add")
    hold_seen = env.clock
    faulted = active[0]
    env.iph_codes = [CURRENT_FAULT if phase == faulted else code for phase, code in enumerate(env.iph_codes)]
    await env.until(lambda: not env.pwm_en >> faulted & 1, 6 * FRAME, f"tri-state of phase {faulted}")
    tristated = env.clock
    await env.clocks(4 * FRAME)
    phase_fault = await env.read_ok(m.addr("PHASE_FAULT"))
    await env.until_clock(rewrite + (LONGEST_WAIT[env.has_rpr] + 4) * FRAME)

    removed = trace.first("phmgr_mask", hold_seen, lambda mask: not mask >> faulted & 1)
    edges = [edge for edge in env.updates if edge > tristated]
    dut._log.info(f"hold seen in clock {hold_seen}, phase {faulted} tri-stated in clock {tristated}, out of the "
                  f"mask at edge {removed}, edges after the fault {edges[:3]}, rewrite at edge {rewrite}; "
                  f"PHASE_FAULT {phase_fault:#x}; mask changes {trace.changes['phmgr_mask'][-4:]}, bank changes "
                  f"{trace.changes['phmgr_bank'][-4:]}, count changes {trace.changes['phmgr_count'][-4:]}")
    problems = []
    if not phase_fault >> faulted & 1:
        problems.append(f"PHASE_FAULT {phase_fault:#x} does not name phase {faulted}")
    if trace.value_at("regs_bank_hold", tristated) != 1:
        problems.append(f"the bank hold had ended when phase {faulted} was tri-stated in clock {tristated}")
    if removed is None or removed > edges[0]:
        problems.append(f"phase {faulted} left the mask at edge {removed}, after the first edge 0 {edges[0]} "
                        f"after its tri-state")
    elif trace.value_at("phmgr_count", removed) != 3 or bin(trace.value_at("phmgr_mask", removed)).count("1") != 3:
        problems.append(f"the replacement changed the count: {trace.value_at('phmgr_count', removed)}, mask "
                        f"{trace.value_at('phmgr_mask', removed):#x}")
    if removed is not None and trace.value_at("phmgr_bank", removed) != 3:
        problems.append(f"the waiting add was not withdrawn: phmgr_bank {trace.value_at('phmgr_bank', removed)} at "
                        f"edge {removed}")
    assert not problems, "\n".join(problems)


@cocotb.test()
async def test_fault_drop_not_delayed(dut):
    """DR-49: with four phases installed and all four active, the set of the
    three-phase bank has one differing copy when a phase OCP removes an
    active phase. No idle phase is left, so the count falls to three at the
    second edge 0 after the fault, while the put-off bank switch follows on
    its own at the edge 0 after the first edge 2 that sees the repaired set."""
    env, trace, image = await managed(dut, CURRENT_FOUR, installed=0x0F)
    m = env.map
    assert env.read_net("phmgr_count") == 4, f"count {env.read_net('phmgr_count')} with four phases installed"
    clock, rewrite = upset_copy_b(env, image, 2)
    faulted = 0

    def fault(env):
        env.iph_codes = [CURRENT_FAULT if phase == faulted else CURRENT_FOUR for phase in range(8)]
    env.at(clock + 1, fault)
    await env.until_clock(clock + 1)
    await env.until(lambda: not env.pwm_en >> faulted & 1, 6 * FRAME, f"tri-state of phase {faulted}")
    tristated = env.clock
    await env.until_clock(rewrite + (LONGEST_WAIT[env.has_rpr] + 4) * FRAME)
    phase_fault = await env.read_ok(m.addr("PHASE_FAULT"))
    fault_word = await env.read_ok(m.addr("FAULT"))

    moved, announced, switched, held = landing_edges(env, trace, clock, 3)
    expected = expected_landing(env, rewrite)
    edges = [edge for edge in env.updates if edge > tristated]
    dut._log.info(f"phase {faulted} tri-stated in clock {tristated}, count 3 at edge {moved}, announce at "
                  f"{announced}, hold from {held}, bank switch at edge {switched}, expected switch at {expected}, "
                  f"rewrite at edge {rewrite}; PHASE_FAULT {phase_fault:#x}, FAULT {fault_word:#x}")
    problems = []
    if not phase_fault >> faulted & 1:
        problems.append(f"PHASE_FAULT {phase_fault:#x} does not name phase {faulted}")
    if moved is None or moved > edges[1]:
        problems.append(f"count 3 at edge {moved}, after the second edge 0 {edges[1]} after the tri-state")
    elif trace.value_at("phmgr_mask", moved) >> faulted & 1:
        problems.append(f"phase {faulted} still in the mask {trace.value_at('phmgr_mask', moved):#x} at edge {moved}")
    if held is None or held > moved:
        problems.append(f"no bank hold before the count fell: hold from {held}, count 3 at edge {moved}")
    if switched != expected:
        problems.append(f"bank switch at edge {switched}, expected at the edge 0 {expected} after the first edge 2 "
                        f"that sees the set rewritten at edge {rewrite}")
    assert not problems, "\n".join(problems)
