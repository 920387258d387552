import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

import cover_points
import evr_model
import regmap
from evr_env import Env, bring_up, fast_reader
from evr_env import commit as env_commit
from pins import VOUT_LSB, Board, make_reader
from plant import CLOCK_PERIOD, BuckPlant, load_step
from top_checks import PhaseCheck

MAP = regmap.RegMap()
FRAME = MAP.const("FRAME_LEN")
MAX_SLEW = (1 << 18) - 1
VID_RESET = MAP.reset("VID")
SETPOINT = VID_RESET * VOUT_LSB
BANK_ALL_PHASES = 7
GUARD = MAP.get("RPR_GUARD", "GUARD", MAP.reset("RPR_GUARD"))
WIDTH = MAP.get("RPR_GUARD", "WIDTH", MAP.reset("RPR_GUARD"))

# limits from the requirements
LATENCY_LIMIT = 10
UPSET_MOVE_LIMIT = 20e-3
RETURN_BAND = 0.01
RETURN_TIME = 10e-6

# the voted command and the main integrator register as the specification
# names them; pid_integ is the net that reads the register
MAIN_INTEG = "u_pid.integ"
MAIN_INTEG_NET = "pid_integ"
VOTED_DUTY = "rpr_duty_s7"
VOTED_VALID = "rpr_vld_s7"
VOTER_STATE = "g_rpr.u_rpr.u_vote.u_state.u_copy0.q"
BOUND_LO = "g_rpr.u_rpr.u_vote.bound_lo"
BOUND_UP = "g_rpr.u_rpr.u_vote.bound_up"
BOUND_W = 18

# fields of the voter state
LOCK_BIT = 26
VIOLATION_RUN = (24, 2)
REJECTION_RUN = (15, 9)

INTEG_FRACTION = 16
INTEG_W = 36

RPR_COUNTERS = ("VIOLATIONS", "REJECTIONS", "ROLLBACKS", "LOCKS")
RPR_WARN = ("VIOLATION", "REJECT", "ROLLBACK", "STATE")
RPR_FAULTS = ("RPR", "RPR_STOP")


def clocks_for(seconds):
    return int(round(seconds / CLOCK_PERIOD))


def handle_at(dut, path):
    handle = dut
    for name in path.split("."):
        handle = getattr(handle, name)
    return handle


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


class Recorder:
    """Output voltage, fault pin, main and voted commands and the PWM load strobe, per clock."""

    def __init__(self, dut):
        self.unknown = []
        self.fault_n = make_reader(dut.fault_n_o, self.unknown.append)
        self.pid_valid = make_reader(dut.pid_vld_s6, self.unknown.append)
        self.pid_duty = make_reader(dut.pid_duty_s6, self.unknown.append)
        self.voted_valid = make_reader(handle_at(dut, VOTED_VALID), self.unknown.append)
        self.voted_duty = make_reader(handle_at(dut, VOTED_DUTY), self.unknown.append)
        self.load = make_reader(dut.dpwm_load, self.unknown.append)
        self.voter_state = make_reader(handle_at(dut, VOTER_STATE), self.unknown.append)
        self.bound_lo = make_reader(handle_at(dut, BOUND_LO), self.unknown.append)
        self.bound_up = make_reader(handle_at(dut, BOUND_UP), self.unknown.append)
        self.state_seen = {}
        self.bounds = []
        self.vout = []
        self.fault_low = []
        self.main_commands = []
        self.voted_commands = []
        self.load_clocks = []

    def __call__(self, board):
        clock = board.clock
        self.vout.append(board.plant.vout)
        if not self.fault_n():
            self.fault_low.append(clock)
        if self.pid_valid():
            self.main_commands.append((clock, self.pid_duty()))
        if self.voted_valid():
            self.voted_commands.append((clock, self.voted_duty()))
            # the bounds of this vote and the main command it judged
            self.bounds.append((clock, signed(self.bound_lo(), BOUND_W), self.pid_duty(), signed(self.bound_up(), BOUND_W)))
        if self.load():
            self.load_clocks.append(clock)
        state = self.voter_state()
        for name, (lsb, width) in (("violation run", VIOLATION_RUN), ("rejection run", REJECTION_RUN),
                                   ("lock", (LOCK_BIT, 1))):
            if state >> lsb & ((1 << width) - 1) and name not in self.state_seen:
                self.state_seen[name] = clock

    def deviation(self, start, end, reference=SETPOINT):
        window = self.vout[start:end]
        return max(abs(value - reference) for value in window)

    def last_outside(self, start, band, reference=SETPOINT):
        """Last clock from start on with the output outside the band, or None."""
        last = None
        for clock in range(start, len(self.vout)):
            if abs(self.vout[clock] - reference) > band:
                last = clock
        return last


class Rig:
    def __init__(self, dut, plant):
        self.dut = dut
        self.plant = plant
        self.board = Board(dut, plant)
        self.recorder = Recorder(dut)
        self.board.observers.append(self.recorder)
        self.apb = None

    async def bring_up(self):
        dut = self.dut
        Clock(dut.clk, 3, unit="ns", impl="gpi").start()
        dut.rst_n.value = 0
        dut.presetn.value = 0
        dut.en_pin_i.value = 1
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value.is_resolvable and int(dut.rst_n.value) == 0:
                break
        self.board.start()
        await ClockCycles(dut.clk, 10)
        dut.rst_n.value = 1
        dut.presetn.value = 1
        await ClockCycles(dut.clk, 10)
        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)

    async def write(self, address, value):
        await self.apb.write(address, value)

    async def read(self, address):
        data = await self.apb.read(address)
        if isinstance(data, bytes):
            return int.from_bytes(data, "little")
        return int(data)

    async def commit(self, writes):
        for address, value in writes:
            await self.write(address, value)
        await self.write(MAP.addr("COMMIT"), 1)
        for _ in range(100):
            if await self.read(MAP.addr("COMMIT")) == 0:
                return
        raise AssertionError("commit still pending after 100 reads")

    async def run(self, seconds):
        await Timer(clocks_for(seconds) * 3, unit="ns")

    async def regulate(self):
        """Fast soft start at the reset configuration, then 20 us of regulation."""
        await self.commit([(MAP.addr("SS_SLEW"), MAX_SLEW)])
        await self.write(MAP.addr("CTRL"), 1)
        for _ in range(200):
            await self.run(1e-6)
            status = await self.read(MAP.addr("STATUS"))
            if MAP.get("STATUS", "PGOOD", status):
                break
        else:
            raise AssertionError(f"no power good; {await self.shadow_report()}")
        await self.run(20e-6)

    async def shadow_report(self):
        """Status, fault and warning words and the shadow counters, read over APB."""
        values = {}
        for name in ("STATUS", "FAULT", "WARN") + RPR_COUNTERS:
            values[name] = await self.read(MAP.addr(name))
        return values

    def check_interface(self):
        findings = []
        if self.board.unknown_reads:
            findings.append(f"X or Z on outputs: {sorted(self.board.unknown_ports)}")
        if self.recorder.unknown:
            findings.append(f"X or Z on observed nets: {len(self.recorder.unknown)} reads")
        for clock, message in self.board.protocol_errors:
            findings.append(f"ADC protocol at clock {clock}: {message}")
        return findings


def warn_bits(word):
    return {name: MAP.get("WARN", name, word) for name in RPR_WARN}


def fault_bits(word):
    return {name: MAP.get("FAULT", name, word) for name in RPR_FAULTS}


def format_report(values):
    return " ".join(f"{name}=0x{value:x}" for name, value in values.items())


@cocotb.test()
async def test_fault_free_step_and_commit(dut):
    """A 0 to 150 A step at 1 A/ns and a commit of new coefficients while
    regulating: no violation, rejection, rollback or lock is counted or
    flagged, and no shadow fault is raised."""
    plant = BuckPlant(vout=0.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.regulate()
    regulate_clock = rig.board.clock
    before = await rig.shadow_report()

    step_time = (rig.board.clock + 100) * CLOCK_PERIOD
    plant.load_wave = load_step(step_time, 0.0, 150.0, 1.0)
    await rig.run(40e-6)
    after_step = await rig.shadow_report()

    # stiffer proportional and integral gains on the bank in use
    kp = MAP.reset(f"BANK{BANK_ALL_PHASES}_KP") * 5 // 4
    ki = MAP.reset(f"BANK{BANK_ALL_PHASES}_KI") * 3 // 2
    await rig.commit([
        (MAP.bank_addr(BANK_ALL_PHASES, "KP"), kp),
        (MAP.bank_addr(BANK_ALL_PHASES, "KI"), ki),
    ])
    await rig.run(30e-6)
    after_commit = await rig.shadow_report()

    dut._log.info("before step: %s", format_report(before))
    dut._log.info("after step: %s", format_report(after_step))
    dut._log.info("after commit: %s", format_report(after_commit))
    for label, values in (("before the step", before), ("after the step", after_step),
                          ("after the commit", after_commit)):
        flagged = {name: value for name, value in warn_bits(values["WARN"]).items() if value}
        raised = {name: value for name, value in fault_bits(values["FAULT"]).items() if value}
        counted = {name: values[name] for name in RPR_COUNTERS if values[name]}
        assert not flagged and not raised and not counted, (
            f"{label}: WARN {flagged}, FAULT {raised}, counters {counted}; {format_report(values)}"
        )
        assert MAP.get("STATUS", "LOCK", values["STATUS"]) == 0, f"{label}: STATUS.LOCK set"
    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}"
    assert not rig.recorder.state_seen, f"voter counts left zero (first clock of each): {rig.recorder.state_seen}"
    # the shadow must be working for the counts to mean anything: in
    # regulation every main command lies inside bounds of a plausible width
    regulating = [entry for entry in rig.recorder.bounds if entry[0] >= regulate_clock]
    outside = [entry for entry in regulating if not entry[1] <= entry[2] <= entry[3]]
    widths = sorted(up - lo for _, lo, _, up in regulating)
    assert regulating and not outside, f"main commands outside the bounds (clock, L, main, U): {outside[:5]}"
    assert 2 * GUARD < widths[len(widths) // 2] < WIDTH, f"median bound width {widths[len(widths) // 2]}"
    # with no violation every voted command is the main one
    voted = dict(rig.recorder.voted_commands)
    main = rig.recorder.main_commands
    assert main, "no main command seen"
    missing = [clock for clock, _ in main[:-1] if clock + 1 not in voted]
    replaced = [(clock, duty, voted[clock + 1]) for clock, duty in main if voted.get(clock + 1, duty) != duty]
    assert not missing, f"no voted command one clock after the main ones of clocks {missing[:5]}"
    assert not replaced, f"voted command differs from the main one (clock, main, voted): {replaced[:5]}"
    findings = rig.check_interface()
    assert not findings, "\n".join(findings[:10])


def pick_integ_bit(integ, imin, imax):
    """A bit whose flip moves the integrator by at least 2048 duty LSB and
    keeps it inside its clamp, so the corrupt value survives the next
    accumulate."""
    for bit in range(INTEG_W - 2, INTEG_FRACTION + 10, -1):
        flipped = signed((integ & ((1 << INTEG_W) - 1)) ^ (1 << bit), INTEG_W)
        if imin << INTEG_FRACTION <= flipped <= imax << INTEG_FRACTION:
            return bit, flipped
    raise AssertionError(f"no bit of integrator {integ} flips inside its clamp")


@cocotb.test()
async def test_main_integrator_upset(dut):
    """A bit flip in the main integrator while regulating at 60 A: the vote
    replaces the command, the integrator is rolled back, the rail keeps
    regulating and the output stays within 20 mV and is back within 1% in
    10 us."""
    plant = BuckPlant(vout=0.0, load=60.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.regulate()
    before = await rig.shadow_report()
    assert not any(before[name] for name in RPR_COUNTERS), f"counts before the upset: {format_report(before)}"

    # deposit in the clock after the main command strobe, after the edge at
    # which the voter samples the main state for a re-anchor
    recorder = rig.recorder
    while True:
        await FallingEdge(dut.clk)
        if int(dut.pid_vld_s6.value):
            break
    handle = handle_at(dut, MAIN_INTEG)
    observed = handle_at(dut, MAIN_INTEG_NET)
    integ = signed(int(handle.value), INTEG_W)
    bit, flipped = pick_integ_bit(integ, MAP.reset("BANK0_IMIN"), MAP.reset("BANK0_IMAX"))
    upset_clock = rig.board.clock
    handle.value = flipped & ((1 << INTEG_W) - 1)
    await Timer(100, unit="ps")
    taken = signed(int(handle.value), INTEG_W)
    assert taken == flipped, f"the deposit into {MAIN_INTEG} did not take: {taken}, wanted {flipped}"
    dut._log.info("integrator %d flipped at bit %d to %d in clock %d", integ, bit, flipped, upset_clock)

    # the next update must accumulate from the upset value
    while True:
        await FallingEdge(dut.clk)
        if int(dut.pid_vld_s6.value):
            break
    following = signed(int(observed.value), INTEG_W)
    assert abs(following - flipped) < abs(following - integ), (
        f"the deposit into {MAIN_INTEG} did not reach the main integrator: {following} on the next update, "
        f"{integ} before and {flipped} deposited"
    )
    await rig.run(RETURN_TIME + 10e-6)
    after = await rig.shadow_report()
    dut._log.info("after the upset: %s", format_report(after))

    rolled_back = signed(int(observed.value), INTEG_W)
    deviation = recorder.deviation(upset_clock, len(recorder.vout))
    settled = recorder.last_outside(upset_clock, RETURN_BAND * SETPOINT)

    # the main commands after the upset that the vote replaced
    main = [(clock, duty) for clock, duty in recorder.main_commands if clock > upset_clock]
    voted = dict(recorder.voted_commands)
    replaced = [(clock, duty, voted.get(clock + 1)) for clock, duty in main[:6] if voted.get(clock + 1) != duty]

    dut._log.info("main commands after the upset and the voted ones (clock, main, voted): %s", replaced)
    dut._log.info("output moved %.2f mV, last outside 1%% at clock %s", deviation * 1e3, settled)
    # the state check reports the upset with the command that uses it, and
    # the repair rolls the main back at the next edge 0
    assert len(replaced) == 1, f"the vote replaced {replaced} of the first main commands after the upset"
    assert abs(rolled_back - integ) < abs(flipped - integ) // 2, (
        f"integrator {rolled_back} after rollback, {integ} before the upset, {flipped} upset"
    )
    assert deviation <= UPSET_MOVE_LIMIT, f"output moved {deviation * 1e3:.2f} mV"
    assert settled is None or settled - upset_clock <= clocks_for(RETURN_TIME), (
        f"output outside 1% until {(settled - upset_clock) * CLOCK_PERIOD * 1e6:.2f} us after the upset"
    )
    assert MAP.get("STATUS", "RUN", after["STATUS"]) == MAP.const("RUN_REGULATE"), "rail left REGULATE"
    assert not any(fault_bits(after["FAULT"]).values()), f"shadow fault raised: {format_report(after)}"
    assert warn_bits(after["WARN"])["VIOLATION"], f"no WARN.VIOLATION; {format_report(after)}"
    assert warn_bits(after["WARN"])["ROLLBACK"], f"no WARN.ROLLBACK; {format_report(after)}"
    assert warn_bits(after["WARN"])["STATE"], f"no WARN.STATE; {format_report(after)}"
    assert after["VIOLATIONS"] == 1, f"VIOLATIONS {after['VIOLATIONS']}"
    assert after["ROLLBACKS"] == 1, f"ROLLBACKS {after['ROLLBACKS']}"
    assert after["LOCKS"] == 0 and after["REJECTIONS"] == 0, format_report(after)
    assert not recorder.fault_low, f"fault_n_o low from clock {recorder.fault_low[0]}"
    findings = rig.check_interface()
    assert not findings, "\n".join(findings[:10])


MAIN_DSTATE = "u_pid.dstate"
DSTATE_W = 34
DSTATE_UPSET_BIT = 28


@cocotb.test()
async def test_main_dstate_upset(dut):
    """A flip of a high bit of the main derivative state while regulating at
    60 A, worth 4096 duty LSB: the state check reports it with the command
    that uses it, the vote replaces that command, and the repair brings back
    the derivative state with the integrator at the next edge 0, so the loop
    does not lock. The output stays within 20 mV and is back within 1% in
    10 us."""
    plant = BuckPlant(vout=0.0, load=60.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.regulate()
    before = await rig.shadow_report()
    assert not any(before[name] for name in RPR_COUNTERS), f"counts before the upset: {format_report(before)}"

    recorder = rig.recorder
    while True:
        await FallingEdge(dut.clk)
        if int(dut.pid_vld_s6.value):
            break
    handle = handle_at(dut, MAIN_DSTATE)
    dstate = signed(int(handle.value), DSTATE_W)
    flipped = signed((dstate & ((1 << DSTATE_W) - 1)) ^ (1 << DSTATE_UPSET_BIT), DSTATE_W)
    upset_clock = rig.board.clock
    handle.value = flipped & ((1 << DSTATE_W) - 1)
    await Timer(100, unit="ps")
    assert signed(int(handle.value), DSTATE_W) == flipped, f"the deposit into {MAIN_DSTATE} did not take"
    dut._log.info("derivative state %d flipped at bit %d to %d in clock %d", dstate, DSTATE_UPSET_BIT, flipped,
                  upset_clock)
    await rig.run(RETURN_TIME + 10e-6)
    after = await rig.shadow_report()
    dut._log.info("after the upset: %s", format_report(after))

    deviation = recorder.deviation(upset_clock, len(recorder.vout))
    settled = recorder.last_outside(upset_clock, RETURN_BAND * SETPOINT)
    main = [(clock, duty) for clock, duty in recorder.main_commands if clock > upset_clock]
    voted = dict(recorder.voted_commands)
    replaced = [(clock, duty, voted.get(clock + 1)) for clock, duty in main[:8] if voted.get(clock + 1) != duty]
    dut._log.info("main commands after the upset and the voted ones (clock, main, voted): %s", replaced)
    dut._log.info("output moved %.2f mV, last outside 1%% at clock %s", deviation * 1e3, settled)
    assert len(replaced) == 1, f"the vote replaced {replaced} of the first main commands after the upset"
    assert after["ROLLBACKS"] == 1 and after["LOCKS"] == 0, format_report(after)
    assert after["VIOLATIONS"] == 1 and after["REJECTIONS"] == 0, format_report(after)
    assert warn_bits(after["WARN"])["STATE"], f"no WARN.STATE; {format_report(after)}"
    assert not any(fault_bits(after["FAULT"]).values()), f"shadow fault raised: {format_report(after)}"
    assert MAP.get("STATUS", "RUN", after["STATUS"]) == MAP.const("RUN_REGULATE"), "rail left REGULATE"
    assert deviation <= UPSET_MOVE_LIMIT, f"output moved {deviation * 1e3:.2f} mV"
    assert settled is None or settled - upset_clock <= clocks_for(RETURN_TIME), (
        f"output outside 1% until {(settled - upset_clock) * CLOCK_PERIOD * 1e6:.2f} us after the upset"
    )
    assert not recorder.fault_low, f"fault_n_o low from clock {recorder.fault_low[0]}"
    findings = rig.check_interface()
    assert not findings, "\n".join(findings[:10])


UPPER_INTEG = "g_rpr.u_rpr.u_upper.integ"
SHADOW_INTEG_W = 20


@cocotb.test()
async def test_shadow_upset_inverts_bounds(dut):
    """DR-07 on the plant: the high bit and the sign bit of the upper
    channel's integrator flip. The pair is rejected once and repaired, the
    main command passes throughout and the output does not move."""
    plant = BuckPlant(vout=0.0, load=60.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.regulate()
    recorder = rig.recorder
    while True:
        await FallingEdge(dut.clk)
        if int(dut.pid_vld_s6.value):
            break
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    handle = handle_at(dut, UPPER_INTEG)
    before = int(handle.value)
    upset = before ^ (1 << (SHADOW_INTEG_W - 1)) ^ (1 << (SHADOW_INTEG_W - 2))
    handle.value = upset
    upset_clock = rig.board.clock
    await Timer(100, unit="ps")
    assert int(handle.value) == upset, f"the deposit into {UPPER_INTEG} did not take: {int(handle.value)}"
    await rig.run(10e-6)
    after = await rig.shadow_report()
    dut._log.info("upper integrator %d upset in clock %d; %s", signed(before, SHADOW_INTEG_W), upset_clock,
                  format_report(after))

    main = [(clock, duty) for clock, duty in recorder.main_commands if clock > upset_clock - FRAME]
    voted = dict(recorder.voted_commands)
    replaced = [(clock, duty, voted.get(clock + 1)) for clock, duty in main[:-1] if voted.get(clock + 1) != duty]
    deviation = recorder.deviation(upset_clock, len(recorder.vout))
    if any(lower > upper for clock, lower, _, upper in recorder.bounds if clock > upset_clock):
        cover_points.sample("corner.shadow_inverted", "inverted")
    assert not replaced, f"the vote changed the main command after a shadow upset: {replaced[:5]}"
    seen = recorder.state_seen
    assert list(seen) == ["rejection run"] and seen["rejection run"] > upset_clock, f"voter counts: {seen}"
    assert deviation <= RETURN_BAND * SETPOINT, f"output moved {deviation * 1e3:.2f} mV"
    assert not recorder.fault_low, f"fault_n_o low from clock {recorder.fault_low[0]}"
    assert warn_bits(after["WARN"])["REJECT"] and not warn_bits(after["WARN"])["VIOLATION"], format_report(after)
    assert after["REJECTIONS"] == 1 and after["VIOLATIONS"] == 0, format_report(after)
    findings = rig.check_interface()
    assert not findings, "\n".join(findings[:10])


@cocotb.test()
async def test_latency_with_vote(dut):
    """Error valid to PWM register load with the vote in the path: at most
    ten clocks, the same on every update."""
    plant = BuckPlant(vout=0.0, load=load_step(40e-6, 0.0, 100.0, 1.0))
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.commit([(MAP.addr("SS_SLEW"), MAX_SLEW)])
    await rig.write(MAP.addr("CTRL"), 1)
    await rig.run(60e-6)

    loads = rig.recorder.load_clocks
    assert loads, "dpwm_load never seen high"
    latencies = []
    missing = []
    position = 0
    end = rig.board.clock - FRAME
    for clock, _, _ in rig.board.error_adc.returns:
        if clock < loads[0] or clock >= end:
            continue
        while position < len(loads) and loads[position] <= clock:
            position += 1
        if position < len(loads) and loads[position] < clock + FRAME:
            # valid high in clock d is sampled at edge d + 1; the strobe seen
            # in clock m follows the load edge m
            latencies.append(loads[position] - (clock + 1))
        else:
            missing.append(clock)
    dut._log.info("latency: %d updates, %s clocks", len(latencies), sorted(set(latencies)))
    assert latencies, "no update measured"
    assert not missing, f"no PWM load within a frame of the error valid at clocks {missing[:5]}"
    assert max(latencies) <= LATENCY_LIMIT, f"latency up to {max(latencies)} clocks"
    assert len(set(latencies)) == 1, f"latency varies: {sorted(set(latencies))}"
    findings = rig.check_interface()
    assert not findings, "\n".join(findings[:10])


# converter latencies that the specification allows: every converter from 1
# to ADC_CFG.TIMEOUT clocks, the error converter changing by at most 7 clocks
# from one conversion to the next, and the pipelined current converter by at
# most one, since its samples are matched by their latency first
LATENCY_LOW = 1
LATENCY_HIGH = MAP.get("ADC_CFG", "TIMEOUT", MAP.reset("ADC_CFG"))
ERROR_LATENCY_CHANGE = 7
CURRENT_LATENCY = (1, 3, 1)
SPACING_RANGE = (FRAME - ERROR_LATENCY_CHANGE, FRAME + ERROR_LATENCY_CHANGE)
SHADOW_WARN = ("VIOLATION", "REJECT", "ROLLBACK", "STATE", "TAG")


@cocotb.test()
async def test_varying_converter_latency(dut):
    """DR-27: every converter answers with a latency drawn for each conversion
    within the range that the specification allows, so consecutive updates
    come 9 to 23 clocks apart. Through soft start, a 0 to 150 A step at 1 A/ns
    and a commit of new gains on the plant, every main, voted and trimmed
    command equals the model's, and no violation, rejection, rollback, state
    error or fault is raised."""
    plant = BuckPlant(vout=0.0)
    env = Env(dut)
    env.attach_plant(plant)
    seed = 271
    env.err.vary_latency(LATENCY_LOW, LATENCY_HIGH, seed, max_change=ERROR_LATENCY_CHANGE)
    for offset, adc in enumerate((env.vout, env.vin, env.temp)):
        adc.vary_latency(LATENCY_LOW, LATENCY_HIGH, seed + 1 + offset)
    env.iph.vary_latency(CURRENT_LATENCY[0], CURRENT_LATENCY[1], seed + 5, max_change=CURRENT_LATENCY[2])
    await env.start()
    await env.release_resets()
    quiet = MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG"))
    await bring_up(env, [(MAP.addr("ADC_CFG"), quiet)])
    await env.write_ok(MAP.addr("WARN"), (1 << 20) - 1)
    await env.until(lambda: env.pgood == 1, clocks_for(100e-6), "power good")
    await env.clocks(clocks_for(10e-6))

    plant.load_wave = load_step((plant.clock + 100) * plant.dt, 0.0, 150.0, 1.0)
    await env.clocks(clocks_for(40e-6))
    kp = MAP.reset(f"BANK{BANK_ALL_PHASES}_KP") * 5 // 4
    ki = MAP.reset(f"BANK{BANK_ALL_PHASES}_KI") * 3 // 2
    await env_commit(env, [(MAP.bank_addr(BANK_ALL_PHASES, "KP"), kp), (MAP.bank_addr(BANK_ALL_PHASES, "KI"), ki)])
    await env.clocks(clocks_for(20e-6))

    warn = await env.read_ok(MAP.addr("WARN"))
    fault = await env.read_ok(MAP.addr("FAULT"))
    counts = {name: await env.read_ok(MAP.addr(name)) for name in RPR_COUNTERS}
    spacings = [later - earlier for earlier, later in zip(env.updates, env.updates[1:])]
    dut._log.info(f"update spacings from {min(spacings)} to {max(spacings)} clocks, error latencies "
                  f"{sorted(set(env.err.latencies))}; counts {counts}, WARN {warn:#x}, FAULT {fault:#x}")

    check = PhaseCheck(env, evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre, shadow=True))
    check.model.run_at = env.run_at
    check.run()
    check.assert_clean()
    assert min(spacings) < FRAME < max(spacings), f"update spacings {sorted(set(spacings))} never varied"
    assert SPACING_RANGE[0] <= min(spacings) and max(spacings) <= SPACING_RANGE[1], (
        f"update spacings {min(spacings)} to {max(spacings)} outside {SPACING_RANGE}")
    raised = {name: MAP.get("WARN", name, warn) for name in SHADOW_WARN if MAP.get("WARN", name, warn)}
    assert not raised, f"warnings in a fault-free run: {raised}"
    assert fault == 0, f"FAULT {fault:#x}"
    assert not any(counts.values()), f"shadow counts in a fault-free run: {counts}"
    cases = {}
    for _, case in check.votes:
        cases[case] = cases.get(case, 0) + 1
    assert not set(cases) - {"inside", "close"}, f"model votes {cases}"


LOWER_INTEG = "g_rpr.u_rpr.u_lower.integ"
UPPER_INTEG = "g_rpr.u_rpr.u_upper.integ"
HELD_UMAX = 18000
DR32_UPSET_BIT = INTEG_FRACTION + 9


@cocotb.test()
async def test_held_integrator_upset_at_release(dut):
    """DR-32 under the re-anchor by agreement: with the error at its rail and
    the command held in the output clamp (UMAX 18000), the main integrator is
    upset by 512 duty LSB, and the error then falls back so the clamp
    releases. Every main, voted and trimmed command, the main integrator and
    both channel integrators equal the model's, which takes the same upset:
    the upset is reported within two updates, the main is rolled back, and
    the channels never take the upset value."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    channels = []
    lower_read = fast_reader(handle_at(dut, LOWER_INTEG))
    upper_read = fast_reader(handle_at(dut, UPPER_INTEG))

    def probe(env, clock):
        if env.read_net(VOTED_VALID) == 1:
            channels.append((clock, signed(lower_read() or 0, SHADOW_INTEG_W), signed(upper_read() or 0, SHADOW_INTEG_W)))
    env.hooks.append(probe)
    await env.start()
    await env.release_resets()
    quiet = MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG"))
    await bring_up(env, [(MAP.addr("ADC_CFG"), quiet), (MAP.bank_addr(BANK_ALL_PHASES, "UMAX"), HELD_UMAX)])
    await env.write_ok(MAP.addr("WARN"), (1 << 20) - 1)
    rise = [min(255, 8 * k) for k in range(33)]
    fall = [max(0, 255 - 6 * k) for k in range(44)]
    env.err_script.extend(rise + [255] * 160 + fall + [0] * 80)
    await env.clocks((len(rise) + 120) * FRAME)

    model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre, shadow=True)
    model.run_at = env.run_at
    edge = env.updates[-1] + 2 * FRAME
    handle = handle_at(dut, MAIN_INTEG)

    def deposit(env):
        handle.value = (int(handle.value) ^ (1 << DR32_UPSET_BIT)) & ((1 << INTEG_W) - 1)

    def model_upset(model):
        model.pid.integ = signed((model.pid.integ ^ (1 << DR32_UPSET_BIT)) & ((1 << INTEG_W) - 1), INTEG_W)
    env.at(edge + 10, deposit)
    model.deposits[edge + FRAME] = model_upset
    model.state_errors.add(edge + FRAME)
    await env.clocks((len(fall) + 120) * FRAME)
    warn = await env.read_ok(MAP.addr("WARN"))
    counts = {name: await env.read_ok(MAP.addr(name)) for name in RPR_COUNTERS}

    votes = {}
    original = model.update

    def update(e, run_before, run_compute=None, edge=None):
        duty = original(e, run_before, run_compute, edge)
        if model.vote is not None:
            votes[edge] = model.vote
        return duty
    model.update = update
    check = PhaseCheck(env, model)
    check.run()
    upset_edge = edge + FRAME
    held = [at for at, vote in votes.items() if vote.held]
    after = sorted((at, vote.case, vote.rollback) for at, vote in votes.items() if upset_edge <= at < upset_edge + 3 * FRAME)
    dut._log.info(f"votes from the upset update: {after}; WARN {warn:#x}; counts {counts}")
    differing = []
    for clock, lower, upper in channels:
        vote = votes.get(clock - evr_model.COMMAND_EDGE - 1)
        if vote is not None and (lower, upper) != (vote.lower.integ, vote.upper.integ):
            differing.append((clock, (lower, upper), (vote.lower.integ, vote.upper.integ)))
    assert upset_edge in held, "the command was not held in the output clamp at the upset"
    assert any(rollback for _, _, rollback in after[:2]), f"no rollback requested within two updates: {after}"
    assert not differing, f"channel integrators (clock, RTL, model): {differing[:5]}"
    assert any(at > upset_edge + 40 * FRAME and not vote.held for at, vote in votes.items()), "the clamp never released"
    assert MAP.get("WARN", "ROLLBACK", warn), f"no WARN.ROLLBACK: {warn:#x}"
    check.assert_clean()


# IMIN with its two lowest bits set, so clearing bits 16 and 17 of the main
# integrator at IMIN moves it 3 duty LSB below IMIN with its parity unchanged
ANCHOR_IMIN = 8003
ANCHOR_FLIP = 3 << INTEG_FRACTION


@cocotb.test()
async def test_reanchor_below_imin(dut):
    """With the error at -256 the main integrator sits at IMIN. A two-bit
    upset that the parity check cannot see moves it 3 duty LSB below IMIN
    between edge 3, which writes it, and edge 4, which samples it for the
    vote. The pair still agrees within FINE, so both channels are
    re-anchored, and the re-anchor rule clamps floor and ceiling of the
    upset value to IMIN in both. No count moves, and the next update
    clamps the main back to IMIN."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    channels = []
    lower_read = fast_reader(handle_at(dut, LOWER_INTEG))
    upper_read = fast_reader(handle_at(dut, UPPER_INTEG))

    def probe(env, clock):
        if env.read_net("adc_upd") == 1:
            channels.append((clock + 1, signed(lower_read() or 0, SHADOW_INTEG_W),
                             signed(upper_read() or 0, SHADOW_INTEG_W)))
    env.hooks.append(probe)
    await env.start()
    await env.release_resets()
    quiet = MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG"))
    await bring_up(env, [(MAP.addr("ADC_CFG"), quiet), (MAP.bank_addr(BANK_ALL_PHASES, "IMIN"), ANCHOR_IMIN)])
    await env.write_ok(MAP.addr("WARN"), (1 << 20) - 1)
    env.err_script.extend([MAP.const("ERR_MIN")] * 300)
    await env.clocks(200 * FRAME)
    low = ANCHOR_IMIN << INTEG_FRACTION
    assert env.read_net("pid_integ", INTEG_W) == low, f"pid_integ {env.read_net('pid_integ', INTEG_W)} at the rail"
    before = {name: await env.read_ok(MAP.addr(name)) for name in RPR_COUNTERS}

    edge = env.updates[-1] + 2 * FRAME
    handle = handle_at(dut, MAIN_INTEG)
    taken = []

    def deposit(env):
        value = int(handle.value)
        taken.append(value)
        handle.value = value ^ ANCHOR_FLIP
    env.at(edge + 3, deposit)
    await env.clocks(6 * FRAME)
    warn = await env.read_ok(MAP.addr("WARN"))
    after = {name: await env.read_ok(MAP.addr(name)) for name in RPR_COUNTERS}
    upset = low - ANCHOR_FLIP
    sampled = [integ for clock, _, integ in env.commands if edge < clock < edge + FRAME]
    following = [integ for clock, _, integ in env.commands if edge + FRAME < clock < edge + 2 * FRAME]
    anchored = [(lower, upper) for clock, lower, upper in channels if clock == edge + FRAME]

    # re-anchor rule: clamp(floor) for the lower channel, clamp(ceiling) for the upper
    expected = (max(ANCHOR_IMIN, upset >> INTEG_FRACTION), max(ANCHOR_IMIN, -((-upset) >> INTEG_FRACTION)))
    dut._log.info(f"main integrator {taken} before the upset, {sampled} with the vote, {following} next; "
                  f"channels {anchored} after the re-anchor, expected {expected}; WARN {warn:#x}; counts {after}")
    check = PhaseCheck(env)
    check.run(until_edge=edge - 1)
    check.assert_clean()
    assert taken == [low], f"the main integrator was {taken} at the upset, IMIN {low}"
    assert sampled == [upset], f"the vote update carried {sampled}, the upset value is {upset}"
    assert anchored == [expected], f"channel integrators {anchored} after the re-anchor, the rule gives {expected}"
    assert following == [low], f"the next update gave {following}, IMIN {low}"
    assert not MAP.get("WARN", "STATE", warn), f"the two-bit upset raised WARN.STATE: {warn:#x}"
    assert after == before, f"the shadow counted {before} -> {after}"


# two bits of the main integrator flipped together, which the parity check
# cannot see, move the command far outside the pair until the rollback of
# the third violation; the upset is made again on the update after it
LOCK_FLIP = 3 << (INTEG_FRACTION + 11)
LOCK_UPSETS = (0, 4, 8)
# channel integrator moves that invert the pair around the held command, with
# the lower channel farther from it, because the upper command stops at the
# clamp a little below the held command
FAR_LOWER_MOVE = 400
FAR_UPPER_MOVE = -400


@cocotb.test()
async def test_lock_rejects_pair_around_held_command(dut):
    """A two-bit upset of the main integrator gives three violations and a
    rollback, the same upset after it three more and a second rollback, and
    a third upset a violation in the relock window, so the voter enters lock. In lock the
    lower channel integrator is then raised and the upper one lowered, so
    the pair is inverted with the lower command at or above the held command
    C and the upper one below it. The vote holds C and re-anchors the lower
    channel, the one farther from C, from the upper one. Every main, voted
    and trimmed command and both channel integrators follow the model, which
    takes the same upsets."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    channels = []
    lower_read = fast_reader(handle_at(dut, LOWER_INTEG))
    upper_read = fast_reader(handle_at(dut, UPPER_INTEG))

    def probe(env, clock):
        if env.read_net(VOTED_VALID) == 1:
            channels.append((clock, signed(lower_read() or 0, SHADOW_INTEG_W),
                             signed(upper_read() or 0, SHADOW_INTEG_W)))
    env.hooks.append(probe)
    await env.start()
    await env.release_resets()
    quiet = MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG"))
    await bring_up(env, [(MAP.addr("ADC_CFG"), quiet)])
    await env.write_ok(MAP.addr("WARN"), (1 << 20) - 1)
    env.err_script.extend([(-1) ** k * (k % 5) for k in range(60)] + [0] * 400)
    await env.clocks(40 * FRAME)

    model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre, shadow=True)
    model.run_at = env.run_at
    main = handle_at(dut, MAIN_INTEG)
    first = env.updates[-1] + 2 * FRAME

    def main_upset(env):
        main.value = int(main.value) ^ LOCK_FLIP

    def model_main_upset(model):
        model.pid.integ = signed((model.pid.integ ^ LOCK_FLIP) & ((1 << INTEG_W) - 1), INTEG_W)
    for k in LOCK_UPSETS:
        env.at(first + k * FRAME + 10, main_upset)
        model.deposits[first + (k + 1) * FRAME] = model_main_upset
    await env.clocks((LOCK_UPSETS[-1] + 40) * FRAME)
    locked = read_state_bit(dut, LOCK_BIT)

    edge = env.updates[-1] + 2 * FRAME
    lower = handle_at(dut, LOWER_INTEG)
    upper = handle_at(dut, UPPER_INTEG)

    def channel_upset(env):
        lower.value = (signed(int(lower.value), SHADOW_INTEG_W) + FAR_LOWER_MOVE) & ((1 << SHADOW_INTEG_W) - 1)
        upper.value = (signed(int(upper.value), SHADOW_INTEG_W) + FAR_UPPER_MOVE) & ((1 << SHADOW_INTEG_W) - 1)

    def model_channel_upset(model):
        model.shadow.channels["lo"].integ += FAR_LOWER_MOVE
        model.shadow.channels["up"].integ += FAR_UPPER_MOVE
    env.at(edge + 10, channel_upset)
    upset_edge = edge + FRAME
    model.deposits[upset_edge] = model_channel_upset
    await env.clocks(12 * FRAME)

    votes = {}
    held = {}
    original = model.update

    def update(e, run_before, run_compute=None, edge=None):
        before = model.shadow.duty
        duty = original(e, run_before, run_compute, edge)
        if model.vote is not None:
            votes[edge] = model.vote
            held[edge] = before
        return duty
    model.update = update
    check = PhaseCheck(env, model)
    check.run()
    cases = [(at - upset_edge, vote.case) for at, vote in sorted(votes.items()) if at >= first]
    vote = votes.get(upset_edge)
    dut._log.info(f"lock bit {locked}; votes from the first upset {cases[:LOCK_UPSETS[-1] + 4]}")
    assert locked == 1, "the voter did not enter lock"
    assert vote is not None and vote.case == "lock_reject", f"vote at the channel upset: {vote and vote.case}"
    command = held[upset_edge]
    dut._log.info(f"held command {command}, lower {vote.lower.duty}, upper {vote.upper.duty}, "
                  f"re-anchored {vote.reanchor}")
    assert vote.upper.duty < command <= vote.lower.duty, \
        f"lower {vote.lower.duty} and upper {vote.upper.duty} do not lie on either side of C {command}"
    assert vote.lower.duty - command > command - vote.upper.duty, "the lower channel is not the farther one"
    assert vote.reanchor == "lo", f"the model re-anchored {vote.reanchor}"
    differing = []
    for clock, lower_value, upper_value in channels:
        seen = votes.get(clock - evr_model.COMMAND_EDGE - 1)
        if seen is not None and (lower_value, upper_value) != (seen.lower.integ, seen.upper.integ):
            differing.append((clock, (lower_value, upper_value), (seen.lower.integ, seen.upper.integ)))
    assert not differing, f"channel integrators (clock, RTL, model): {differing[:5]}"
    check.assert_clean()


def read_state_bit(dut, bit):
    return int(handle_at(dut, VOTER_STATE).value) >> bit & 1
