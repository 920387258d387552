import cocotb

import evr_model
import supervisor_model
from evr_env import MAX_SLEW, Env, LoopCheck, bench_parameters, bring_up, read_int

PARAMS = bench_parameters()
HAS_RPR = bool(PARAMS.get("EVR_HAS_RPR", 1))
HAS_TRE = bool(PARAMS.get("EVR_HAS_TRE", 1))
FRAME = 16
# eight fixed phases select bank 7
ACTIVE_BANK = 7


def bit(env, register, name):
    return 1 << env.map.lsb(register, name)


# deposit points inside the register unit, as the unit bench of evr_regs names them

def config_scope(dut):
    return dut.u_regs.u_cfg


def global_word(dut, index):
    return config_scope(dut).g_global[index]


def copy_handle(dut, number, index, copy):
    if number == 0:
        word = global_word(dut, index).u_word
    else:
        word = config_scope(dut).g_set[number - 1].g_word[index].u_word
    return (word.u_copy_a if copy == "a" else word.u_copy_b).q


def applied_handle(dut, index):
    """The applied register of a single word, or the voted value of a triplicated one."""
    word = global_word(dut, index)
    try:
        return word.g_single.single_q
    except AttributeError:
        return word.applied_q


def shadow_handle(dut, index):
    return global_word(dut, index).u_word.g_shadow.shadow_q


def signature_handle(dut, number):
    return config_scope(dut).u_sig.g_set[number].u_sig.q


class Probe:
    """Values of a few internal registers and pulses, one pass per clock."""

    def __init__(self, env, handles):
        self.handles = handles
        self.trace = {name: [] for name in handles}
        self.pulses = {"repair": [], "cfg_fault": []}
        self.repair = env.dut.regs_scrub_repair
        self.cfg_fault = env.dut.regs_cfg_fault
        env.hooks.append(self)

    def __call__(self, env, clock):
        for name, handle in self.handles.items():
            value = read_int(handle)
            trace = self.trace[name]
            if not trace or trace[-1][1] != value:
                trace.append((clock, value))
        if read_int(self.repair):
            self.pulses["repair"].append(clock)
        if read_int(self.cfg_fault):
            self.pulses["cfg_fault"].append(clock)

    def value_at(self, name, clock):
        value = None
        for when, item in self.trace[name]:
            if when > clock:
                break
            value = item
        return value

    def values_between(self, name, first, last):
        values = {value for when, value in self.trace[name] if first <= when <= last}
        held = self.value_at(name, first)
        return values if held is None else values | {held}


def landings(env):
    """Edges at which the recorded COMMIT writes landed: the first edge 0
    after the access edge."""
    address = env.map.addr("COMMIT")
    edges = []
    for transfer in env.apb.log:
        if transfer.write and transfer.address == address and transfer.data & 1 and transfer.pslverr == 0:
            later = [edge for edge in env.updates if edge > transfer.edge]
            if later and later[0] not in edges:
                edges.append(later[0])
    return edges


def quiet_clock(scrubber, number, index, after, avoid):
    """A clock after the given one, for a deposit, whose ending edge is one
    edge or more away from the scrubber's read of the word, from the end of
    the set to its rewrite, and from the given edges."""
    last = len(scrubber.image.addresses[number]) - 1
    busy = set(avoid)
    for pass_number in range(8):
        read = scrubber.read_edge(number, index, pass_number)
        end = scrubber.read_edge(number, last, pass_number)
        busy |= {read - 1, read, read + 1}
        busy |= set(range(end - 1, end + scrubber.REWRITE_DELAY + 2))
    clock = after
    while clock + 1 in busy or clock in busy:
        clock += 1
    return clock


def verdict_after(scrubber, number, held_from_edge):
    """The verdict edge of the first end of the set read after a value is
    held, for a deposit into the stored signature."""
    last = len(scrubber.image.addresses[number]) - 1
    pass_number = 0
    while scrubber.read_edge(number, last, pass_number) < held_from_edge:
        pass_number += 1
    return scrubber.verdict_edge(number, pass_number)


async def regulating(dut, writes=()):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    await env.start()
    await env.release_resets()
    m = env.map
    adc_cfg = m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))
    await bring_up(env, [(m.addr("ADC_CFG"), adc_cfg)] + list(writes))
    await env.write_ok(m.addr("WARN"), 0x3FFFF)
    image = supervisor_model.ConfigImage(HAS_RPR, HAS_TRE)
    image.commit([(m.addr("SS_SLEW"), MAX_SLEW), (m.addr("ADC_CFG"), adc_cfg)] + list(writes))
    return env, image


async def scrub_case(env, image, number, index, copy, value, what):
    """Deposits one copy of one word and returns (deposit clock, model
    verdict, verdict edge)."""
    landed = landings(env)[-1]
    scrubber = supervisor_model.Scrubber(image, landed)
    clock = quiet_clock(scrubber, number, index, env.clock + 4, set(env.updates))
    handle = copy_handle(env.dut, number, index, copy)

    def deposit(env):
        handle.value = value
    env.at(clock, deposit)
    words_a = list(image.copy_a[number])
    words_b = list(image.copy_b[number])
    (words_a if copy == "a" else words_b)[index] = value
    verdict = image.scrub_set(number, words_a, words_b)
    _, edge = scrubber.first_catch(number, index, clock + 1)
    env.dut._log.info(f"{what}: deposit in clock {clock}, model {verdict} at edge {edge}")
    await env.until_clock(edge + 4)
    return clock, verdict, edge


@cocotb.test()
async def test_ov_copy_a_upset(dut):
    """An upset in copy A of the OV limit while regulating (1800 to 776) does
    not trip OVP and never reaches the applied limit. The scrubber rewrites
    copy A from copy B at the end of the first pass over the global set that
    reads it, with one repair pulse, WARN.SCRUB and one count in
    SCRUB_REPAIRS."""
    env, image = await regulating(dut)
    m = env.map
    number, index = image.locate(m.addr("OV"))
    good = image.copy_a[number][index]
    bad = good ^ (1 << 10)
    probe = Probe(env, {"copy_a": copy_handle(dut, number, index, "a"),
                        "copy_b": copy_handle(dut, number, index, "b"),
                        "applied": applied_handle(dut, index)})
    repairs_before = await env.read_ok(m.addr("SCRUB_REPAIRS"))
    start = env.clock
    clock, verdict, edge = await scrub_case(env, image, number, index, "a", bad, "OV copy A")
    assert verdict == "rewrite_a"
    assert probe.value_at("copy_a", clock) == bad, "the deposit did not take"
    assert probe.value_at("copy_a", edge - 1) == bad, f"copy A rewritten before edge {edge}"
    assert probe.value_at("copy_a", edge) == good, \
        f"copy A {probe.value_at('copy_a', edge)} at edge {edge}, model rewrites it to {good}"
    assert probe.values_between("applied", start, env.clock) == {good}, \
        f"applied OV took {probe.values_between('applied', start, env.clock)}"
    assert probe.values_between("copy_b", start, env.clock) == {good}
    assert probe.pulses["repair"] == [edge - 1], f"repair pulses in clocks {probe.pulses['repair']}"
    assert env.fault_n == 1 and env.run_state == evr_model.RUN_REGULATE
    assert await env.read_ok(m.addr("FAULT")) == 0
    warn = await env.read_ok(m.addr("WARN"))
    assert warn & bit(env, "WARN", "SCRUB"), f"WARN {warn:#x}"
    repairs = await env.read_ok(m.addr("SCRUB_REPAIRS"))
    assert repairs == repairs_before + 1, f"SCRUB_REPAIRS {repairs_before} to {repairs}"


@cocotb.test()
async def test_copy_b_and_signature_upsets(dut):
    """An upset in copy B of the UV limit is rewritten from copy A. An upset
    in the stored signature of the global set leaves both copies agreeing,
    and the signature is rewritten. Each counts one repair and neither
    moves the applied word or trips the rail."""
    env, image = await regulating(dut)
    m = env.map
    number, index = image.locate(m.addr("UV"))
    good = image.copy_b[number][index]
    probe = Probe(env, {"copy_b": copy_handle(dut, number, index, "b"),
                        "applied": applied_handle(dut, index),
                        "signature": signature_handle(dut, number)})
    repairs_before = await env.read_ok(m.addr("SCRUB_REPAIRS"))
    start = env.clock
    clock, verdict, edge = await scrub_case(env, image, number, index, "b", good ^ 0x800, "UV copy B")
    assert verdict == "rewrite_b"
    assert probe.value_at("copy_b", edge - 1) != good and probe.value_at("copy_b", edge) == good, \
        f"copy B {probe.value_at('copy_b', edge - 1)} then {probe.value_at('copy_b', edge)} at edge {edge}"
    assert probe.values_between("applied", start, env.clock) == {good}

    # the signature of the global set
    landed = landings(env)[-1]
    scrubber = supervisor_model.Scrubber(image, landed)
    stored = image.stored[number]
    sig_clock = quiet_clock(scrubber, number, 0, env.clock + 4, set(env.updates))
    handle = signature_handle(dut, number)

    def deposit(env):
        handle.value = stored ^ 0x00010000
    env.at(sig_clock, deposit)
    image.stored[number] = stored ^ 0x00010000
    verdict = image.scrub_set(number)
    image.stored[number] = stored
    assert verdict == "rewrite_signature"
    sig_edge = verdict_after(scrubber, number, sig_clock + 1)
    dut._log.info(f"signature: deposit in clock {sig_clock}, model rewrites it at edge {sig_edge}")
    await env.until_clock(sig_edge + 4)
    assert probe.value_at("signature", sig_clock) == stored ^ 0x00010000
    assert probe.value_at("signature", sig_edge) == stored, \
        f"signature {probe.value_at('signature', sig_edge):#x} at edge {sig_edge}, model {stored:#x}"
    assert probe.pulses["repair"] == [edge - 1, sig_edge - 1], f"repair pulses in clocks {probe.pulses['repair']}"
    assert env.fault_n == 1 and await env.read_ok(m.addr("FAULT")) == 0
    repairs = await env.read_ok(m.addr("SCRUB_REPAIRS"))
    assert repairs == repairs_before + 2, f"SCRUB_REPAIRS {repairs_before} to {repairs}"


@cocotb.test()
async def test_kp_copy_upsets_never_reach_loop(dut):
    """Upsets in copy A and then copy B of KP of the active bank, while the
    error moves, leave every command equal to the model's, which never sees
    them, and each is repaired by the scrubber."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    await env.start()
    await env.release_resets()
    m = env.map
    adc_cfg = m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))
    await bring_up(env, [(m.addr("ADC_CFG"), adc_cfg)])
    image = supervisor_model.ConfigImage(HAS_RPR, HAS_TRE)
    image.commit([(m.addr("SS_SLEW"), MAX_SLEW), (m.addr("ADC_CFG"), adc_cfg)])
    number, index = image.locate(m.bank_addr(ACTIVE_BANK, "KP"))
    good = image.copy_a[number][index]
    probe = Probe(env, {"copy_a": copy_handle(dut, number, index, "a"),
                        "copy_b": copy_handle(dut, number, index, "b")})
    pattern = [30, -10, 25, -5, 40, 0, 12, -12]
    env.err_script.extend(pattern * 60)
    edges = []
    for copy in ("a", "b"):
        clock, verdict, edge = await scrub_case(env, image, number, index, copy, good ^ 0x3000,
                                                f"KP copy {copy.upper()}")
        assert verdict == ("rewrite_a" if copy == "a" else "rewrite_b")
        edges.append(edge)
        assert probe.value_at(f"copy_{copy}", edge) == good, f"copy {copy.upper()} not rewritten at edge {edge}"
    await env.clocks(FRAME * 4)
    check = LoopCheck(env, evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre))
    check.run()
    assert not check.mismatches, check.report()
    checked = [result[0][0] for result in check.results if result[1]]
    assert checked and checked[0] < edges[0] - 200 and checked[-1] > edges[-1], \
        f"the loop check covers edges {checked[:1]} to {checked[-1:]}, upsets until edge {edges[-1]}"
    duties = {observed[0] for _, observed in check.results if observed}
    assert len(duties) > 8, "the error pattern did not move the command"
    assert probe.pulses["repair"] == [edge - 1 for edge in edges], f"repair pulses {probe.pulses['repair']}"


@cocotb.test()
async def test_both_copies_corrupted(dut):
    """Copies A and B of one word corrupted to two different values leave
    nothing that agrees with the signature: FAULT.CFG latches at the end of
    the pass over the set, the rail shuts down, and the applied word keeps
    its value."""
    env, image = await regulating(dut)
    m = env.map
    number, index = image.locate(m.addr("OV_END"))
    good = image.copy_a[number][index]
    probe = Probe(env, {"applied": applied_handle(dut, index)})
    landed = landings(env)[-1]
    scrubber = supervisor_model.Scrubber(image, landed)
    clock = quiet_clock(scrubber, number, index, env.clock + 4, set(env.updates))
    handle_a = copy_handle(dut, number, index, "a")
    handle_b = copy_handle(dut, number, index, "b")

    def deposit(env):
        handle_a.value = good ^ 1
        handle_b.value = good ^ 2
    env.at(clock, deposit)
    words_a = list(image.copy_a[number])
    words_b = list(image.copy_b[number])
    words_a[index] ^= 1
    words_b[index] ^= 2
    assert image.scrub_set(number, words_a, words_b) == "fault"
    _, edge = scrubber.first_catch(number, index, clock + 1)
    dut._log.info(f"OV_END copies: deposit in clock {clock}, model faults at edge {edge}")
    start = env.clock
    await env.until_clock(edge + FRAME)
    assert probe.pulses["cfg_fault"] == [edge - 1], f"regs_cfg_fault in clocks {probe.pulses['cfg_fault']}"
    assert probe.pulses["repair"] == [], f"repair pulses {probe.pulses['repair']} with nothing agreeing"
    assert probe.values_between("applied", start, env.clock) == {good}
    fault = await env.read_ok(m.addr("FAULT"))
    assert fault == bit(env, "FAULT", "CFG"), f"FAULT {fault:#x}"
    assert env.run_state == evr_model.RUN_FAULT and env.fault_n == 0
    falls = [entry[0] for entry in env.pin_trace if entry[0] >= start and entry[3] == 0]
    assert falls and edge <= falls[0] <= edge + 2, f"fault_n_o fell in clock {falls[:1]}, fault at edge {edge}"
    for clock in range(falls[0] + 2, env.clock + 1):
        _, pwm, pwm_en, _, _, _ = env.pins_at(clock)
        assert pwm == 0 and pwm_en == 0, f"pwm_o {pwm:#x} pwm_en_o {pwm_en:#x} in clock {clock} after FAULT.CFG"


@cocotb.test()
async def test_applied_limit_deposits(dut):
    """DR-18: upsets deposited into the applied UV, OT and UVLO limits in the
    clock after edge 0, each set to a value that the live samples violate,
    last one update and trip nothing."""
    env, image = await regulating(dut)
    m = env.map
    cases = (("UV", m.put("UV", "LIMIT", 4095, m.reset("UV"))),
             ("OT", m.put("OT", "LIMIT", 0, m.reset("OT"))),
             ("UVLO", m.put("UVLO", "OFF", 1023, m.reset("UVLO"))))
    start = env.clock
    handles = {}
    for name, _ in cases:
        _, index = image.locate(m.addr(name))
        handles[name] = applied_handle(dut, index)
    probe = Probe(env, handles)
    deposits = []
    for name, value in cases:
        await env.clocks(FRAME * 3)
        await env.until(lambda: env.updates[-1] == env.clock + 1, FRAME * 2, "an update strobe")
        edge0 = env.clock + 1
        handle = handles[name]

        def deposit(env, handle=handle, value=value):
            handle.value = value
        env.at(edge0, deposit)
        deposits.append((name, edge0, value))
        await env.clocks(FRAME * 3)
    await env.clocks(FRAME * 6)
    for name, edge0, value in deposits:
        _, index = image.locate(m.addr(name))
        good = image.copy_a[0][index]
        assert probe.value_at(name, edge0) == value, f"{name}: the deposit did not take"
        assert probe.value_at(name, edge0 + FRAME) == good, f"{name}: not reloaded at the next edge 0"
        assert probe.values_between(name, edge0 + FRAME, env.clock) == {good}
    assert env.fault_n == 1, "a deposited applied limit tripped the rail"
    assert await env.read_ok(m.addr("FAULT")) == 0
    assert env.run_state == evr_model.RUN_REGULATE
    assert [state for clock, state in env.run_trace if clock > start] == [], "the run state moved"


@cocotb.test()
async def test_shadow_deposit_refreshed(dut):
    """DR-17: an upset deposited into the clean shadow VID word is refreshed
    from copy A at the next edge, so a COMMIT with its access phase in the
    clock of the deposit, or in the clock after it, commits the old VID."""
    env, image = await regulating(dut)
    m = env.map
    number, index = image.locate(m.addr("VID"))
    good = image.copy_a[number][index]
    probe = Probe(env, {"shadow": shadow_handle(dut, index), "copy_a": copy_handle(dut, number, index, "a")})
    for delay in (0, 1):
        await env.clocks(FRAME * 2)
        clock = env.clock + 6

        def deposit(env):
            shadow_handle(env.dut, index).value = good + 200
        env.at(clock, deposit)
        go = env.apb.submit(True, m.addr("COMMIT"), 1, access_clock=clock + delay)
        await go.done.wait()
        await env.until(lambda: env.updates and env.updates[-1] > go.edge + 1, FRAME * 3, "the landing")
        await env.clocks(FRAME * 3)
        assert probe.value_at("shadow", clock) == good + 200, "the deposit did not take"
        assert probe.value_at("shadow", clock + 1) == good, "the shadow word was not refreshed at the next edge"
        assert probe.values_between("copy_a", clock, env.clock) == {good}, \
            f"copy A took {probe.values_between('copy_a', clock, env.clock)} after the commit"
        assert await env.read_ok(m.addr("VID")) == good
        assert env.dac_code == good, f"DAC code {env.dac_code} after the commit"
    assert await env.read_ok(m.addr("FAULT")) == 0


@cocotb.test()
async def test_commit_restarts_pass(dut):
    """A commit that lands while copy A of the OV limit is upset writes both
    copies from the shadow set, which kept the old limit, so nothing is
    repaired. The landing restarts the pass, and a later upset in copy B of
    the UV limit is repaired at the edge that the restarted pass gives."""
    env, image = await regulating(dut)
    m = env.map
    ov_number, ov_index = image.locate(m.addr("OV"))
    uv_number, uv_index = image.locate(m.addr("UV"))
    good_ov = image.copy_a[ov_number][ov_index]
    good_uv = image.copy_b[uv_number][uv_index]
    probe = Probe(env, {"ov_a": copy_handle(dut, ov_number, ov_index, "a"),
                        "ov_applied": applied_handle(dut, ov_index),
                        "uv_b": copy_handle(dut, uv_number, uv_index, "b")})
    scrubber = supervisor_model.Scrubber(image, landings(env)[-1])
    start = env.clock

    # the upset right after a verdict on the global set, so the commit lands first
    verdict = verdict_after(scrubber, ov_number, env.clock + 4)
    clock = quiet_clock(scrubber, ov_number, ov_index, verdict + 2, set(env.updates))
    handle = copy_handle(dut, ov_number, ov_index, "a")

    def deposit(env):
        handle.value = good_ov ^ (1 << 10)
    env.at(clock, deposit)
    await env.until_clock(clock + 1)
    de = m.addr("DE")
    await env.write_ok(de, 5)
    await env.write_ok(m.addr("COMMIT"), 1)
    go = env.apb.log[-1]
    await env.until(lambda: env.updates[-1] > go.edge, FRAME * 2, "the landing")
    landed = landings(env)[-1]
    await env.until_clock(landed + 2)
    image.commit([(de, 5)])
    _, missed = scrubber.first_catch(ov_number, ov_index, clock + 1)
    dut._log.info(f"OV copy A upset in clock {clock}, commit landed at edge {landed}, "
                  f"the old pass would have repaired it at edge {missed}")
    assert landed < missed, "the commit did not land before the old pass reached the set"
    assert probe.value_at("ov_a", landed) == good_ov, "the landing did not rewrite copy A from the shadow set"

    # an upset after the landing, timed by the restarted pass
    restarted = supervisor_model.Scrubber(image, landed)
    uv_clock = quiet_clock(restarted, uv_number, uv_index, env.clock + 4, set(env.updates))
    uv_handle = copy_handle(dut, uv_number, uv_index, "b")

    def upset(env):
        uv_handle.value = good_uv ^ 0x800
    env.at(uv_clock, upset)
    _, edge = restarted.first_catch(uv_number, uv_index, uv_clock + 1)
    await env.until_clock(edge + 4)
    assert probe.value_at("uv_b", edge - 1) != good_uv and probe.value_at("uv_b", edge) == good_uv, \
        f"copy B of UV {probe.value_at('uv_b', edge - 1)} then {probe.value_at('uv_b', edge)} at edge {edge}"
    assert probe.pulses["repair"] == [edge - 1], f"repair pulses in clocks {probe.pulses['repair']}"
    assert probe.values_between("ov_applied", start, env.clock) == {good_ov}
    assert env.fault_n == 1 and await env.read_ok(m.addr("FAULT")) == 0
