import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from dpwm_model import (
    COARSE_BITS,
    DUTY_BITS,
    FINE_BITS,
    FINE_STEPS,
    DITHER_BITS,
    UNITS_PER_CLOCK,
    DpwmModel,
    Inputs,
)

CLOCK_NS = 3
DUTY_MASK = (1 << DUTY_BITS) - 1
FINE_MASK = (1 << FINE_BITS) - 1


def bench_parameters():
    values = {}
    for item in os.environ.get("EVR_BENCH_PARAMS", "").split():
        name, value = item.split("=", 1)
        values[name] = int(value, 0)
    return values


PHASES = bench_parameters().get("PHASES", 8)
ALL_ON = [True] * PHASES

# fewer channels see fewer events per clock, so small builds run longer
STRETCH = 1 if PHASES > 4 else 2


def read(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._path} is {value}"
    return int(value)


def slot_offsets(period, order=None):
    order = order if order is not None else list(range(PHASES))
    offsets = [0] * PHASES
    for slot, phase in enumerate(order):
        offsets[phase] = slot * period // PHASES
    return offsets


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


class MeasuredPulse:
    def __init__(self, rise):
        self.rise = rise
        self.clocks = 0
        self.fine = None


class Bench:
    """Drives evr_dpwm on the falling edge, compares every output with the
    model each clock and keeps the pulses seen at the pins."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = DpwmModel(PHASES)
        self.time = 0
        self.inputs = Inputs(
            duty=[0] * PHASES,
            load=False,
            period=416,
            min_on=10,
            min_off=10,
            installed=list(ALL_ON),
            mask=list(ALL_ON),
            offset=slot_offsets(416),
            switch=True,
            kill=False,
            lowside=[False] * PHASES,
            fault=[False] * PHASES,
        )
        self.driven = {}
        self.pulses = [[] for _ in range(PHASES)]
        self.open_pulse = [None] * PHASES
        self.previous_pwm = 0
        self.previous_fine = 0
        self.checked_fine = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()

    def drive(self):
        inp = self.inputs
        values = {
            "cmd_duty_i": pack(inp.duty, DUTY_BITS),
            "cmd_vld_i": int(inp.load),
            "cfg_period_i": inp.period,
            "cfg_min_on_i": inp.min_on,
            "cfg_min_off_i": inp.min_off,
            "cfg_installed_i": pack(inp.installed, 1),
            "phase_mask_i": pack(inp.mask, 1),
            "phase_offset_i": pack(inp.offset, COARSE_BITS),
            "switch_i": int(inp.switch),
            "kill_i": int(inp.kill),
            "lowside_i": pack(inp.lowside, 1),
            "phase_fault_i": pack(inp.fault, 1),
        }
        for name, value in values.items():
            if self.driven.get(name) != value:
                getattr(self.dut, name).value = value
                self.driven[name] = value

    def expected(self):
        model = self.model
        pwm = pack([model.pwm(k) for k in range(PHASES)], 1)
        enable = pack([model.enable(k) for k in range(PHASES)], 1)
        return pwm, enable, int(model.load)

    def compare(self):
        dut = self.dut
        pwm = read(dut.pwm_o)
        enable = read(dut.pwm_en_o)
        fine = read(dut.fine_o)
        load = read(dut.dpwm_load_o)
        want_pwm, want_enable, want_load = self.expected()
        where = f"clock {self.time} (counter {self.model.count}, period {self.model.period})"
        assert pwm == want_pwm, f"{where}: pwm_o {pwm:0{PHASES}b}, expected {want_pwm:0{PHASES}b}"
        assert enable == want_enable, (
            f"{where}: pwm_en_o {enable:0{PHASES}b}, expected {want_enable:0{PHASES}b} (pwm_o {pwm:0{PHASES}b})"
        )
        assert load == want_load, f"{where}: dpwm_load_o {load}, expected {want_load}"
        for k in range(PHASES):
            if self.model.last_high(k):
                seen = (fine >> (k * FINE_BITS)) & FINE_MASK
                want = self.model.fine(k)
                assert seen == want, f"{where}: fine_o[{k}] {seen} in the last high clock, expected {want}"
                self.checked_fine += 1
        self.measure(pwm, fine)

    def measure(self, pwm, fine):
        for k in range(PHASES):
            now = (pwm >> k) & 1
            before = (self.previous_pwm >> k) & 1
            if now and not before:
                self.open_pulse[k] = MeasuredPulse(self.time)
            if now:
                self.open_pulse[k].clocks += 1
            if before and not now:
                pulse = self.open_pulse[k]
                pulse.fine = (self.previous_fine >> (k * FINE_BITS)) & FINE_MASK
                self.pulses[k].append(pulse)
                self.open_pulse[k] = None
        self.previous_pwm = pwm
        self.previous_fine = fine

    async def clock(self, stimulus=None):
        """One clock, entered and left at a falling edge."""
        self.compare()
        if stimulus is not None:
            stimulus(self)
        self.drive()
        self.model.step(self.inputs)
        self.inputs.load = False
        self.time += 1
        await FallingEdge(self.dut.clk)

    async def run(self, clocks, stimulus=None):
        for _ in range(clocks):
            await self.clock(stimulus)

    async def reset(self, clocks=3):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await Timer(1, unit="ps")
        for name in ("pwm_o", "pwm_en_o", "fine_o", "dpwm_load_o"):
            assert read(getattr(self.dut, name)) == 0, f"{name} not cleared by reset"
        self.drive()
        for _ in range(clocks):
            await FallingEdge(self.dut.clk)
            for name in ("pwm_o", "pwm_en_o", "fine_o", "dpwm_load_o"):
                assert read(getattr(self.dut, name)) == 0, f"{name} not held at 0 in reset"
        self.dut.rst_n.value = 1
        self.model.reset()
        self.time = 0
        self.previous_pwm = 0
        self.open_pulse = [None] * PHASES
        self.pulses = [[] for _ in range(PHASES)]

    async def start(self, clocks=3):
        self.dut.rst_n.value = 0
        self.drive()
        await Timer(1, unit="ns")
        await self.reset(clocks)

    def load(self, duty):
        self.inputs.duty = [value & DUTY_MASK for value in duty]
        self.inputs.load = True

    def require(self, names):
        events = self.model.events
        missing = [name for name in names if events.get(name, 0) == 0]
        self.dut._log.info("model events: %s, fine codes checked: %d", dict(sorted(events.items())), self.checked_fine)
        assert not missing, f"stimulus never produced: {missing}"


def spec_on_time(duty, period, min_on, min_off, carry):
    """On-time of an undisturbed pulse in fine steps, or None when skipped."""
    if duty < min_on * UNITS_PER_CLOCK:
        return None
    wanted = (duty >> DITHER_BITS) + carry
    return max(min(wanted, (period - min_off) * FINE_STEPS), min_on * FINE_STEPS)


def random_duty(rng, period, min_on, min_off):
    top = (period - min_off) * UNITS_PER_CLOCK
    low = min_on * UNITS_PER_CLOCK
    kind = rng.random()
    if kind < 0.1:
        return rng.randrange(0, max(low, 1))
    if kind < 0.2:
        return max(low + rng.randrange(-8, 64), 0)
    if kind < 0.3:
        return min(max(top + rng.randrange(-256, 256), 0), DUTY_MASK)
    if kind < 0.35:
        return rng.randrange(top, DUTY_MASK + 1) if top <= DUTY_MASK else DUTY_MASK
    return rng.randrange(low, max(top, low + 1))


@cocotb.test()
async def test_reset_and_first_clock(dut):
    """Outputs are cleared in reset, and a load in the first clock after it lands."""
    bench = Bench(dut, 1)
    await bench.start()
    bench.load([0x1234 + 0x0404 * k for k in range(PHASES)])
    await bench.run(3 * 416)
    counts = [len(p) for p in bench.pulses]
    assert min(counts) >= 2, f"pulses per channel {counts}"


@cocotb.test()
async def test_steady_duty_and_dither(dut):
    """Fixed duty words: pulse position, on-time with fine code and dither average."""
    period, min_on, min_off = 416, 10, 10
    words = [
        0x0000,
        min_on * UNITS_PER_CLOCK - 1,
        min_on * UNITS_PER_CLOCK,
        (100 << 7) | (13 << 2) | 1,
        (150 << 7) | (31 << 2) | 2,
        (200 << 7) | (7 << 2) | 3,
        (period - min_off) * UNITS_PER_CLOCK - 1,
        DUTY_MASK,
    ]
    bench = Bench(dut, 2)
    for first in range(0, len(words), PHASES):
        group = words[first : first + PHASES]
        group += [(64 << 7) | (5 << 2) | 1] * (PHASES - len(group))
        await bench.start()
        bench.load(group)
        await bench.run(12 * period)
        check_steady_pulses(bench, group, period, min_on, min_off)


def check_steady_pulses(bench, words, period, min_on, min_off):
    """Pulses read off the pins against the on-time rule, apart from the model."""
    for k, word in enumerate(words):
        pulses = bench.pulses[k]
        if word < min_on * UNITS_PER_CLOCK:
            assert not pulses, f"channel {k}: duty {word:#06x} below the minimum on-time gave pulses"
            continue
        assert len(pulses) >= 10, f"channel {k}: {len(pulses)} pulses in 12 periods"
        steady = pulses[1:]

        # the counter is 0 in clock 1, and a rise follows its start clock
        offset = slot_offsets(period)[k]
        for pulse in steady:
            assert (pulse.rise - offset - 2) % period == 0, f"channel {k}: rise at clock {pulse.rise}, offset {offset}"
        for before, after in zip(steady, steady[1:]):
            assert after.rise - before.rise == period, f"channel {k}: rises {before.rise}, {after.rise}"

        times = [p.clocks * FINE_STEPS + p.fine for p in steady]
        low = spec_on_time(word, period, min_on, min_off, 0)
        high = spec_on_time(word, period, min_on, min_off, 1)
        assert set(times) <= {low, high}, f"channel {k}: on-times {sorted(set(times))}, allowed {low}, {high}"
        for first in range(len(times) - 3):
            total = sum(times[first : first + 4])
            if high == (word >> DITHER_BITS) + 1:
                expected = 4 * (word >> DITHER_BITS) + (word & 3)
            else:
                expected = 4 * low
            assert total == expected, f"channel {k}: four-period on-time {total}, expected {expected}"


@cocotb.test()
async def test_mid_pulse_updates(dut):
    """Duty words change during pulses, moving the trailing edge both ways."""
    period, min_on, min_off = 416, 10, 10
    bench = Bench(dut, 3)
    await bench.start()
    bench.load([(120 << 7) | (9 << 2)] * PHASES)

    def stimulus(b):
        if b.rng.random() < 1 / 12:
            duty = list(b.inputs.duty)
            for k in range(PHASES):
                ch = b.model.channels[k]
                # some channels change rarely, so their pulses also reach the end limit
                rare = k in (1, PHASES - 1)
                roll = b.rng.random()
                if roll < (0.97 if rare else 0.4):
                    continue
                if ch.high and roll < (0.985 if rare else 0.7):
                    clocks = b.model.time - ch.rise_time + 1
                    coarse = max(clocks + b.rng.randrange(-clocks, 40), 0)
                    duty[k] = (coarse << 7) | b.rng.randrange(128)
                else:
                    duty[k] = random_duty(b.rng, period, min_on, min_off)
            b.load(duty)

    await bench.run(STRETCH * 40 * period, stimulus)
    bench.require(["moved_earlier", "moved_later", "late_end", "min_on_end", "duty_end", "limit_end", "skip_duty"])


@cocotb.test()
async def test_period_and_offset_changes(dut):
    """Period and offsets change mid-run, including periods below the floor and
    offsets at or above the period."""
    bench = Bench(dut, 4)
    await bench.start()
    bench.load([(60 << 7) | (3 << 2) | 1] * PHASES)

    def stimulus(b):
        inp = b.inputs
        roll = b.rng.random()
        if roll < 1 / 1500:
            inp.period = b.rng.choice([416, 300, 200, 100, 64, 40, 20, 511, b.rng.randrange(512)])
        if roll < 1 / 700:
            kind = b.rng.random()
            if kind < 0.6:
                order = list(range(PHASES))
                b.rng.shuffle(order)
                inp.offset = slot_offsets(max(inp.period, 32), order)
            elif kind < 0.9:
                inp.offset = [b.rng.randrange(max(inp.period, 32)) for _ in range(PHASES)]
            else:
                inp.offset = [b.rng.randrange(512) for _ in range(PHASES)]
        if b.rng.random() < 1 / 16:
            top = max(inp.period, 32)
            b.load([random_duty(b.rng, top, inp.min_on, inp.min_off) for _ in range(PHASES)])

    await bench.run(STRETCH * 60 * 416, stimulus)
    bench.require(["skip_window", "limit_end"])


@cocotb.test()
async def test_delayed_rise(dut):
    """A raised minimum off-time delays the next rise, and a period that shrinks
    under a held offset starts the channel's period during its pulse."""
    period = 416
    bench = Bench(dut, 10)
    await bench.start()
    bench.load([DUTY_MASK] * PHASES)
    await bench.run(2 * period)

    # raise the off-time just after channel 0 falls
    while not (bench.model.pwm(0) == 0 and bench.model.channels[0].fall_time == bench.time):
        await bench.clock()
    bench.inputs.min_off = 50
    await bench.run(3 * period)
    bench.require(["rise_waits", "late_rise"])
    pulses = bench.pulses[0]
    delayed = next(index for index, pulse in enumerate(pulses) if pulse.rise > bench.time - 3 * period)
    before, late, after = pulses[delayed - 1], pulses[delayed], pulses[delayed + 1]
    assert late.rise - (before.rise + before.clocks) == 50, f"low time {late.rise - before.rise - before.clocks}"
    assert late.clocks == period - 40 - 50, f"delayed pulse {late.clocks} clocks"
    assert after.rise - (late.rise + late.clocks) == 50 and after.clocks == period - 50

    # shrink the period while the last slot's pulse runs over the counter wrap
    await bench.start()
    bench.load([DUTY_MASK] * PHASES)
    await bench.run(2 * period + 1)
    while bench.model.count != period - 8:
        await bench.clock()
    assert bench.model.pwm(PHASES - 1), "last slot not high at the wrap"
    bench.inputs.period = 100
    await bench.run(4 * period)
    bench.require(["start_while_high"])


@cocotb.test()
async def test_mask_and_switch(dut):
    """Phase shedding and switch-off: tri-state at the next period start, no runt."""
    bench = Bench(dut, 5)
    await bench.start()
    bench.load([(150 << 7) | (17 << 2) | 2] * PHASES)

    def stimulus(b):
        inp = b.inputs
        if b.rng.random() < 1 / 200:
            k = b.rng.randrange(PHASES)
            inp.mask[k] = not inp.mask[k]
        if b.rng.random() < 1 / 900:
            inp.switch = not inp.switch
        if b.rng.random() < 1 / 16:
            b.load([random_duty(b.rng, 416, 10, 10) for _ in range(PHASES)])

    await bench.run(STRETCH * 50 * 416, stimulus)
    bench.require(["stop_end", "duty_end"])


@cocotb.test()
async def test_kill_fault_install(dut):
    """Fault kill with the low-side pattern, phase faults and removed phases."""
    bench = Bench(dut, 6)
    await bench.start()
    bench.load([(200 << 7) | (21 << 2) | 3] * PHASES)

    release = {}

    def stimulus(b):
        inp = b.inputs
        rng = b.rng
        for name, when in list(release.items()):
            if b.time >= when:
                kind, k = name
                if kind == "kill":
                    inp.kill = False
                elif kind == "fault":
                    inp.fault[k] = False
                else:
                    inp.installed[k] = True
                del release[name]
        if not inp.kill and rng.random() < 1 / 1500:
            inp.kill = True
            inp.lowside = [rng.random() < 0.5 for _ in range(PHASES)]
            release[("kill", 0)] = b.time + rng.randrange(1, 40)
        if rng.random() < 1 / 200:
            k = rng.randrange(PHASES)
            if not inp.fault[k] and (b.model.pwm(k) or rng.random() < 0.3):
                inp.fault[k] = True
                release[("fault", k)] = b.time + rng.randrange(1, 600)
        if rng.random() < 1 / 1500:
            k = rng.randrange(PHASES)
            if inp.installed[k]:
                inp.installed[k] = False
                release[("installed", k)] = b.time + rng.randrange(1, 900)
        if rng.random() < 1 / 16:
            b.load([random_duty(rng, 416, 10, 10) for _ in range(PHASES)])

    await bench.run(STRETCH * 50 * 416, stimulus)
    bench.require(["kill_end", "fault_end", "duty_end"])


@cocotb.test()
async def test_minimum_times(dut):
    """Minimum on and off times across their range, zero included."""
    bench = Bench(dut, 7)
    await bench.start()
    bench.inputs.period = 128
    bench.inputs.offset = slot_offsets(128)
    bench.load([(40 << 7) | (1 << 2)] * PHASES)

    def stimulus(b):
        inp = b.inputs
        if b.rng.random() < 1 / 400:
            inp.min_on = b.rng.choice([0, 1, 2, 5, 10, 30, 64, 100, 255])
            inp.min_off = b.rng.choice([0, 1, 2, 5, 10, 30, 64, 100, 255])
        if b.rng.random() < 1 / 8:
            b.load([random_duty(b.rng, 128, max(inp.min_on, 1), max(inp.min_off, 1)) for _ in range(PHASES)])

    await bench.run(STRETCH * 120 * 128, stimulus)
    bench.require(["min_on_end", "duty_end", "limit_end", "skip_window"])


@cocotb.test()
async def test_random_traffic(dut):
    """Everything at once on one seed."""
    bench = Bench(dut, 8)
    await bench.start()

    def stimulus(b):
        inp = b.inputs
        rng = b.rng
        if rng.random() < 1 / 16:
            b.load([random_duty(rng, max(inp.period, 32), max(inp.min_on, 1), max(inp.min_off, 1)) for _ in range(PHASES)])
        if rng.random() < 1 / 1500:
            inp.period = rng.choice([416, 400, 352, 256, 200, 120])
        if rng.random() < 1 / 1000:
            order = list(range(PHASES))
            rng.shuffle(order)
            inp.offset = slot_offsets(max(inp.period, 32), order)
        if rng.random() < 1 / 300:
            k = rng.randrange(PHASES)
            inp.mask[k] = not inp.mask[k]
        if rng.random() < 1 / 2500:
            inp.switch = not inp.switch
        if inp.kill and rng.random() < 1 / 20:
            inp.kill = False
        elif rng.random() < 1 / 4000:
            inp.kill = True
            inp.lowside = [rng.random() < 0.5 for _ in range(PHASES)]
        if rng.random() < 1 / 700:
            k = rng.randrange(PHASES)
            inp.fault[k] = not inp.fault[k]
        if rng.random() < 1 / 3000:
            inp.min_on = rng.choice([5, 10, 20])
            inp.min_off = rng.choice([5, 10, 20])

    await bench.run(STRETCH * 80 * 416, stimulus)
    bench.require(
        [
            "duty_end",
            "late_end",
            "limit_end",
            "min_on_end",
            "moved_earlier",
            "moved_later",
            "skip_duty",
            "stop_end",
            "kill_end",
            "fault_end",
        ]
    )


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during pulses clears everything, and the block restarts cleanly."""
    bench = Bench(dut, 9)
    await bench.start()
    bench.load([(180 << 7) | (11 << 2) | 1] * PHASES)

    def stimulus(b):
        if b.rng.random() < 1 / 16:
            b.load([random_duty(b.rng, 416, 10, 10) for _ in range(PHASES)])

    for round_index in range(4):
        await bench.run(416 + bench.rng.randrange(416), stimulus)
        while not any(bench.model.pwm(k) for k in range(PHASES)):
            await bench.clock(stimulus)
        await bench.reset(1 + bench.rng.randrange(4))
        bench.inputs.period = bench.rng.choice([416, 300, 33])
        bench.inputs.offset = slot_offsets(bench.inputs.period)
        bench.load([(50 << 7) | (round_index << 2)] * PHASES)
        await bench.run(3 * 416, stimulus)
