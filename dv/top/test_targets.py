import json
import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from pins import CLOCK_PS, VOUT_LSB, Board, make_reader
from plant import CLOCK_PERIOD, BuckPlant, load_step

# the minimal build writes its figures beside the default build's
MINIMAL = "EVR_HAS_RPR=0" in os.environ.get("EVR_BENCH_PARAMS", "").split()
RESULTS_DIR = Path(__file__).resolve().parents[2] / "build" / "targets"
if MINIMAL:
    RESULTS_DIR = RESULTS_DIR / "minimal"
MAKE_TARGET = "make test BENCH=targets_min" if MINIMAL else "make test BENCH=targets"

# registers and reset values, from the register map
CTRL = 0x008
COMMIT = 0x00C
SS_SLEW = 0x108
SD_SLEW = 0x10C
VID_RESET = 1500
SS_SLEW_RESET = 31457
OV_LIMIT_RESET = 1800
PGOOD_WINDOW_RESET = 60
PGOOD_DELAY_RESET = 104
PWM_PERIOD_RESET = 416
MIN_ON_RESET = 10
MIN_OFF_RESET = 10
FRAME = 16

# targets from the requirements
LOAD_STEP_LIMIT = 45e-3
SETTLE_TIME = 30e-6
SETTLE_BAND = 0.01
LATENCY_LIMIT = 10

SETPOINT = VID_RESET * VOUT_LSB


def clocks_for(seconds):
    return int(round(seconds / CLOCK_PERIOD))


def write_result(name, figures):
    RESULTS_DIR.mkdir(parents=True, exist_ok=True)
    path = RESULTS_DIR / f"{name}.json"
    path.write_text(json.dumps(figures, indent=2, sort_keys=True) + "\n")
    return path


class Recorder:
    """Per-clock observer of the output, status pins and the PWM load strobe."""

    def __init__(self, dut):
        self.unknown = []
        self._pgood = make_reader(dut.pgood_o, self.unknown.append)
        self._fault_n = make_reader(dut.fault_n_o, self.unknown.append)
        self._load = make_reader(dut.dpwm_load, self.unknown.append)
        self.vout_max = -1.0
        self.vout_max_clock = None
        self.pgood = 0
        self.pgood_edges = []
        self.fault_low = []
        self.load_clocks = []
        self.window_start = None
        self.window_settle = None
        self.window_peak = 0.0
        self.window_peak_clock = None
        self.settle_peak = 0.0
        self.settle_peak_clock = None

    def watch_step(self, start_clock, settle_clock):
        self.window_start = start_clock
        self.window_settle = settle_clock
        self.window_peak = 0.0
        self.settle_peak = 0.0

    def __call__(self, board):
        clock = board.clock
        vout = board.plant.vout
        if vout > self.vout_max:
            self.vout_max = vout
            self.vout_max_clock = clock

        pgood = self._pgood()
        if pgood != self.pgood:
            self.pgood_edges.append((clock, pgood))
            self.pgood = pgood
        if not self._fault_n():
            self.fault_low.append(clock)
        if self._load():
            self.load_clocks.append(clock)

        if self.window_start is not None and clock >= self.window_start:
            deviation = abs(vout - SETPOINT)
            if deviation > self.window_peak:
                self.window_peak = deviation
                self.window_peak_clock = clock
            if clock >= self.window_settle and deviation > self.settle_peak:
                self.settle_peak = deviation
                self.settle_peak_clock = clock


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

        # outputs come from a random state until the core reset is seen, so
        # the board and its checks start at the first edge in reset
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

    async def run(self, seconds):
        await Timer(clocks_for(seconds) * 3, unit="ns")

    async def run_until(self, condition, limit_seconds, step_seconds=1e-6):
        """Run until condition() holds, checked every step, or the limit passes."""
        waited = 0.0
        while waited < limit_seconds:
            if condition():
                return True
            await self.run(step_seconds)
            waited += step_seconds
        return condition()

    async def status_report(self):
        """STATUS, FAULT, WARN and ADC_CAUSE as read over APB, for messages."""
        names = {"STATUS": 0x010, "FAULT": 0x014, "WARN": 0x018, "ADC_CAUSE": 0x028}
        values = {name: await self.read(address) for name, address in names.items()}
        return " ".join(f"{name}=0x{value:x}" for name, value in values.items())

    def check_interface(self):
        """Known outputs and ADC starts within the converters' rules."""
        findings = []
        board = self.board
        if board.unknown_reads:
            findings.append(f"X or Z on outputs: {sorted(board.unknown_ports)}")
        if self.recorder.unknown:
            findings.append(f"X or Z on observed nets: {len(self.recorder.unknown)} reads")
        for clock, message in board.protocol_errors:
            findings.append(f"ADC protocol at clock {clock}: {message}")
        return findings

    def check_pulses(self, since):
        """Pulse rules of the PWM section; returns a list of findings."""
        findings = self.check_interface()
        monitor = self.board.monitor
        for clock, phase in monitor.high_while_disabled:
            findings.append(f"pwm_o[{phase}] high while pwm_en_o[{phase}] low at clock {clock}")
        for pulse in monitor.short_pulses(MIN_ON_RESET * CLOCK_PS, since):
            findings.append(f"pulse shorter than MIN_ON: {pulse}")
        for before, after, off_ps in monitor.short_gaps(MIN_OFF_RESET * CLOCK_PS, since):
            findings.append(f"low time {off_ps} ps below MIN_OFF between {before} and {after}")
        findings += period_findings(monitor, since)
        return findings


def period_findings(monitor, since):
    """At most one pulse per period, each rising at its period start.

    With eight fixed phases slot k is phase k and its period starts when the
    counter equals k x P / 8.  The counter phase is taken from the rises
    themselves, as the most common remainder of (rise - offset) modulo P.
    A rise may wait up to MIN_OFF clocks after its period start.
    """
    period = PWM_PERIOD_RESET
    offsets = [(k * period * ((65536 + 7) // 8)) >> 16 for k in range(monitor.phases)]
    pulses = monitor.all_pulses(since)
    remainders = {}
    for pulse in pulses:
        remainder = (pulse.rise - offsets[pulse.phase]) % period
        remainders[remainder] = remainders.get(remainder, 0) + 1
    if not remainders:
        return []
    origin = max(remainders, key=remainders.get)

    findings = []
    for phase in monitor.pulses:
        phase = [pulse for pulse in phase if pulse.rise >= since]
        for before, after in zip(phase, phase[1:]):
            if after.rise - before.rise < period - MIN_OFF_RESET:
                findings.append(f"two pulses {after.rise - before.rise} clocks apart: {before} {after}")
    for pulse in pulses:
        late = (pulse.rise - offsets[pulse.phase] - origin) % period
        if late > MIN_OFF_RESET:
            findings.append(f"rise {late} clocks after its period start: {pulse}")
    return findings


def expected_soft_start_codes(slew, target):
    """DAC code on each soft-start update: R steps by the slew and lands on the target."""
    codes = []
    reference = 0
    while reference != target << 16:
        reference = min(reference + slew, target << 16)
        codes.append(reference >> 16)
    return codes


def latency_figures(board, recorder, since):
    """Clocks from the edge that samples the error valid to the PWM load edge."""
    loads = recorder.load_clocks
    latencies = []
    missing = []
    position = 0
    for clock, _, _ in board.error_adc.returns:
        if clock < since:
            continue
        while position < len(loads) and loads[position] <= clock:
            position += 1
        if position < len(loads) and loads[position] < clock + FRAME:
            # the valid is high in clock d and sampled at edge d + 1;
            # the load strobe is first high in clock m, after load edge m
            latencies.append(loads[position] - (clock + 1))
        else:
            missing.append(clock)
    return latencies, missing


def window_filled(returns, since):
    """Clock of the Vout return that completes DELAY consecutive in-window samples."""
    count = 0
    for clock, code, _ in returns:
        if clock < since:
            continue
        if abs(code - VID_RESET) <= PGOOD_WINDOW_RESET:
            count += 1
            if count == PGOOD_DELAY_RESET:
                return clock
        else:
            count = 0
    return None


async def soft_start(rig):
    await rig.write(CTRL, 1)
    reached = await rig.run_until(lambda: rig.recorder.pgood == 1, 240e-6)
    return reached


@cocotb.test()
async def test_soft_start(dut):
    """Soft start from 0 V to 0.75 V at the reset configuration."""
    plant = BuckPlant(vout=0.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    enable_clock = rig.board.clock
    reached = await soft_start(rig)
    await rig.run(10e-6)
    recorder = rig.recorder
    board = rig.board
    status = await rig.status_report()
    dut._log.info(f"after soft start: {status}")

    # reference against its own model, one DAC sample per update
    samples = [code for clock, code in board.dac_samples if clock >= enable_clock]
    first = next((i for i, code in enumerate(samples) if code), None)
    assert first is not None, "DAC code never left zero"
    expected = expected_soft_start_codes(SS_SLEW_RESET, VID_RESET)
    start = next(i for i, code in enumerate(expected) if code)
    seen = samples[first:first + len(expected) - start]
    mismatches = [
        (i, want, got) for i, (want, got) in enumerate(zip(expected[start:], seen)) if want != got
    ]
    drops = [
        (clock, before, after)
        for (_, before), (clock, after) in zip(board.dac_samples, board.dac_samples[1:])
        if clock >= enable_clock and after < before
    ]
    assert not drops, f"DAC code fell (clock, before, after): {drops[:5]}; {status}"
    assert not mismatches, f"soft-start DAC codes differ (update, expected, seen): {mismatches[:5]}"
    assert samples[-1] == VID_RESET

    # no overshoot past the OV limit
    ov_limit = OV_LIMIT_RESET * VOUT_LSB
    assert recorder.vout_max < ov_limit, f"Vout peaked at {recorder.vout_max:.4f} V at clock {recorder.vout_max_clock}"
    assert not recorder.fault_low, f"fault_n_o low from clock {recorder.fault_low[0]}"

    # power good counts in-window Vout samples taken in REGULATE only; the
    # reference lands on the target within one update of REGULATE, so the
    # count may start one sample either side of the first target code
    assert reached, "pgood_o never rose"
    pgood_clock = next(clock for clock, level in recorder.pgood_edges if level)
    target_clock = next(clock for clock, code in board.dac_samples if code == VID_RESET)
    earliest = window_filled(board.vout_adc.returns, target_clock - FRAME)
    latest = window_filled(board.vout_adc.returns, target_clock + FRAME)
    assert latest is not None, "Vout never held in the power-good window"
    assert earliest < pgood_clock <= latest + 2, (
        f"pgood_o rose at clock {pgood_clock}, expected after {earliest} and by {latest + 2}"
    )
    assert [level for _, level in recorder.pgood_edges] == [1], "pgood_o dropped"

    findings = rig.check_interface()
    ramp_us = (target_clock - enable_clock) * CLOCK_PERIOD * 1e6
    figures = {
        "make_target": MAKE_TARGET,
        "vout_peak_v": round(recorder.vout_max, 6),
        "ov_limit_v": ov_limit,
        "enable_to_target_us": round(ramp_us, 3),
        "target_to_pgood_us": round((pgood_clock - target_clock) * CLOCK_PERIOD * 1e6, 3),
    }
    write_result("soft_start", figures)
    dut._log.info(f"soft start: {figures}")
    assert not findings, "\n".join(findings[:10])


@cocotb.test()
async def test_load_step(dut):
    """0 to 150 A at 1 A/ns: within 45 mV, and within 1% after 30 us."""
    plant = BuckPlant(vout=0.0)
    rig = Rig(dut, plant)
    await rig.bring_up()
    reached = await soft_start(rig)
    assert reached, f"pgood_o never rose; {await rig.status_report()}"
    await rig.run(20e-6)

    step_time = (rig.board.clock + 100) * CLOCK_PERIOD
    plant.load_wave = load_step(step_time, 0.0, 150.0, 1.0)
    step_clock = clocks_for(step_time)
    settle_clock = step_clock + clocks_for(SETTLE_TIME)
    rig.recorder.watch_step(step_clock, settle_clock)
    await rig.run(SETTLE_TIME + 30e-6)

    recorder = rig.recorder
    peak = recorder.window_peak
    settled = recorder.settle_peak
    figures = {
        "make_target": MAKE_TARGET,
        "load_step_a": 150.0,
        "slew_a_per_ns": 1.0,
        "peak_deviation_mv": round(peak * 1e3, 3),
        "peak_after_us": round((recorder.window_peak_clock - step_clock) * CLOCK_PERIOD * 1e6, 3),
        "deviation_after_30us_mv": round(settled * 1e3, 3),
        "limit_mv": LOAD_STEP_LIMIT * 1e3,
        "settle_band_mv": SETTLE_BAND * SETPOINT * 1e3,
        "load_current_end_a": round(plant.load_current, 3),
        "inductor_current_end_a": round(plant.total_current, 3),
        "target_met": peak <= LOAD_STEP_LIMIT and settled <= SETTLE_BAND * SETPOINT,
    }
    path = write_result("load_step", figures)
    dut._log.info(f"load step: {figures} written to {path}")

    findings = rig.check_interface()
    assert not recorder.fault_low, f"fault_n_o low from clock {recorder.fault_low[0]}; {await rig.status_report()}"
    assert peak <= LOAD_STEP_LIMIT, f"output moved {peak * 1e3:.2f} mV from the setpoint"
    assert settled <= SETTLE_BAND * SETPOINT, (
        f"output {settled * 1e3:.2f} mV away at clock {recorder.settle_peak_clock}, 30 us after the step"
    )
    assert not findings, "\n".join(findings[:10])


@cocotb.test()
async def test_update_latency(dut):
    """Error valid to PWM register load on every update, at most ten clocks."""
    plant = BuckPlant(vout=0.0, load=load_step(60e-6, 0.0, 100.0, 1.0))
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.write(SS_SLEW, 8 * SS_SLEW_RESET)
    await rig.write(COMMIT, 1)
    await rig.run(1e-6)
    await rig.write(CTRL, 1)
    await rig.run(80e-6)

    recorder = rig.recorder
    first_load = recorder.load_clocks[0] if recorder.load_clocks else None
    assert first_load is not None, "dpwm_load never seen high"
    latencies, missing = latency_figures(rig.board, recorder, first_load)
    figures = {
        "make_target": MAKE_TARGET,
        "updates": len(latencies),
        "latency_min_clocks": min(latencies) if latencies else None,
        "latency_max_clocks": max(latencies) if latencies else None,
        "limit_clocks": LATENCY_LIMIT,
        "updates_without_load": len(missing),
    }
    write_result("latency", figures)
    dut._log.info(f"latency: {figures}")
    assert latencies, "no update measured"
    assert not missing, f"no PWM load within a frame of the error valid at clocks {missing[:5]}"
    assert max(latencies) <= LATENCY_LIMIT, f"latency up to {max(latencies)} clocks"
    assert len(set(latencies)) == 1, f"latency varies: {sorted(set(latencies))}"
    findings = rig.check_interface()
    assert not findings, "\n".join(findings[:10] + [await rig.status_report()])


@cocotb.test()
async def test_pulse_rules(dut):
    """Minimum on and off times, one pulse per period, no PWM on a disabled phase."""
    plant = BuckPlant(vout=0.0, load=load_step(50e-6, 0.0, 150.0, 1.0, hold=20e-6))
    rig = Rig(dut, plant)
    await rig.bring_up()
    await rig.write(SS_SLEW, 8 * SS_SLEW_RESET)
    await rig.write(SD_SLEW, 8 * SS_SLEW_RESET)
    await rig.write(COMMIT, 1)
    await rig.run(1e-6)
    enable_clock = rig.board.clock
    await rig.write(CTRL, 1)
    await rig.run(100e-6)

    # soft stop ends in OFF with every phase tri-stated
    stop_clock = rig.board.clock
    await rig.write(CTRL, 0)
    await rig.run(40e-6)
    quiet_clock = rig.board.clock - clocks_for(10e-6)

    monitor = rig.board.monitor
    status = await rig.status_report()
    dut._log.info(f"after soft stop: {status}")
    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {status}"
    pulses = monitor.all_pulses(enable_clock)
    assert pulses, "no pulses"

    # every phase switches in regulation; a period may lack its pulse only
    # where the duty word is below MIN_ON, as on the load release
    regulated = (enable_clock + clocks_for(40e-6), stop_clock)
    periods = (regulated[1] - regulated[0]) / PWM_PERIOD_RESET
    for phase in range(plant.phases):
        count = sum(1 for p in monitor.pulses[phase] if regulated[0] <= p.rise < regulated[1])
        assert count >= 0.8 * periods, f"phase {phase}: {count} pulses in {periods:.1f} periods"
    late = [p for p in pulses if p.fall >= quiet_clock]
    assert not late, f"pulses after soft stop: {late[:3]}"
    assert int(dut.pwm_en_o.value) == 0, "a phase still enabled after soft stop"
    assert rig.board.monitor.rise_clock == [None] * plant.phases, "pwm_o still high after soft stop"

    on_times = [pulse.on_ps for pulse in pulses]
    findings = rig.check_pulses(since=enable_clock)
    figures = {
        "make_target": MAKE_TARGET,
        "pulses": len(pulses),
        "on_time_min_ps": min(on_times),
        "on_time_max_ps": max(on_times),
        "min_on_ps": MIN_ON_RESET * CLOCK_PS,
        "min_off_ps": MIN_OFF_RESET * CLOCK_PS,
        "rule_findings": len(findings),
    }
    write_result("pulses", figures)
    dut._log.info(f"pulses: {figures}")
    summary = [f"{len(findings)} findings in all", await rig.status_report()]
    assert not findings, "\n".join(findings[:10] + summary)
