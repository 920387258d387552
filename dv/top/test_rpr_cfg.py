import re

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import evr_model
import supervisor_model
from evr_env import MAX_SLEW, Env, bring_up, read_int
from test_loop_corners import managed
from test_loop_corners import scripted as scripted_phases
from test_transient import load_step_run
from test_units_phmgr import Currents
from top_checks import MAP, PhaseCheck

BENCH = "rpr_cfg"

FRAME = 16
ACTIVE_BANK = 7
QUIET_ADC = ("ADC_CFG", "XCHK_TOL", 255)
ERROR_PATTERN = [30, -10, 25, -5, 40, 0, 12, -12, 60, -40]
SHADOW_WARN = ("VIOLATION", "REJECT", "ROLLBACK", "STATE")

# applied words that the main and both shadow channels read, with the sign
# or top bit and a second high bit, as the configuration section names them
# (bit n is the n-th defined bit of the word)
SHARED_WORDS = [
    ("DUTY_LIMIT", "g_global[7].g_voted.u_applied", (31, 15)),
    ("FF", "g_global[8].g_voted.u_applied", (9, 10)),
    ("INTEG_START", "g_global[22].g_voted.u_applied", (17, 16)),
    ("IMAX", "g_applied[5].g_voted.u_applied", (17, 16)),
    ("IMAX next", "g_applied[5].g_voted.u_next", (17, 16)),
    ("IMIN", "g_applied[6].g_voted.u_applied", (17, 16)),
    ("IMIN next", "g_applied[6].g_voted.u_next", (17, 16)),
    ("UMAX", "g_applied[7].g_voted.u_applied", (15, 14)),
    ("UMAX next", "g_applied[7].g_voted.u_next", (15, 14)),
    ("UMIN", "g_applied[8].g_voted.u_applied", (15, 14)),
    ("UMIN next", "g_applied[8].g_voted.u_next", (15, 14)),
]

# phase currents (codes per phase) that settle the managed count at four and
# then, after a short dip, hold it at three
CURRENT_FOUR = 170
CURRENT_DIP = 50
CURRENT_THREE = 150


def handle_at(scope, path):
    for part in path.split("."):
        match = re.fullmatch(r"(\w+)\[(\d+)\]", part)
        scope = getattr(scope, match.group(1))[int(match.group(2))] if match else getattr(scope, part)
    return scope


def config_scope(dut):
    return dut.u_regs.u_cfg


def copy_handle(dut, number, index, copy):
    if number == 0:
        word = config_scope(dut).g_global[index].u_word
    else:
        word = config_scope(dut).g_set[number - 1].g_word[index].u_word
    return (word.u_copy_a if copy == "a" else word.u_copy_b).q


def quiet_adc(env):
    register, name, value = QUIET_ADC
    return [(env.map.addr(register), env.map.put(register, name, value, env.map.reset(register)))]


async def scripted(dut, writes=()):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    await env.start()
    await env.release_resets()
    await bring_up(env, quiet_adc(env) + list(writes))
    await env.write_ok(env.map.addr("WARN"), (1 << 20) - 1)
    return env


def landings(env):
    """Edges at which the recorded COMMIT writes landed or were judged."""
    address = env.map.addr("COMMIT")
    edges = []
    for transfer in env.apb.log:
        if transfer.write and transfer.address == address and transfer.data & 1 and transfer.pslverr == 0:
            later = [edge for edge in env.updates if edge > transfer.edge]
            if later and later[0] not in edges:
                edges.append(later[0])
    return edges


async def warn_bits(env, names):
    word = await env.read_ok(env.map.addr("WARN"))
    return {name: env.map.get("WARN", name, word) for name in names}


async def counters(env):
    return {name: await env.read_ok(env.map.addr(name)) for name in ("VIOLATIONS", "REJECTIONS", "ROLLBACKS")}


def next_edge0(env, after):
    """The first update edge after the given clock, at the fixed frame."""
    edge = env.updates[-1]
    while edge <= after:
        edge += FRAME
    return edge


@cocotb.test()
async def test_shared_word_upsets_masked(dut):
    """DR-25: a deposit into the sign or top bit and into a second high bit of
    one copy of every applied and next word that the main compensator and the
    shadow channels both read (DUTY_LIMIT, FF, INTEG_START, and IMAX, IMIN,
    UMAX and UMIN of the bank) is masked by the vote: every main and voted
    command equals the model's, which never sees the upsets, no shadow
    warning is raised within two updates or later, and WARN.TMR records the
    differing copies."""
    env = await scripted(dut)
    m = env.map
    env.err_script.extend(ERROR_PATTERN * 40)
    scope = config_scope(dut)
    start = env.clock
    made = []
    copy_number = 0
    for name, path, bits in SHARED_WORDS:
        for bit in bits:
            edge = next_edge0(env, env.clock + 2)
            # an applied word loads at edge 0 and a next word at edge 2
            clock = edge + (5 if "next" in name else 0)
            copy = f"u_copy{copy_number % 3}"
            copy_number += 1
            handle = handle_at(scope, f"{path}.{copy}.q")

            def deposit(env, handle=handle, bit=bit, name=name, copy=copy):
                value = read_int(handle)
                if value is not None:
                    handle.value = value ^ (1 << bit)
                made.append((name, copy, bit, env.clock, value))
            env.at(clock, deposit)
            await env.until_clock(clock + 3 * FRAME)
    await env.clocks(4 * FRAME)
    assert len(made) == 2 * len(SHARED_WORDS), f"{len(made)} deposits made"
    unknown = [entry for entry in made if entry[4] is None]
    assert not unknown, f"copies unknown at their deposit: {unknown}"
    warned = await warn_bits(env, SHADOW_WARN + ("TMR",))
    fault = await env.read_ok(m.addr("FAULT"))
    dut._log.info(f"deposits (word, copy, bit, clock, value before): {made}")
    dut._log.info(f"WARN after the deposits: {warned}")

    check = PhaseCheck(env)
    check.run()
    check.assert_clean()
    checked = [result[0][0] for result in check.results if result[1] and result[0][0] >= start]
    assert checked and checked[-1] > made[-1][3] + 2 * FRAME, "the loop check ends before the last deposit"
    assert not any(warned[name] for name in SHADOW_WARN), f"shadow warnings after masked upsets: {warned}"
    assert warned["TMR"], f"no WARN.TMR after upsets of single copies: {warned}"
    assert fault == 0, f"FAULT {fault:#x}"


@cocotb.test()
async def test_bank_switch_waits_for_repair(dut):
    """DR-26 and DR-49: with the phase manager on, a drop from four phases to
    three is announced while copy B of KP of the three-phase bank differs
    from copy A. The switch is put off as a whole until the scrubber has
    rewritten copy B, and is then made with the recompute, so the main and
    the shadow always use one set. The drop waits with its switch, so the
    count and the bank change on the same update. Every command equals the
    model's and no shadow warning is raised."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    env.iph_codes = [CURRENT_FOUR] * 8
    await env.start()
    await env.release_resets()
    m = env.map
    target_bank = 2
    kp_other = m.reset(f"BANK{target_bank}_KP") * 3 // 2
    phase_cfg = m.put("PHASE_CFG", "MANAGE", 1, m.reset("PHASE_CFG"))
    timing = m.put("PH_TIMING", "DWELL", 4, m.reset("PH_TIMING"))
    writes = quiet_adc(env) + [(m.addr("PHASE_CFG"), phase_cfg), (m.addr("PH_TIMING"), timing),
                               (m.bank_addr(target_bank, "KP"), kp_other)]
    await bring_up(env, writes)
    env.err_script.extend(ERROR_PATTERN * 80)
    await env.clocks(200 * FRAME)
    status = await env.read_ok(m.addr("STATUS"))
    assert m.get("STATUS", "COUNT", status) == 4, f"count {m.get('STATUS', 'COUNT', status)} before the drop"

    image = supervisor_model.ConfigImage(env.has_rpr, env.has_tre)
    image.commit([(m.addr("SS_SLEW"), MAX_SLEW)] + writes)
    scrubber = supervisor_model.Scrubber(image, landings(env)[-1])
    number, index = image.locate(m.bank_addr(target_bank, "KP"))
    good = image.copy_b[number][index]

    # just after the scrubber's read of the word, so its next read is a pass away
    pass_number = 0
    while scrubber.read_edge(number, index, pass_number) < env.clock + 4:
        pass_number += 1
    clock = scrubber.read_edge(number, index, pass_number) + 1
    _, unrestarted = scrubber.first_catch(number, index, clock + 1)
    handle = copy_handle(dut, number, index, "b")

    def deposit(env):
        handle.value = good ^ 0x400

    def dip(env):
        env.iph_codes = [CURRENT_DIP] * 8

    def hold(env):
        env.iph_codes = [CURRENT_THREE] * 8
    # scrub repairs from the deposit on
    repairs = []

    def watch(env, now):
        if now >= clock and read_int(dut.regs_scrub_repair):
            repairs.append(now)
    env.hooks.append(watch)
    env.at(clock, deposit)
    env.at(clock + 1, dip)
    env.at(clock + 1 + 3 * FRAME, hold)
    await env.until_clock(unrestarted + 20 * FRAME)
    after = await counters(env)
    status = await env.read_ok(m.addr("STATUS"))

    model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre)
    model.run_at = env.run_at
    # the copies differ from the edge after the deposit, and the compare at
    # the rewrite edge still sees them differ. The phase-manager model moves
    # the repair to the restarted pass itself
    model.regs.differing = [(number, clock + 1, unrestarted + 1)]
    check = PhaseCheck(env, model)
    selects = []
    original = model.update

    def update(e, run_before, run_compute=None, edge=None):
        duty = original(e, run_before, run_compute, edge)
        selects.append((edge, model.phmgr.count, model.regs.bank_select, model.phmgr.bank,
                        model.held_set if model.bank_hold else None))
        return duty
    model.update = update
    check.run()
    check.assert_clean()

    # repair edge from the scrubber with the pass restarted at each put-off edge 2
    for edge, _, _, _, held in selects:
        if edge > clock:
            scrubber.edge2(edge + 2, None if held is None else 1 + held)
    _, verdict_edge = scrubber.first_catch(number, index, clock + 1)
    put_off = [edge + 2 for edge, _, _, _, held in selects if edge > clock and held is not None]
    dut._log.info(f"copy B of bank {target_bank} KP upset in clock {clock}, put off at edge 2 {put_off[:1]}, "
                  f"repair at edge {verdict_edge} ({unrestarted} without the restart); "
                  f"counts {after}, STATUS {status:#x}")
    assert model.regs.differing == [(number, clock + 1, verdict_edge + 1)], (
        f"repair at edge {verdict_edge} against {model.regs.differing} in the phase-manager model")
    assert repairs == [verdict_edge - 1], f"scrub repair pulses in clocks {repairs}, edge {verdict_edge} expected"
    announced = [edge for edge, _, _, select, _ in selects if edge > clock and select == 3]
    moved = [edge for edge, count, _, _, _ in selects if edge > clock and count == 3]
    switched = [edge for edge, _, bank, _, _ in selects if edge > clock and bank == target_bank]
    assert moved and switched, f"no drop to three phases or no switch to bank {target_bank}: {selects[-5:]}"
    assert announced[0] < verdict_edge < switched[0], (
        f"drop announced at edge {announced[0]}, repair at edge {verdict_edge}, switch at edge {switched[0]}: "
        f"the test did not hold a switch")
    making = min(edge for edge, _, _, _, _ in selects if edge + 2 > verdict_edge)
    landing = min(edge for edge, _, _, _, _ in selects if edge > making)
    assert switched[0] == landing, (
        f"switch at edge {switched[0]}, where the first edge 2 after the repair at edge {verdict_edge} "
        f"gives edge {landing}")
    assert moved[0] == switched[0], f"drop at edge {moved[0]} and switch at edge {switched[0]}"
    assert m.get("STATUS", "COUNT", status) == 3
    assert not any(after.values()), f"shadow counts {after}"
    warned = await warn_bits(env, SHADOW_WARN)
    assert not any(warned.values()), f"shadow warnings {warned}"


@cocotb.test()
async def test_shadow_upset_refuses_commit(dut):
    """DR-28: an upset in the shadow VID word while a write to KP waits for
    its commit fails the parity check at the landing edge. The commit is
    refused: COMMIT.PENDING clears, WARN.CFG_ERR sets, no copy, signature or
    applied word changes, no scrub repair follows, and the shadow set reads
    the active set again. Written again, the same change commits."""
    env = await scripted(dut)
    m = env.map
    env.err_script.extend(ERROR_PATTERN * 60)
    kp_address = m.bank_addr(ACTIVE_BANK, "KP")
    kp_old = m.reset(f"BANK{ACTIVE_BANK}_KP")
    kp_new = kp_old * 5 // 4
    repairs = await env.read_ok(m.addr("SCRUB_REPAIRS"))
    await env.clocks(4 * FRAME)

    await env.write_ok(kp_address, kp_new)
    image = supervisor_model.ConfigImage(env.has_rpr, env.has_tre)
    number, index = image.locate(m.addr("VID"))
    handle = config_scope(dut).g_global[index].u_word.g_shadow.shadow_q
    deposit_clock = env.clock + 3

    def deposit(env):
        handle.value = read_int(handle) ^ 0x8
    env.at(deposit_clock, deposit)
    await env.until_clock(deposit_clock + 2 * FRAME)
    await env.write_ok(m.addr("COMMIT"), 1)
    pending = None
    for _ in range(40):
        pending = await env.read_ok(m.addr("COMMIT"))
        if pending == 0:
            break
    assert pending == 0, "COMMIT.PENDING still set"
    judged = landings(env)[-1]
    await env.clocks(4 * FRAME)
    kp_read = await env.read_ok(kp_address)
    vid_read = await env.read_ok(m.addr("VID"))
    refused = await warn_bits(env, ("CFG_ERR", "SCRUB"))
    fault = await env.read_ok(m.addr("FAULT"))
    await env.clocks(12 * FRAME)
    repairs_after = await env.read_ok(m.addr("SCRUB_REPAIRS"))

    # written again, it commits
    await env.write_ok(m.addr("WARN"), (1 << 20) - 1)
    await env.write_ok(kp_address, kp_new)
    await env.write_ok(m.addr("COMMIT"), 1)
    for _ in range(40):
        if await env.read_ok(m.addr("COMMIT")) == 0:
            break
    await env.clocks(4 * FRAME)
    accepted = await warn_bits(env, ("CFG_ERR",))
    kp_final = await env.read_ok(kp_address)
    dut._log.info(f"shadow VID upset in clock {deposit_clock}, commit judged at edge {judged}; "
                  f"WARN {refused}, KP read {kp_read} then {kp_final}")

    model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre)
    model.run_at = env.run_at
    check = PhaseCheck(env, model)
    original = check._transfer
    marked = []

    def transfer(payload, edge):
        # the shadow set holds the upset from the deposit to the judged landing
        if not marked and edge > deposit_clock:
            model.regs.parity_error = True
            marked.append(edge)
        original(payload, edge)
    check._transfer = transfer
    check.run()
    check.assert_clean()
    assert model.regs.refused == ["parity"], f"the model refused {model.regs.refused}"
    assert refused["CFG_ERR"] == 1, f"no WARN.CFG_ERR after the refused commit: {refused}"
    assert kp_read == kp_old and vid_read == m.reset("VID"), (
        f"shadow KP {kp_read} and VID {vid_read} after the refusal, active {kp_old} and {m.reset('VID')}")
    assert refused["SCRUB"] == 0 and repairs_after == repairs, f"scrub repairs {repairs} to {repairs_after}"
    assert fault == 0, f"FAULT {fault:#x}"
    assert kp_final == kp_new and accepted["CFG_ERR"] == 0, f"KP {kp_final} after the second commit, {accepted}"


@cocotb.test()
async def test_load_step_with_put_off_bank(dut):
    """The step from one phase, with copy B of KP of bank 7 upset in the clock
    after the all-in announce, so the switch to bank 7 is put off. From
    "Transient events and DVID", "Applied registers" and "Scrub": the scrub
    pass restarts at bank 7 and rewrites the copy 17 clocks after the put-off
    edge 2, and the eight phases and bank 7 land on one update, at most three
    updates after the announce (one plus the two of the wait). The step stays
    within 45 mV and 1% after 30 us."""
    names = ("phmgr_count", "phmgr_bank", "regs_bank_hold")
    events = []
    marks = {}
    word = dut.u_regs.u_cfg.g_set[7].g_word[0].u_word

    async def watch():
        clock = 0
        while True:
            await RisingEdge(dut.clk)
            clock += 1
            if marks.get("announce") == clock - 1:
                # the clock after the announce edge, so edge 2 finds the copies differing
                word.u_copy_b.q.value = int(word.u_copy_b.q.value) ^ 0x400
                marks["upset"] = clock
            await ReadOnly()
            values = {n: int(getattr(dut, n).value) for n in names}
            values["differ"] = int(word.u_copy_a.q.value != word.u_copy_b.q.value)
            events.append((clock, values, int(dut.u_regs.u_cfg.applied_set_q.value)))
            if "announce" not in marks and values["phmgr_bank"] == 8:
                marks["announce"] = clock

    async def start_watch(rig):
        cocotb.start_soon(watch())

    figures = await load_step_run(dut, "load_step_put_off", manage=1, before_step=start_watch, bench=BENCH)
    assert figures["count_before_step"] == 1, f"not shed to one phase before the step: {figures}"
    assert "upset" in marks, f"no announce of eight phases: {marks}"
    announce = marks["announce"]
    held = [clock for clock, values, _ in events if values["regs_bank_hold"]]
    assert held, "the switch to bank 7 was never put off"
    put_off = held[0]
    assert put_off == announce + 2, f"hold from clock {put_off}, announce at {announce}"
    repaired = next(clock for clock, values, _ in events if clock > marks["upset"] and not values["differ"])
    assert repaired == put_off + 17, f"copy rewritten at clock {repaired}, put off at {put_off}"
    present = next(clock for clock, values, _ in events if values["phmgr_count"] == 8)
    switch = next(clock for clock, _, applied in events if applied == 7)
    assert present == switch, f"count 8 at clock {present}, bank 7 applied at clock {switch}"
    late = (present - announce + 8) // 16 - 1
    assert 1 <= late <= 2, f"eight phases at clock {present}, announce at {announce}: {late} updates late"
    dut._log.info(f"announce at {announce}, upset at {marks['upset']}, hold from {put_off} to {held[-1]}, "
                  f"copy rewritten at {repaired}, count and bank 7 at {present}, {late} updates late")


@cocotb.test()
async def test_waiting_drop_gives_way_to_all_in(dut):
    """A drop is announced while copy B of word 0 of its bank set differs, so
    it waits with its put-off switch, and a transient apply event follows.
    From "Staging and presenting" and "Decision at edge 0": at the first edge
    0 that finds the hold high and the all-in request pending the waiting
    drop is withdrawn and the all-in rule stages every healthy phase, so the
    dropped count is never presented and the count reaches 8, with its bank,
    within four updates of the announce."""
    tre = MAP.put("TRE_CFG", "EN", 1, MAP.reset("TRE_CFG"))
    currents = Currents(900)
    env, rules = await scripted_phases(dut, managed(dwell=4) + [(MAP.addr("TRE_CFG"), tre)], currents=[5] * 8)
    env.iph_source = currents
    env.err_default = lambda env: 2
    await env.clocks(60 * FRAME)
    counts = []
    marks = {}

    async def watch():
        clock = 0
        while True:
            await RisingEdge(dut.clk)
            clock += 1
            if marks.get("announce") == clock - 1:
                word = dut.u_regs.u_cfg.g_set[marks["bank"] - 1].g_word[0].u_word
                word.u_copy_b.q.value = int(word.u_copy_b.q.value) ^ 0x400
                env.err_script.extend([70, 80, 60, 50, 40, 30, 25, 20, 15, 12, 10, 9] + [4] * 8)
            await ReadOnly()
            count = int(dut.phmgr_count.value)
            bank = int(dut.phmgr_bank.value)
            counts.append((clock, count, bank, int(dut.regs_bank_hold.value),
                           int(dut.u_regs.u_cfg.applied_set_q.value)))
            if "announce" not in marks and bank + 1 == count and count > 1:
                marks.update(announce=clock, bank=bank, count=count)

    cocotb.start_soon(watch())
    currents.total = 60
    for _ in range(200):
        if "announce" in marks:
            break
        await env.clocks(FRAME)
    assert "announce" in marks, "no drop announced at 7.5 A"
    await env.clocks(8 * FRAME)
    announce = marks["announce"]
    after = [entry for entry in counts if entry[0] > announce]
    assert any(hold for _, _, _, hold, _ in after), "the drop's switch was never put off"
    assert all(count != marks["bank"] for _, count, _, _, _ in after), \
        f"the waiting drop to {marks['bank']} phases was presented: {after[::16]}"
    full = next((clock for clock, count, _, _, _ in after if count == 8), None)
    assert full is not None and full - announce <= 4 * FRAME, \
        f"eight phases at clock {full}, drop announced at {announce}"
    applied = next(applied for clock, _, _, _, applied in after if clock == full)
    assert applied == 7, f"count 8 at clock {full} with bank set {applied} applied"
    dut._log.info(f"drop from {marks['count']} announced at clock {announce}, eight phases at {full}")
    assert not rules.findings, "\n".join(rules.findings[:10])
