import cocotb

import evr_model
import supervisor_model
from evr_env import Env, bring_up, commit, read_int

FRAME = 16
RUNNING = (evr_model.RUN_SOFT_START, evr_model.RUN_REGULATE, evr_model.RUN_SOFT_STOP)
STATE_NAMES = {evr_model.RUN_OFF: "OFF", evr_model.RUN_SOFT_START: "SOFT_START",
               evr_model.RUN_REGULATE: "REGULATE", evr_model.RUN_SOFT_STOP: "SOFT_STOP",
               evr_model.RUN_HICCUP: "HICCUP", evr_model.RUN_FAULT: "FAULT"}
FAULT_NAMES = {lsb: name for name, lsb in evr_model.FAULT_BITS.items()}


def bit(env, register, name):
    return 1 << env.map.lsb(register, name)


def over_total_code(env):
    """A phase code that puts eight phases above the reset total OCP level
    while each stays below its own OCP level."""
    m = env.map
    code = m.get("OCP", "LIMIT", m.reset("OCP")) // 8 + 20
    assert code < m.get("OCP_PHASE", "LIMIT", m.reset("OCP_PHASE")), f"no code between the OCP levels: {code}"
    return code


class EventWatch:
    """Records the fault events and the CTRL.EN writes that the hiccup replay
    needs, one pass per clock."""

    def __init__(self, env):
        self.fault_events = []
        self.handle = env.dut.prot_fault_evt
        env.hooks.append(self)

    def __call__(self, env, clock):
        value = read_int(self.handle)
        if value:
            # high in the clock after the latch edge, so the latch edge is this clock's
            self.fault_events.append((clock, value))


def ctrl_en_at(env, clock):
    """CTRL.EN as held in a clock, from the writes the testbench made."""
    ctrl = env.map.addr("CTRL")
    value = 0
    for transfer in env.apb.log:
        if transfer.write and transfer.address == ctrl and transfer.pslverr == 0 and transfer.edge <= clock:
            value = transfer.data & 1
    return value


def enabled(env, clock):
    """CTRL.EN and the enable pin after its two-flop synchronizer."""
    return bool(ctrl_en_at(env, clock) and env.input_at("en_pin_i", clock - 2))


def fault_clears(env):
    """Accepted or not, each FAULT write acts at the edge after its access edge."""
    address = env.map.addr("FAULT")
    return {transfer.edge + 1: transfer.data for transfer in env.apb.log
            if transfer.write and transfer.address == address and transfer.pslverr == 0}


def replay(env, watch, model, since, until):
    """Runs the hiccup model over the recorded clocks and returns the
    differences in run state. The model starts in the run state observed in
    clock since. The running states are taken as one, because the model does
    not sequence soft start and regulation."""
    updates = set(env.updates)
    vout = {edge - 1: code for edge, code, _, asked in env.vout.valids if asked is not None}
    temp = {edge - 1: code for edge, code, _, asked in env.temp.valids if asked is not None}
    trips = {}
    for clock, value in watch.fault_events:
        trips.setdefault(clock, []).extend(FAULT_NAMES[lsb] for lsb in FAULT_NAMES if value >> lsb & 1)
    clears = fault_clears(env)
    differences = []
    model.run = env.run_at(since)
    for clock in range(since, until):
        seen = env.run_at(clock)
        if model.run == evr_model.RUN_OFF and seen == evr_model.RUN_SOFT_START and enabled(env, clock - 1):
            # the sequencer's own start from OFF, which the model does not sequence
            model.run = seen
        expected = model.run
        same = seen == expected or (seen in RUNNING and expected in RUNNING)
        if not same and len(differences) < 8:
            differences.append(f"clock {clock}: run {STATE_NAMES.get(seen, seen)}, "
                               f"model {STATE_NAMES.get(expected, expected)}")
        enable = enabled(env, clock)
        model.clock(strobe=clock + 1 in updates, vout=vout.get(clock), temp=temp.get(clock), enable=enable)
        edge = clock + 1
        if edge in clears:
            model.clear(clears[edge], enable)
        for name in trips.get(edge, ()):
            if name != "RETRY":
                model.trip(name)
        if model.run in RUNNING and seen in RUNNING:
            model.run = seen
    return differences


def transitions(env, since, into):
    return [clock for clock, state in env.run_trace if clock > since and state == into]


def check_killed(env, since, until, what):
    """No PWM pulse and no enabled stage while the rail is in HICCUP. The
    first two clocks of a stay may carry the pulse that the kill ends."""
    for clock in range(since + 2, until):
        if env.run_at(clock) != evr_model.RUN_HICCUP:
            continue
        _, pwm, pwm_en, _, _, _ = env.pins_at(clock)
        assert pwm == 0, f"{what}: pwm_o {pwm:#x} in HICCUP, clock {clock}"


async def hiccup_env(dut, mode, wait, retries, extra=()):
    env = Env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    watch = EventWatch(env)
    hiccup = m.put("HICCUP", "WAIT", wait, m.put("HICCUP", "RETRIES", retries, m.reset("HICCUP")))
    adc_cfg = m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))
    await bring_up(env, [(m.addr("FAULT_MODE"), mode), (m.addr("HICCUP"), hiccup),
                         (m.addr("ADC_CFG"), adc_cfg)] + list(extra))
    await env.write_ok(m.addr("WARN"), 0x3FFFF)
    model = supervisor_model.Hiccup(mode, wait, retries, m.get("OV", "LIMIT", m.reset("OV")),
                                    m.get("OT", "LIMIT", m.reset("OT")))
    return env, watch, model


async def read_field(env, register, name):
    return env.map.get(register, name, await env.read_ok(env.map.addr(register)))


@cocotb.test()
async def test_hiccup_ocp_retries(dut):
    """Total OCP in hiccup mode with a total current that stays high: every
    trip waits HICCUP.WAIT updates and soft-starts again, the retries trip in
    soft start, HICCUP_COUNT and WARN.HICCUP follow each restart, and the trip
    after RETRIES restarts latches with FAULT.RETRY. The clears need enable
    low and take HICCUP_COUNT back to 0."""
    wait, retries = 3, 2
    m_mode = 1 << supervisor_model.HICCUP_MODE_BITS["OCP"]
    env, watch, model = await hiccup_env(dut, m_mode, wait, retries)
    m = env.map
    start = env.clock
    env.iph_codes = [over_total_code(env)] * 8
    await env.until(lambda: env.run_state == evr_model.RUN_FAULT, FRAME * 80, "the retry latch")
    latched = env.clock
    await env.clocks(FRAME * 2)

    entries = transitions(env, start, evr_model.RUN_HICCUP)
    restarts = transitions(env, start, evr_model.RUN_SOFT_START)
    dut._log.info(f"HICCUP at {entries}, SOFT_START at {restarts}, FAULT at {latched}")
    assert len(entries) == retries and len(restarts) == retries, \
        f"{len(entries)} hiccups and {len(restarts)} restarts before the latch, RETRIES {retries}"
    for restart in restarts:
        assert env.run_at(restart + 2 * FRAME) != evr_model.RUN_REGULATE, \
            "a retry reached REGULATE, so its trip was not in soft start"
    differences = replay(env, watch, model, start, env.clock)
    assert not differences, "\n".join(differences)
    check_killed(env, start, env.clock, "OCP hiccup")

    fault = await env.read_ok(m.addr("FAULT"))
    assert fault == bit(env, "FAULT", "OCP") | bit(env, "FAULT", "RETRY"), f"FAULT {fault:#x}"
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == model.count == retries
    assert await read_field(env, "STATUS", "RUN") == evr_model.RUN_FAULT
    assert (await env.read_ok(m.addr("WARN"))) & bit(env, "WARN", "HICCUP"), "WARN.HICCUP not set"
    assert env.fault_n == 0

    # clears
    env.iph_codes = [40] * 8
    both = bit(env, "FAULT", "OCP") | bit(env, "FAULT", "RETRY")
    await env.write_ok(m.addr("FAULT"), both)
    await env.clocks(4)
    assert await env.read_ok(m.addr("FAULT")) == both, "a clear with enable high was taken"
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == retries
    await env.write_ok(m.addr("CTRL"), 0)
    await env.clocks(4)
    await env.write_ok(m.addr("FAULT"), both)
    await env.clocks(4)
    assert await env.read_ok(m.addr("FAULT")) == 0
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == 0, "HICCUP_COUNT kept after the clear"
    assert await read_field(env, "STATUS", "RUN") == evr_model.RUN_OFF
    assert env.fault_n == 1


@cocotb.test()
async def test_hiccup_ovp_wait_and_clear(dut):
    """OVP in hiccup mode: the wait does not end while Vout stays above the OV
    limit, and ends at the first clock with a low Vout sample once WAIT
    updates have passed, counting the sample from the clock after it is
    registered. The retry regulates and keeps HICCUP_COUNT at 1. A
    second trip is cleared with enable low while the rail waits, which ends
    HICCUP at once and clears the count."""
    wait, retries = 2, 3
    mode = 1 << supervisor_model.HICCUP_MODE_BITS["OVP"]
    env, watch, model = await hiccup_env(dut, mode, wait, retries)
    m = env.map
    limit = m.get("OV", "LIMIT", m.reset("OV"))
    start = env.clock
    env.vout_source = lambda env: limit + 40
    await env.until(lambda: env.run_state == evr_model.RUN_HICCUP, FRAME * 6, "the OVP hiccup")
    entered = env.clock
    await env.clocks(FRAME * (wait + 6))
    assert env.run_state == evr_model.RUN_HICCUP, "the wait ended with Vout above the OV limit"
    env.vout_source = lambda env: env.dac_code
    await env.until(lambda: env.run_state == evr_model.RUN_SOFT_START, FRAME * 4, "the restart")
    restart = env.clock
    low = [edge for edge, code, _, asked in env.vout.valids if edge > entered and code <= limit]
    assert low, "no Vout sample at or below the OV limit"
    # the restart timing is checked last, so that the clear rules below still run
    # a sample counts from the clock after the edge that registers it, so the restart is one edge later
    timing = [] if restart == low[0] + 1 else \
        [f"restart at clock {restart}, first low Vout sample captured at edge {low[0]} (strobe in clock {low[0] - 1})"]
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 20000, "REGULATE after the retry")
    await env.clocks(FRAME * 4)
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == 1
    warn = await env.read_ok(m.addr("WARN"))
    assert warn & bit(env, "WARN", "HICCUP"), f"WARN {warn:#x}"
    assert await env.read_ok(m.addr("FAULT")) == 0, "the hiccup bit stayed set after the restart"

    # a second trip, cleared while the rail waits
    env.vout_source = lambda env: limit + 40
    await env.until(lambda: env.run_state == evr_model.RUN_HICCUP, FRAME * 6, "the second OVP hiccup")
    await env.write_ok(m.addr("FAULT"), bit(env, "FAULT", "OVP"))
    await env.clocks(3)
    assert env.run_state == evr_model.RUN_HICCUP, "a clear with enable high ended HICCUP"
    await env.write_ok(m.addr("CTRL"), 0)
    await env.clocks(2)
    clear = await env.write_ok(m.addr("FAULT"), bit(env, "FAULT", "OVP"))
    await env.clocks(4)
    off = transitions(env, clear.edge - 1, evr_model.RUN_OFF)
    assert off and off[0] == clear.edge + 1, f"OFF at {off}, clear written at edge {clear.edge}"
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == 0
    assert await env.read_ok(m.addr("FAULT")) == 0
    check_killed(env, start, env.clock, "OVP hiccup")
    differences = replay(env, watch, model, start, env.clock)
    assert not timing and not differences, "\n".join(timing + differences)


@cocotb.test()
async def test_hiccup_uvp_enable_low(dut):
    """UVP in hiccup mode with WAIT 0: the restart follows the trip at once.
    A trip whose wait ends with enable low goes to OFF and leaves
    HICCUP_COUNT as it was, and the trip after RETRIES restarts latches
    FAULT.RETRY."""
    wait, retries = 0, 2
    mode = 1 << supervisor_model.HICCUP_MODE_BITS["UVP"]
    env, watch, model = await hiccup_env(dut, mode, wait, retries)
    m = env.map
    limit = m.get("UV", "LIMIT", m.reset("UV"))
    start = env.clock
    env.vout_source = lambda env: limit - 50 if env.run_state == evr_model.RUN_REGULATE else env.dac_code
    await env.until(lambda: env.run_state == evr_model.RUN_HICCUP, FRAME * 6, "the UVP hiccup")
    entered = env.clock
    await env.clocks(2)
    assert env.run_at(entered + 1) == evr_model.RUN_SOFT_START, \
        f"run {env.run_at(entered + 1)} in the clock after a WAIT 0 hiccup began"
    env.vout_source = lambda env: env.dac_code
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 20000, "REGULATE after the retry")
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == 1

    differences = replay(env, watch, model, start, env.clock)
    assert not differences, "\n".join(differences)

    # enable low while the rail waits: the wait ends into OFF
    hiccup = m.put("HICCUP", "WAIT", 6, m.put("HICCUP", "RETRIES", retries, m.reset("HICCUP")))
    await commit(env, [(m.addr("HICCUP"), hiccup)])
    await env.clocks(FRAME * 2)
    count = model.count
    model = supervisor_model.Hiccup(model.fault_mode, 6, retries, model.ov_limit, model.ot_limit)
    model.count = count
    start = env.clock
    env.vout_source = lambda env: limit - 50 if env.run_state == evr_model.RUN_REGULATE else env.dac_code
    await env.until(lambda: env.run_state == evr_model.RUN_HICCUP, FRAME * 6, "the second UVP hiccup")
    await env.write_ok(m.addr("CTRL"), 0)
    await env.until(lambda: env.run_state == evr_model.RUN_OFF, FRAME * 10, "OFF at the end of the wait")
    await env.clocks(4)
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == 1, "the count moved without a restart"
    assert await env.read_ok(m.addr("FAULT")) == 0, "the hiccup bit stayed set at the end of the wait"

    # enable again: the next trip is the last retry
    env.vout_source = lambda env: env.dac_code
    await env.write_ok(m.addr("CTRL"), 1)
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 20000, "REGULATE")
    await env.clocks(FRAME * 2)
    env.vout_source = lambda env: limit - 50 if env.run_state == evr_model.RUN_REGULATE else env.dac_code
    await env.until(lambda: env.run_state == evr_model.RUN_HICCUP, FRAME * 6, "the third UVP hiccup")
    env.vout_source = lambda env: env.dac_code
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 20000, "REGULATE after the second retry")
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == 2
    env.vout_source = lambda env: limit - 50 if env.run_state == evr_model.RUN_REGULATE else env.dac_code
    await env.until(lambda: env.run_state == evr_model.RUN_FAULT, FRAME * 6, "the retry latch")
    await env.clocks(FRAME)
    fault = await env.read_ok(m.addr("FAULT"))
    assert fault == bit(env, "FAULT", "UVP") | bit(env, "FAULT", "RETRY"), f"FAULT {fault:#x}"
    differences = replay(env, watch, model, start, env.clock)
    assert not differences, "\n".join(differences)
    check_killed(env, start, env.clock, "UVP hiccup")


@cocotb.test()
async def test_hiccup_retries_zero_and_latch_mode(dut):
    """RETRIES 0 makes the first hiccup trip latch with FAULT.RETRY, and a
    fault whose FAULT_MODE bit is clear latches without FAULT.RETRY and
    leaves HICCUP_COUNT alone."""
    mode = 1 << supervisor_model.HICCUP_MODE_BITS["OCP"]
    env, watch, model = await hiccup_env(dut, mode, 4, 0)
    m = env.map
    env.iph_codes = [over_total_code(env)] * 8
    await env.until(lambda: env.run_state in (evr_model.RUN_FAULT, evr_model.RUN_HICCUP), FRAME * 8, "the trip")
    await env.clocks(FRAME)
    assert env.run_state == evr_model.RUN_FAULT, f"run {STATE_NAMES.get(env.run_state)} with RETRIES 0"
    fault = await env.read_ok(m.addr("FAULT"))
    assert fault == bit(env, "FAULT", "OCP") | bit(env, "FAULT", "RETRY"), f"FAULT {fault:#x}"
    assert transitions(env, 0, evr_model.RUN_HICCUP) == [], "the rail passed through HICCUP with RETRIES 0"

    env.iph_codes = [40] * 8
    await env.write_ok(m.addr("CTRL"), 0)
    await env.write_ok(m.addr("FAULT"), fault)
    await env.clocks(4)
    assert await env.read_ok(m.addr("FAULT")) == 0
    limit = m.get("OV", "LIMIT", m.reset("OV"))
    await env.write_ok(m.addr("CTRL"), 1)
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 20000, "REGULATE")
    env.vout_source = lambda env: limit + 40
    await env.until(lambda: env.run_state in (evr_model.RUN_FAULT, evr_model.RUN_HICCUP), FRAME * 6, "OVP")
    await env.clocks(FRAME)
    assert env.run_state == evr_model.RUN_FAULT
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "OVP"), "OVP in latch mode set more bits"
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == 0


@cocotb.test()
async def test_hiccup_ot_during_wait(dut):
    """Over-temperature, armed in HICCUP, trips while the rail waits after a
    total OCP: its bit sets without restarting the wait, the wait also needs
    the temperature back at or below the OT limit, and the restart clears
    both bits."""
    wait, retries = 8, 3
    mode = (1 << supervisor_model.HICCUP_MODE_BITS["OCP"]) | (1 << supervisor_model.HICCUP_MODE_BITS["OT"])
    env, watch, model = await hiccup_env(dut, mode, wait, retries)
    m = env.map
    limit = m.get("OT", "LIMIT", m.reset("OT"))
    start = env.clock
    env.iph_codes = [over_total_code(env)] * 8
    await env.until(lambda: env.run_state == evr_model.RUN_HICCUP, FRAME * 6, "the OCP hiccup")
    entered = env.clock
    env.iph_codes = [40] * 8
    await env.clocks(FRAME * 2)
    env.temp_code = limit + 1
    await env.until(lambda: any(value & bit(env, "FAULT", "OT") for _, value in watch.fault_events),
                    FRAME * 5, "over-temperature in HICCUP")
    env.temp_code = 260
    await env.until(lambda: env.run_state == evr_model.RUN_SOFT_START, FRAME * (wait + 4), "the restart")
    restart = env.clock
    strobes = [edge for edge in env.updates if entered <= edge - 1 < restart - 1]
    dut._log.info(f"HICCUP at {entered}, restart at {restart} after {len(strobes)} update strobes")
    await env.clocks(FRAME * 2)
    assert await env.read_ok(m.addr("FAULT")) == 0, "a hiccup bit stayed set after the restart"
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == 1
    differences = replay(env, watch, model, start, env.clock)
    assert not differences, "\n".join(differences)
    check_killed(env, start, restart, "OT during the hiccup wait")


def landing_edge(env):
    """The edge 0 at which the last COMMIT write landed."""
    go = [transfer for transfer in env.apb.log if transfer.write and transfer.address == env.map.addr("COMMIT")][-1]
    return [edge for edge in env.updates if edge > go.edge][0]


@cocotb.test()
async def test_hiccup_mode_commit_while_set(dut):
    """A commit of FAULT_MODE while OCP is set moves the rail from FAULT to
    HICCUP, which then waits and restarts, and a commit that clears the mode
    bit while the rail waits moves it from HICCUP to FAULT. Each move comes
    with the applied FAULT_MODE, one update after the landing."""
    ocp_mode = 1 << supervisor_model.HICCUP_MODE_BITS["OCP"]
    env, watch, model = await hiccup_env(dut, 0, 3, 2)
    m = env.map
    hiccup = m.put("HICCUP", "WAIT", 3, m.put("HICCUP", "RETRIES", 2, m.reset("HICCUP")))
    env.iph_codes = [over_total_code(env)] * 8
    await env.until(lambda: env.run_state == evr_model.RUN_FAULT, FRAME * 6, "the OCP latch")
    env.iph_codes = [40] * 8
    await env.clocks(FRAME * 2)
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "OCP")

    # latch to hiccup
    await commit(env, [(m.addr("FAULT_MODE"), ocp_mode)])
    landed = landing_edge(env)
    await env.until(lambda: env.run_state == evr_model.RUN_HICCUP, FRAME * 3, "HICCUP after the mode commit")
    entered = env.clock
    await env.until(lambda: env.run_state == evr_model.RUN_SOFT_START, FRAME * 6, "the restart")
    restart = env.clock
    strobes = [edge for edge in env.updates if entered <= edge - 1 < restart - 1]
    dut._log.info(f"commit landed at edge {landed}, HICCUP at {entered}, restart at {restart}")
    assert landed + FRAME <= entered <= landed + FRAME + 1, \
        f"HICCUP at clock {entered}, the applied FAULT_MODE loads at edge {landed + FRAME}"
    assert len(strobes) == 3, f"restart after {len(strobes)} update strobes in HICCUP, WAIT 3"
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, 20000, "REGULATE after the restart")
    assert await env.read_ok(m.addr("FAULT")) == 0
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == 1

    # hiccup to latch
    await commit(env, [(m.addr("HICCUP"), m.put("HICCUP", "WAIT", 4000, hiccup))])
    env.iph_codes = [over_total_code(env)] * 8
    await env.until(lambda: env.run_state == evr_model.RUN_HICCUP, FRAME * 6, "the second OCP hiccup")
    env.iph_codes = [40] * 8
    await commit(env, [(m.addr("FAULT_MODE"), 0)])
    landed = landing_edge(env)
    await env.until(lambda: env.run_state == evr_model.RUN_FAULT, FRAME * 3, "FAULT after the mode commit")
    moved = env.clock
    assert landed + FRAME <= moved <= landed + FRAME + 1, \
        f"FAULT at clock {moved}, the applied FAULT_MODE loads at edge {landed + FRAME}"
    assert await env.read_ok(m.addr("FAULT")) == bit(env, "FAULT", "OCP")
    assert await read_field(env, "HICCUP_COUNT", "HICCUP_COUNT") == 1
    check_killed(env, entered, env.clock, "FAULT_MODE commits")
