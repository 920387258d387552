import json
import os
from array import array
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

import cover_points
import regmap
from pins import CLOCK_PS, VOUT_LSB, Board, make_reader
from plant import CLOCK_PERIOD

MINIMAL = "EVR_HAS_RPR=0" in os.environ.get("EVR_BENCH_PARAMS", "").split()
RESULTS_ROOT = Path(__file__).resolve().parents[2] / "build" / "results"

MAP = regmap.RegMap()
FRAME = MAP.const("FRAME_LEN")
PERIOD_RESET = MAP.get("PWM_PERIOD", "PWM_PERIOD", MAP.reset("PWM_PERIOD"))
MIN_ON_RESET = MAP.get("PWM_MIN", "MIN_ON", MAP.reset("PWM_MIN"))
MIN_OFF_RESET = MAP.get("PWM_MIN", "MIN_OFF", MAP.reset("PWM_MIN"))
VID_RESET = MAP.reset("VID")
SETPOINT = VID_RESET * VOUT_LSB
MAX_SLEW = (1 << 18) - 1
DWELL_UPDATES = 416
UPDATE_SECONDS = 48e-9

# bounds of "DVID transitions" in the specification: overshoot past the new
# VID in the direction of the ramp, counter-swing to the other side, and
# settling time, by slew in mV/us and direction (True upward)
DVID_BOUNDS = {
    (40, True): (30e-3, 10e-3, 10e-6),
    (40, False): (15e-3, 13e-3, 12e-6),
    (1, True): (3e-3, 3e-3, 10e-6),
    (1, False): (3e-3, 3e-3, 10e-6),
}


def clocks_for(seconds):
    return int(round(seconds / CLOCK_PERIOD))


def slew_word(mv_per_us):
    """DVID_SLEW for a slew in mV/us: 0.5 mV codes per update, 16 fraction bits."""
    return round(mv_per_us * 1e-3 / 1e-6 * UPDATE_SECONDS / VOUT_LSB * 65536)


def microseconds(clocks):
    return round(clocks * CLOCK_PERIOD * 1e6, 3)


def write_result(bench, name, figures):
    """Figures of one measured run, as JSON under build/results/<bench>."""
    folder = RESULTS_ROOT / bench
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"{name}.json"
    path.write_text(json.dumps(figures, indent=2, sort_keys=True) + "\n")
    return path


class Recorder:
    """Per-clock observer of the output, the status pins, the stage enables
    and the PWM load strobe."""

    def __init__(self, dut, keep_vout=False):
        self.unknown = []
        self._pgood = make_reader(dut.pgood_o, self.unknown.append)
        self._fault_n = make_reader(dut.fault_n_o, self.unknown.append)
        self._load = make_reader(dut.dpwm_load, self.unknown.append)
        self._enable = make_reader(dut.pwm_en_o, self.unknown.append)
        self.keep_vout = keep_vout
        self.vout = array("d")
        self.first_clock = None
        self.vout_max = -1.0
        self.vout_max_clock = None
        self.pgood = 0
        self.pgood_edges = []
        self.fault_low = []
        self.load_clocks = []
        self.enable_mask = None
        self.enable_changes = []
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

    def vout_at(self, clock):
        return self.vout[clock - self.first_clock]

    def vout_between(self, start, end):
        start = max(start, self.first_clock)
        end = min(end, self.first_clock + len(self.vout))
        return self.vout[start - self.first_clock:end - self.first_clock]

    def __call__(self, board):
        clock = board.clock
        vout = board.plant.vout
        if self.keep_vout:
            if self.first_clock is None:
                self.first_clock = clock
            self.vout.append(vout)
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
        enable = self._enable()
        if enable != self.enable_mask:
            self.enable_changes.append((clock, enable))
            self.enable_mask = enable

        if self.window_start is not None and clock >= self.window_start:
            deviation = abs(vout - SETPOINT)
            if deviation > self.window_peak:
                self.window_peak = deviation
                self.window_peak_clock = clock
            if clock >= self.window_settle and deviation > self.settle_peak:
                self.settle_peak = deviation
                self.settle_peak_clock = clock


class Rig:
    """The controller on the buck plant, with an APB master."""

    def __init__(self, dut, plant, keep_vout=False):
        self.dut = dut
        self.plant = plant
        self.map = MAP
        self.board = Board(dut, plant)
        self.recorder = Recorder(dut, keep_vout)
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

    @property
    def clock(self):
        return self.board.clock

    async def write(self, address, value):
        await self.apb.write(address, value)

    async def read(self, address):
        data = await self.apb.read(address)
        if isinstance(data, bytes):
            return int.from_bytes(data, "little")
        return int(data)

    async def commit(self, writes, limit=200):
        """Shadow writes, a commit, and a wait until it has landed."""
        for address, value in writes:
            await self.write(address, value)
        await self.write(self.map.addr("COMMIT"), 1)
        for _ in range(limit):
            if await self.read(self.map.addr("COMMIT")) == 0:
                return
        raise AssertionError(f"commit still pending after {limit} reads")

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
        names = ("STATUS", "FAULT", "WARN", "ADC_CAUSE", "PHASE_FAULT")
        values = {name: await self.read(self.map.addr(name)) for name in names}
        return " ".join(f"{name}=0x{value:x}" for name, value in values.items())

    async def soft_start(self, slew=None, limit_seconds=240e-6):
        """Enable and wait for power good; a slew is committed first."""
        if slew is not None:
            await self.commit([(self.map.addr("SS_SLEW"), slew)])
        await self.write(self.map.addr("CTRL"), 1)
        return await self.run_until(lambda: self.recorder.pgood == 1, limit_seconds)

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

    def check_pulses(self, since, min_on=MIN_ON_RESET, min_off=MIN_OFF_RESET):
        """Minimum times and no PWM high on a disabled stage; returns findings."""
        findings = self.check_interface()
        monitor = self.board.monitor
        for clock, phase in monitor.high_while_disabled:
            if clock >= since:
                findings.append(f"pwm_o[{phase}] high while pwm_en_o[{phase}] low at clock {clock}")
        for pulse in monitor.short_pulses(min_on * CLOCK_PS, since):
            findings.append(f"pulse shorter than MIN_ON: {pulse}")
        for before, after, off_ps in monitor.short_gaps(min_off * CLOCK_PS, since):
            findings.append(f"low time {off_ps} ps below MIN_OFF between {before} and {after}")
        self._sample_pulse_limits(since, min_on, min_off)
        return findings

    def _sample_pulse_limits(self, since, min_on, min_off):
        """Cover points of the pulses that the checks above judged."""
        monitor = self.board.monitor
        if monitor.short_pulses((min_on + 1) * CLOCK_PS, since):
            cover_points.sample("invariant.pulse_limits", "min on")
        if monitor.short_gaps((min_off + 1) * CLOCK_PS, since):
            cover_points.sample("invariant.pulse_limits", "min off")
        full = (1 << self.board.phases) - 1
        changes = self.recorder.enable_changes
        pulses = monitor.all_pulses(since)
        for index, (clock, mask) in enumerate(changes):
            end = changes[index + 1][0] if index + 1 < len(changes) else self.board.clock
            if end <= since or mask is None or mask in (0, full):
                continue
            # a phase held disabled while an enabled one pulsed
            if any(clock <= pulse.rise < end and mask >> pulse.phase & 1 for pulse in pulses):
                cover_points.sample("invariant.pwm_off", "disabled")
                break


def counter_origin(monitor, since, period=PERIOD_RESET):
    """Clock residue of the period counter's zero. Slot 0 has offset 0 at
    every count, so its rises give the most common residue."""
    residues = {}
    for pulse in monitor.all_pulses(since):
        residue = pulse.rise % period
        residues[residue] = residues.get(residue, 0) + 1
    if not residues:
        return None
    return max(residues, key=residues.get)


def second_pulses(monitor, since, period=PERIOD_RESET):
    """Pulses that rise in a counter period in which their phase has already
    risen."""
    origin = counter_origin(monitor, since, period)
    if origin is None:
        return []
    findings = []
    for phase in monitor.pulses:
        seen = {}
        for pulse in phase:
            if pulse.rise < since:
                continue
            cycle = (pulse.rise - origin) // period
            if cycle in seen:
                findings.append(f"second pulse in one period: {seen[cycle]} then {pulse}")
            seen[cycle] = pulse
    return findings


def count_changes(recorder, since, settle):
    """Changes of the number of enabled stages that hold for at least settle
    clocks, as (clock, count before, count after). Taken at the ports, so a
    rotation, which keeps the count, is not one."""
    runs = []
    for clock, mask in recorder.enable_changes:
        if mask is None:
            continue
        count = bin(mask).count("1")
        if not runs or runs[-1][1] != count:
            runs.append((clock, count))
    stable = []
    for index, (clock, count) in enumerate(runs):
        end = runs[index + 1][0] if index + 1 < len(runs) else None
        if end is not None and end - clock < settle:
            continue
        if stable and stable[-1][1] == count:
            continue
        stable.append((clock, count))
    changes = []
    for (_, before), (clock, after) in zip(stable, stable[1:]):
        if clock >= since:
            changes.append((clock, before, after))
    return changes


def phase_cfg(installed=0xFF, manage=1, rotate=0):
    word = MAP.reset("PHASE_CFG")
    word = MAP.put("PHASE_CFG", "INSTALLED", installed, word)
    word = MAP.put("PHASE_CFG", "MANAGE", manage, word)
    return MAP.put("PHASE_CFG", "ROTATE", rotate, word)


def ph_timing(dwell=DWELL_UPDATES, rotate=MAP.get("PH_TIMING", "ROTATE", MAP.reset("PH_TIMING"))):
    return MAP.put("PH_TIMING", "ROTATE", rotate, MAP.put("PH_TIMING", "DWELL", dwell, 0))
