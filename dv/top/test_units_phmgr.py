import random

import cocotb

from evr_env import commit
from test_loop_corners import managed, poll_status, scripted
from test_units_ref import tmr_copies
from top_checks import MAP, PhaseCheck
from twins import resolve

FRAME = MAP.const("FRAME_LEN")
STATUS = MAP.addr("STATUS")
# 5 A below the cycle-by-cycle level
SHARE_MAX = MAP.get("OCP_PHASE", "CBC", MAP.reset("OCP_PHASE")) - 40


class Currents:
    """A total current shared by the active phases, each share held below
    the phase OCP level, with per-phase codes that replace a phase's share
    while set."""

    def __init__(self, total):
        self.total = total
        self.forced = {}

    def __call__(self, env, phase):
        if phase in self.forced:
            return self.forced[phase]
        # the active phases are the ones the current converter serves, eight
        # starts a frame round-robin over them
        active = len({tag for _, tag in env.iph.starts[-8:]}) or 1
        return max(-512, min(SHARE_MAX, self.total // active))


def phase_cfg(installed=0xFF, manage=1, rotate=0):
    word = MAP.put("PHASE_CFG", "INSTALLED", installed, MAP.reset("PHASE_CFG"))
    word = MAP.put("PHASE_CFG", "MANAGE", manage, word)
    return MAP.put("PHASE_CFG", "ROTATE", rotate, word)


def counts_of(words):
    counts = []
    for word in words:
        count = MAP.get("STATUS", "COUNT", word)
        if not counts or counts[-1] != count:
            counts.append(count)
    return counts


@cocotb.test()
async def test_hysteresis_band_and_dwell(dut):
    """Totals that stay inside the band between the drop and add levels of a
    count, and totals past them, with a dwell of 30 updates: every
    presented set and command follows the model, which holds the count in
    the band and adds or drops one phase per move after the dwell."""
    currents = Currents(40)
    env, rules = await scripted(dut, managed(dwell=30), currents=[5] * 8)
    env.iph_source = currents
    words = []
    for _ in range(400):
        words.append(await env.read_ok(STATUS))
        if MAP.get("STATUS", "COUNT", words[-1]) == 1:
            break
        await env.clocks(FRAME)
    assert counts_of(words)[-1] == 1, f"counts {counts_of(words)} at 5 A"
    # totals inside the band of a count, past its add level and back
    for total in (120, 200, 260, 320, 150, 60, 20, 500, 900, 40):
        currents.total = total
        words += await poll_status(env, FRAME * 50)
    check = PhaseCheck(env)
    check.run()
    check.assert_clean()
    moves = [edge for edge, rule, _, _ in check.phase_rules if rule in ("add", "drop")]
    dut._log.info(f"counts {counts_of(words)}, moves at {moves}")
    assert len(counts_of(words)) > 3, f"the currents moved the count too little: {counts_of(words)}"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_manage_toggle_and_replacement(dut):
    """Clearing MANAGE restores every healthy phase in index order and setting
    it starts from the presented set; a phase OCP with management on removes
    the phase and an idle healthy phase takes its slot, and the count drops
    once none is idle. Every presented set follows the model."""
    currents = Currents(300)
    env, rules = await scripted(dut, managed(dwell=6), currents=[5] * 8)
    env.iph_source = currents
    limit = MAP.get("OCP_PHASE", "LIMIT", MAP.reset("OCP_PHASE"))
    await poll_status(env, FRAME * 40)
    await commit(env, [(MAP.addr("PHASE_CFG"), phase_cfg(manage=0))])
    await poll_status(env, FRAME * 10)
    await commit(env, [(MAP.addr("PHASE_CFG"), phase_cfg(manage=1))])
    await poll_status(env, FRAME * 20)
    active = MAP.get("STATUS", "MASK", await env.read_ok(STATUS))
    victims = [k for k in range(8) if active >> k & 1][:2] + [k for k in range(8) if not active >> k & 1][:1]
    for victim in victims:
        currents.forced[victim] = limit + 20
        await poll_status(env, FRAME * 8)
        currents.forced[victim] = 0
        await poll_status(env, FRAME * 12)
    await commit(env, [(MAP.addr("PHASE_CFG"), phase_cfg(manage=0))])
    await poll_status(env, FRAME * 10)
    check = PhaseCheck(env)
    check.run()
    check.assert_clean()
    faulted = await env.read_ok(MAP.addr("PHASE_FAULT"))
    assert faulted, "no phase was removed"
    rules_seen = sorted({rule for _, rule, _, _ in check.phase_rules})
    dut._log.info(f"phase faults {faulted:#x}, rules {rules_seen}")
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_random_phase_traffic(dut):
    """Random totals, dwell and rotation settings, MANAGE changes and phase
    faults on a fixed seed, with STATUS read continuously; every presented
    set and every command against the model."""
    rng = random.Random(97)
    currents = Currents(100)
    env, rules = await scripted(dut, managed(dwell=4, rotate=1, rotate_updates=40), currents=[5] * 8)
    env.iph_source = currents
    limit = MAP.get("OCP_PHASE", "LIMIT", MAP.reset("OCP_PHASE"))
    faults = 0
    words = []
    for _ in range(24):
        roll = rng.random()
        if roll < 0.2:
            timing = MAP.put("PH_TIMING", "DWELL", rng.choice((0, 1, 3, 12)), MAP.reset("PH_TIMING"))
            timing = MAP.put("PH_TIMING", "ROTATE", rng.choice((0, 5, 30)), timing)
            await commit(env, [(MAP.addr("PH_TIMING"), timing)])
        elif roll < 0.35:
            await commit(env, [(MAP.addr("PHASE_CFG"), phase_cfg(manage=rng.randrange(2), rotate=rng.randrange(2)))])
        elif roll < 0.45 and faults < 3:
            victim = rng.randrange(8)
            currents.forced[victim] = limit + 10
            faults += 1
        currents.total = rng.choice((20, 80, 200, 400, 800, 1400, 2000, 2600))
        words += await poll_status(env, FRAME * rng.randrange(10, 40))
        for victim in list(currents.forced):
            currents.forced[victim] = 0
    check = PhaseCheck(env)
    check.run()
    check.assert_clean()
    rules_seen = sorted({rule for _, rule, _, _ in check.phase_rules})
    dut._log.info(f"{len(check.status_reads)} STATUS reads, rules {rules_seen}, counts {counts_of(words)}")
    assert {"add", "drop"} <= set(rules_seen), f"rules {rules_seen}: the traffic moved the count one way only"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_phase_manager_tmr_upsets(dut):
    """Single-copy upsets in every triplicated register of the phase manager
    during a current ramp: the presented sets and commands still follow the
    model, each copy is rewritten at the next edge, and WARN.TMR is set."""
    currents = Currents(40)
    env, rules = await scripted(dut, managed(dwell=4), currents=[5] * 8)
    env.iph_source = currents
    await env.write_ok(MAP.addr("WARN"), 0xFFFFFFFF)
    tmr_bit = 1 << MAP.lsb("WARN", "TMR")
    assert await env.read_ok(MAP.addr("WARN")) & tmr_bit == 0
    registers = tmr_copies("u_phmgr.")
    assert registers, "no triplicated register found in u_phmgr"
    rng = random.Random(99)
    rewrites = []
    for index, (register, copies) in enumerate(sorted(registers.items())):
        currents.total = 40 + 300 * (index % 8)
        for _ in range(4):
            await env.clocks(rng.randrange(2, FRAME))
            victim = rng.randrange(3)
            name, width = copies[victim]
            handle = resolve(dut, name)
            others = [resolve(dut, copies[k][0]) for k in range(3) if k != victim]
            flip = 1 << rng.randrange(width)

            def deposit(env, handle=handle, flip=flip):
                handle.value = int(handle.value) ^ flip
            env.at(env.clock + 1, deposit)
            await env.clocks(2)
            rewrites.append((name, int(handle.value), int(others[0].value), int(others[1].value)))
        await poll_status(env, FRAME * 4)
    for name, seen, first, second in rewrites:
        assert first == second == seen, f"{name} holds {seen:#x} a clock after the upset, the others {first:#x}"
    assert await env.read_ok(MAP.addr("WARN")) & tmr_bit, "no WARN.TMR after the upsets"
    # WARN is not among the reads that the check predicts
    check = PhaseCheck(env)
    check.run()
    check.assert_clean()
    dut._log.info(f"{len(rewrites)} upsets in {len(registers)} registers")


@cocotb.test()
@cocotb.parametrize(case=((600, 3, 1), (330, 2, 0)))
async def test_replacement_takes_the_slot_offset(dut, case):
    """At three active phases a phase OCP on the phase in the middle slot,
    and at two on the phase in slot 0, brings in an idle phase in that slot:
    the presented set follows the model, and phmgr_offset gives every active
    phase the offset of its slot in the model."""
    total, count, slot = case
    currents = Currents(total)
    env, rules = await scripted(dut, managed(dwell=4), currents=[5] * 8)
    env.iph_source = currents
    limit = MAP.get("OCP_PHASE", "LIMIT", MAP.reset("OCP_PHASE"))
    period = MAP.get("PWM_PERIOD", "PWM_PERIOD", MAP.reset("PWM_PERIOD"))
    for _ in range(600):
        if MAP.get("STATUS", "COUNT", await env.read_ok(STATUS)) == count:
            break
        await env.clocks(FRAME)
    words = await poll_status(env, FRAME * 30)
    check = PhaseCheck(env)
    check.run()
    check.assert_clean()
    slots = list(check.model.phmgr.slots)
    assert len(slots) == count, f"slots {slots} before the fault, counts {counts_of(words)}"
    victim = slots[slot]
    currents.forced[victim] = limit + 20
    await poll_status(env, FRAME * 8)
    await poll_status(env, FRAME * 30)
    check = PhaseCheck(env)
    check.run()
    check.assert_clean()
    offsets = check.model.phmgr.offsets(period)
    dut._log.info(f"slots {slots} before, {check.model.phmgr.slots} after the fault of phase {victim}, offsets {offsets}")
    assert victim not in offsets and len(offsets) == count, f"offsets {offsets} after the fault of phase {victim}"
    assert check.model.phmgr.slots[slot] != victim
    # the slot offsets that the phase manager presents to the PWM, 9 bits a phase
    word = int(dut.phmgr_offset.value)
    presented = {phase: word >> (9 * phase) & 0x1FF for phase in offsets}
    assert presented == offsets, f"phmgr_offset {presented}, the model's slot offsets {offsets}"
    assert not rules.findings, "\n".join(rules.findings[:10])


TIMER_MAX = 65535
# the bound checker counts the dwell on its own, so a deposit into the dwell
# count goes into that count too
CHECKER_DWELL = "u_phmgr.u_phmgr_chk.dwell_seen"


def deposit_all_copies(env, dut, copies, value, also=()):
    """Writes one value into the three copies of a triplicated register in the
    drive phase of the next clock, so the vote sees no mismatch."""
    handles = [resolve(dut, name) for name, _ in copies] + [resolve(dut, name) for name in also]

    def deposit(env):
        for handle in handles:
            handle.value = value
    env.at(env.clock + 1, deposit)


def preset_model(check, clock, **values):
    """Sets the model's phase-manager state to the deposited values before the
    first update whose edge 0 comes after the deposit clock."""
    model = check.model
    update = model.update
    pending = [True]

    def preset_update(*args, edge=None, **kwargs):
        if pending and edge is not None and edge > clock:
            for name, value in values.items():
                setattr(model.phmgr, name, value)
            pending.clear()
        return update(*args, edge=edge, **kwargs)
    model.update = preset_update


def copy_values(dut, copies):
    return [int(resolve(dut, name).value) for name, _ in copies]


async def settle_at_one_phase(dut, rotate):
    currents = Currents(40)
    env, rules = await scripted(dut, managed(dwell=4, rotate=rotate, rotate_updates=40), currents=[5] * 8)
    env.iph_source = currents
    for _ in range(400):
        if MAP.get("STATUS", "COUNT", await env.read_ok(STATUS)) == 1:
            break
        await env.clocks(FRAME)
    await poll_status(env, FRAME * 10)
    return env, rules, currents


async def mid_frame(env):
    """The clock halfway between two edges 0."""
    await env.until_clock(env.updates[-1] + FRAME // 2)
    while env.clock - env.updates[-1] != FRAME // 2:
        await env.clocks(1)
    return env.clock + 1


@cocotb.test()
async def test_dwell_count_saturates(dut):
    """With PH_TIMING.DWELL at 65535 the dwell count is loaded a few updates
    below its top and held at one phase inside the band, so it saturates at
    65535 for several updates. An add wanted after that is made at once, as
    in the model, where a count that wrapped to 0 would hold it back."""
    env, rules, currents = await settle_at_one_phase(dut, rotate=0)
    timing = MAP.put("PH_TIMING", "DWELL", TIMER_MAX, MAP.reset("PH_TIMING"))
    await commit(env, [(MAP.addr("PH_TIMING"), timing)])
    await poll_status(env, FRAME * 4)
    dwell = tmr_copies("u_phmgr.")["u_phmgr.u_dwell"]
    clock = await mid_frame(env)
    deposit_all_copies(env, dut, dwell, TIMER_MAX - 3, also=[CHECKER_DWELL])
    await poll_status(env, FRAME * 12)
    held = copy_values(dut, dwell)
    assert held == [TIMER_MAX] * 3, f"dwell copies {held} eight updates after reaching {TIMER_MAX}"
    assert MAP.get("STATUS", "COUNT", await env.read_ok(STATUS)) == 1
    currents.total = 400
    words = await poll_status(env, FRAME * 40)
    check = PhaseCheck(env)
    preset_model(check, clock, dwell=TIMER_MAX - 3)
    check.run()
    check.assert_clean()
    adds = [edge for edge, rule, _, _ in check.phase_rules if rule == "add" and edge > clock]
    dut._log.info(f"counts {counts_of(words)}, adds after the deposit at {adds}")
    assert counts_of(words)[-1] == 2 and len(adds) == 1, f"counts {counts_of(words)}, adds {adds}"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_rotation_timer_saturates(dut):
    """With PH_TIMING.ROTATE at 65535 the rotation timer is loaded a few
    updates below its top while an add is wanted and the dwell of 65535
    holds it back, so the rotation waits and the timer saturates. Once the
    current falls back into the band the rotation is made at the first
    edge 0 that allows it, as in the model, where a timer that wrapped to 0
    would not be due."""
    env, rules, currents = await settle_at_one_phase(dut, rotate=1)
    timing = MAP.put("PH_TIMING", "DWELL", TIMER_MAX, MAP.reset("PH_TIMING"))
    timing = MAP.put("PH_TIMING", "ROTATE", TIMER_MAX, timing)
    await commit(env, [(MAP.addr("PH_TIMING"), timing)])
    currents.total = 400
    await poll_status(env, FRAME * 40)
    copies = tmr_copies("u_phmgr.")
    timer = copies["u_phmgr.u_timer"]
    clock = await mid_frame(env)
    deposit_all_copies(env, dut, timer, TIMER_MAX - 3)
    await poll_status(env, FRAME * 12)
    held = copy_values(dut, timer)
    assert held == [TIMER_MAX] * 3, f"rotation timer copies {held} eight updates after reaching {TIMER_MAX}"
    mask_before = MAP.get("STATUS", "MASK", await env.read_ok(STATUS))
    currents.total = 40
    words = await poll_status(env, FRAME * 40)
    check = PhaseCheck(env)
    preset_model(check, clock, rotate_timer=TIMER_MAX - 3)
    check.run()
    check.assert_clean()
    rotations = [(edge, mask) for edge, rule, mask, _ in check.phase_rules if rule == "rotate" and edge > clock]
    dut._log.info(f"mask {mask_before:#04x} before the fall, rotations after the deposit {rotations}")
    assert len(rotations) == 1 and rotations[0][1] != mask_before, f"rotations {rotations}"
    assert counts_of(words) == [1], f"counts {counts_of(words)}"
    assert not rules.findings, "\n".join(rules.findings[:10])


@cocotb.test()
async def test_two_copies_outvote_the_third(dut):
    """Copies 0 and 1 of the rotation timer take one value while copy 2
    keeps its own. The per-bit vote follows the two, so the difference is
    not masked: copy 2 is rewritten to their value at the next edge,
    WARN.TMR is set, and the rotation comes when the model, loaded with that
    value, makes it."""
    env, rules, currents = await settle_at_one_phase(dut, rotate=1)
    timing = MAP.put("PH_TIMING", "ROTATE", 300, MAP.reset("PH_TIMING"))
    await commit(env, [(MAP.addr("PH_TIMING"), timing)])
    await poll_status(env, FRAME * 4)
    await env.write_ok(MAP.addr("WARN"), 0xFFFFFFFF)
    tmr_bit = 1 << MAP.lsb("WARN", "TMR")
    assert await env.read_ok(MAP.addr("WARN")) & tmr_bit == 0
    timer = tmr_copies("u_phmgr.")["u_phmgr.u_timer"]
    clock = await mid_frame(env)
    value = 290
    deposit_all_copies(env, dut, timer[:2], value)
    await env.clocks(2)
    rewritten = copy_values(dut, timer)
    words = await poll_status(env, FRAME * 40)
    warn = await env.read_ok(MAP.addr("WARN"))
    check = PhaseCheck(env)
    preset_model(check, clock, rotate_timer=value)
    check.run()
    check.assert_clean()
    rotations = [edge for edge, rule, _, _ in check.phase_rules if rule == "rotate" and edge > clock]
    dut._log.info(f"copies {rewritten} after the deposit, rotations at {rotations}, WARN {warn:#x}")
    assert rewritten == [value] * 3, f"timer copies {rewritten} a clock after copies 0 and 1 took {value}"
    assert warn & tmr_bit, f"no WARN.TMR after the difference: {warn:#x}"
    assert rotations and rotations[0] < clock + FRAME * 36, f"rotations {rotations} after the deposit at {clock}"
    assert counts_of(words) == [1], f"counts {counts_of(words)}"
    assert not rules.findings, "\n".join(rules.findings[:10])
