import math
import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from plant import CLOCK_PERIOD, FINE_BITS, FINE_MASK

ERROR_LSB = 1.25e-3
VOUT_LSB = 0.5e-3
VIN_LSB = 20e-3
CURRENT_LSB = 0.125
TEMPERATURE_LSB = 0.25
TEMPERATURE_ZERO = -40.0
DAC_LSB = 0.5e-3
CLOCK_PS = CLOCK_PERIOD * 1e12
FINE_PS = CLOCK_PS / 32.0


def quantize(value, low, high):
    """Round half up and clamp to [low, high]."""
    code = math.floor(value + 0.5)
    if code < low:
        return low
    if code > high:
        return high
    return code


def to_field(code, width):
    return code & ((1 << width) - 1)


def make_reader(handle, on_unknown):
    """Return a function that reads the handle as an unsigned int.

    The per-clock loop reads about ten ports, so the GPI binary string is read
    directly where the handle exposes it, which is three times faster than
    building a LogicArray.  An X or Z bit reads as 0 and calls on_unknown.
    """
    raw = getattr(handle, "_handle", None)
    fetch = getattr(raw, "get_signal_val_binstr", None)
    if fetch is None:

        def read_public():
            value = handle.value
            if value.is_resolvable:
                return int(value)
            on_unknown(handle)
            return 0

        return read_public

    def read():
        text = fetch()
        try:
            return int(text, 2)
        except ValueError:
            on_unknown(handle)
            return 0

    return read


def make_writer(handle):
    """Return a function that deposits an unsigned int on the handle.

    The model writes only at the falling edge, half a clock away from any
    edge that samples these inputs, so the value goes to the simulator
    directly instead of through cocotb's write queue, at half the cost.
    """
    raw = getattr(handle, "_handle", None)
    deposit = getattr(raw, "set_signal_val_int", None)
    if deposit is None:

        def write_public(value):
            handle.value = value

        return write_public

    def write(value):
        deposit(0, value)

    return write


class Converter:
    """One ADC channel with a fixed conversion latency, or with a latency
    drawn for each conversion after vary_latency().

    A start seen in clock n samples at the following rising edge, and the code
    is driven with valid during clock n + latency, so the controller captures
    it exactly latency clocks after the sampling edge.

    Fault options, all changeable while running:
    offset: codes added before rounding and clamping.
    stuck: a code returned whatever the input (None for normal operation).
    drop_valid: conversions are made but never returned (timeout).
    tag_xor: value XORed into the returned channel tag.
    """

    def __init__(self, name, latency, low, high, width, pipelined=False):
        self.name = name
        self.latency = latency
        self.low = low
        self.high = high
        self.width = width
        self.pipelined = pipelined
        self.offset = 0.0
        self.stuck = None
        self.drop_valid = False
        self.tag_xor = 0
        self.pending = deque()
        self.starts = 0
        self.returned = 0
        self.returns = []
        self.last_start = None
        self.last_code = None
        self.protocol_errors = []
        self.write_code = None
        self.write_valid = None
        self.write_tag = None
        self.valid_driven = False
        self.latency_range = None
        self.latency_rng = None
        self.last_latency = latency
        self.latencies = []

    def vary_latency(self, low, high, seed, max_change=None):
        """Draw the latency of every later conversion from low to high, and
        within max_change of the one before. A pipelined converter keeps its
        returns in start order, so a draw that would overtake the previous
        return is moved to the clock after it."""
        self.latency_range = (low, high, max_change)
        self.latency_rng = random.Random(seed)

    def _due(self, clock):
        if self.latency_range is None:
            return clock + self.latency
        low, high, max_change = self.latency_range
        if max_change is not None:
            low = max(low, self.last_latency - max_change)
            high = min(high, self.last_latency + max_change)
        due = clock + self.latency_rng.randint(low, high)
        if self.pending:
            due = max(due, self.pending[-1][0] + 1)
        return due

    def attach(self, code_handle, valid_handle, tag_handle=None):
        code_handle.value = 0
        valid_handle.value = 0
        self.write_code = make_writer(code_handle)
        self.write_valid = make_writer(valid_handle)
        if tag_handle is not None:
            tag_handle.value = 0
            self.write_tag = make_writer(tag_handle)

    def code_for(self, lsbs):
        if self.stuck is not None:
            return self.stuck
        return quantize(lsbs + self.offset, self.low, self.high)

    def start(self, clock, lsbs, tag=0):
        # a pipelined converter takes a start every two clocks, any other
        # one only when its last conversion has returned
        spacing = 2 if self.pipelined else self.last_latency + 1
        if self.last_start is not None and clock - self.last_start < spacing:
            self.protocol_errors.append((clock, f"{self.name} start {clock - self.last_start} clocks after the previous one"))
        self.last_start = clock
        self.starts += 1
        code = self.code_for(lsbs)
        self.last_code = code
        due = self._due(clock)
        self.last_latency = due - clock
        if self.latency_range is not None:
            self.latencies.append(self.last_latency)
        if not self.drop_valid:
            self.pending.append((due, code, tag ^ self.tag_xor))

    def unsolicited(self, clock, code, tag=0):
        """Return a code in the given clock with no start behind it."""
        self.pending.append((clock, code, tag))
        self.pending = deque(sorted(self.pending, key=lambda entry: entry[0]))

    def drive(self, clock):
        pending = self.pending
        while pending and pending[0][0] < clock:
            due, _, _ = pending.popleft()
            self.protocol_errors.append((clock, f"{self.name} return for clock {due} overlapped"))
        if pending and pending[0][0] == clock:
            _, code, tag = pending.popleft()
            self.write_code(to_field(code, self.width))
            if self.write_tag is not None:
                self.write_tag(tag & 7)
            self.write_valid(1)
            self.valid_driven = True
            self.returned += 1
            self.returns.append((clock, code, tag))
        elif self.valid_driven:
            self.write_valid(0)
            self.valid_driven = False


class Pulse:
    __slots__ = ("phase", "rise", "fall", "fine")

    def __init__(self, phase, rise, fall, fine):
        self.phase = phase
        self.rise = rise
        self.fall = fall
        self.fine = fine

    @property
    def on_ps(self):
        return (self.fall - self.rise) * CLOCK_PS + self.fine * FINE_PS

    def __repr__(self):
        return f"Pulse(phase={self.phase}, rise={self.rise}, fall={self.fall}, fine={self.fine}, on_ps={self.on_ps})"


class PulseMonitor:
    """Records every PWM pulse per phase as seen at the delay-cell output."""

    def __init__(self, phases):
        self.phases = phases
        self.pulses = [[] for _ in range(phases)]
        self.rise_clock = [None] * phases
        self.high_while_disabled = []
        self.previous_pwm = 0
        self.previous_fine = 0

    def sample(self, clock, pwm, enable, fine):
        changed = pwm ^ self.previous_pwm
        if pwm & ~enable:
            for k in range(self.phases):
                if pwm >> k & 1 and not enable >> k & 1:
                    self.high_while_disabled.append((clock, k))
        if changed:
            for k in range(self.phases):
                if not changed >> k & 1:
                    continue
                if pwm >> k & 1:
                    self.rise_clock[k] = clock
                elif self.rise_clock[k] is not None:
                    code = (self.previous_fine >> (FINE_BITS * k)) & FINE_MASK
                    self.pulses[k].append(Pulse(k, self.rise_clock[k], clock, code))
                    self.rise_clock[k] = None
        self.previous_pwm = pwm
        self.previous_fine = fine

    def all_pulses(self, since=0):
        return [p for phase in self.pulses for p in phase if p.rise >= since]

    def short_pulses(self, min_on_ps, since=0):
        return [p for p in self.all_pulses(since) if p.on_ps < min_on_ps]

    def short_gaps(self, min_off_ps, since=0):
        """Low times between consecutive pulses of a phase below the limit."""
        found = []
        for phase in self.pulses:
            for before, after in zip(phase, phase[1:]):
                if before.rise < since:
                    continue
                off_ps = (after.rise - before.fall) * CLOCK_PS - before.fine * FINE_PS
                if off_ps < min_off_ps:
                    found.append((before, after, off_ps))
        return found


class Board:
    """ADCs, reference DAC, power stages and delay cells around the controller."""

    def __init__(self, dut, plant, error_latency=4, monitor_latency=4, current_latency=3):
        self.dut = dut
        self.plant = plant
        self.phases = plant.phases
        self.clock = 0
        self.unknown_reads = 0
        self.observers = []
        self.monitor = PulseMonitor(self.phases)
        self.dac_code = 0
        self.dac_samples = []
        self._task = None

        self.error_adc = Converter("error", error_latency, -256, 255, 9)
        self.vout_adc = Converter("vout", monitor_latency, 0, 4095, 12)
        self.vin_adc = Converter("vin", monitor_latency, 0, 1023, 10)
        self.current_adc = Converter("current", current_latency, -512, 511, 10, pipelined=True)
        self.temperature_adc = Converter("temperature", monitor_latency, 0, 1023, 10)
        self.converters = [
            self.error_adc,
            self.vout_adc,
            self.vin_adc,
            self.current_adc,
            self.temperature_adc,
        ]

        self.error_adc.attach(dut.adc_err_code_i, dut.adc_err_valid_i)
        self.vout_adc.attach(dut.adc_vout_code_i, dut.adc_vout_valid_i)
        self.vin_adc.attach(dut.adc_vin_code_i, dut.adc_vin_valid_i)
        self.current_adc.attach(dut.adc_iph_code_i, dut.adc_iph_valid_i, dut.adc_iph_tag_i)
        self.temperature_adc.attach(dut.adc_temp_code_i, dut.adc_temp_valid_i)

        self.unknown_ports = set()
        self._pwm = make_reader(dut.pwm_o, self._unknown)
        self._enable = make_reader(dut.pwm_en_o, self._unknown)
        self._fine = make_reader(dut.fine_o, self._unknown)
        self._dac = make_reader(dut.dac_code_o, self._unknown)
        self._error_start = make_reader(dut.adc_err_start_o, self._unknown)
        self._vout_start = make_reader(dut.adc_vout_start_o, self._unknown)
        self._vin_start = make_reader(dut.adc_vin_start_o, self._unknown)
        self._current_start = make_reader(dut.adc_iph_start_o, self._unknown)
        self._current_select = make_reader(dut.adc_iph_sel_o, self._unknown)
        self._temperature_start = make_reader(dut.adc_temp_start_o, self._unknown)
        self._fine_word = 0

    def _unknown(self, handle):
        self.unknown_reads += 1
        self.unknown_ports.add(getattr(handle, "_name", repr(handle)))

    @property
    def reference(self):
        return self.dac_code * DAC_LSB

    @property
    def protocol_errors(self):
        return [error for converter in self.converters for error in converter.protocol_errors]

    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._run())
        return self._task

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    async def _run(self):
        # wake only at the falling edge, where the controller's flop outputs
        # hold this clock's values and inputs written now are sampled at the
        # next rising edge, so no write can race an edge
        falling = FallingEdge(self.dut.clk)
        while True:
            await falling
            self.cycle()

    def cycle(self):
        clock = self.clock
        plant = self.plant

        # power stages and delay cells
        pwm = self._pwm()
        enable = self._enable()
        if pwm:
            self._fine_word = self._fine()
        self.monitor.sample(clock, pwm, enable, self._fine_word)
        plant.step(pwm, enable, self._fine_word)

        # returns due in this clock
        for converter in self.converters:
            if converter.pending or converter.valid_driven:
                converter.drive(clock)

        # new conversions sample the plant at the coming rising edge
        if self._error_start():
            self.dac_code = self._dac()
            self.dac_samples.append((clock, self.dac_code))
            self.error_adc.start(clock, (self.dac_code * DAC_LSB - plant.vout) / ERROR_LSB)
        if self._vout_start():
            self.vout_adc.start(clock, plant.vout / VOUT_LSB)
        if self._vin_start():
            self.vin_adc.start(clock, plant.vin / VIN_LSB)
        if self._current_start():
            channel = self._current_select()
            if channel < self.phases:
                value = plant.current[channel] / CURRENT_LSB
            else:
                value = 0.0
                self.current_adc.protocol_errors.append((clock, f"current start for channel {channel}"))
            self.current_adc.start(clock, value, channel)
        if self._temperature_start():
            self.temperature_adc.start(clock, (plant.temperature - TEMPERATURE_ZERO) / TEMPERATURE_LSB)

        for observer in self.observers:
            observer(self)
        self.clock = clock + 1
