import copy
import dataclasses
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from evr_model import slot_offset
from pwm_model import (
    COARSE_BITS,
    DUTY_BITS,
    FINE_BITS,
    FINE_STEPS,
    DITHER_BITS,
    UNITS_PER_CLOCK,
    DpwmInputs,
    DpwmUnit,
    drop_share_raise,
    on_time_fine,
    raised_word,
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
    """Offsets of a full set with the given phase in each slot, by phase index."""
    order = order if order is not None else list(range(PHASES))
    offsets = [0] * PHASES
    for slot, phase in enumerate(order):
        offsets[phase] = slot_offset(slot, PHASES, period)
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


HARD_FIELDS = ("kill", "lowside", "fault", "installed")


class Bench:
    """Drives evr_dpwm on the falling edge, compares every output with the
    model each clock and keeps the pulses seen at the pins.

    The kill, the low-side pattern, the phase faults and the installed bits
    that a stimulus sets reach the unit and the model one clock later, because
    the unit also takes the kill, fault and installed values of the next clock."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = DpwmUnit(PHASES)
        self.time = 0
        self.inputs = DpwmInputs(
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
            kill_next=False,
            fault_next=[False] * PHASES,
            installed_next=list(ALL_ON),
            bal_end=[False] * PHASES,
            bal_off=[False] * PHASES,
        )
        self.hard = self.hard_values()
        self.driven = {}
        self.pulses = [[] for _ in range(PHASES)]
        self.open_pulse = [None] * PHASES
        self.previous_pwm = 0
        self.previous_fine = 0
        self.checked_fine = 0
        self.trace = []
        Clock(dut.clk, CLOCK_NS, unit="ns").start()

    def hard_values(self):
        return {name: getattr(self.inputs, name) if name == "kill" else list(getattr(self.inputs, name))
                for name in HARD_FIELDS}

    def applied(self, planned):
        """The inputs of this clock, with the hard stops set one clock earlier and those
        planned for the next clock."""
        return dataclasses.replace(
            self.inputs,
            **self.hard,
            kill_next=planned["kill"],
            fault_next=list(planned["fault"]),
            installed_next=list(planned["installed"]),
        )

    def drive(self, planned):
        inp = self.applied(planned)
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
            "kill_next_i": int(inp.kill_next),
            "lowside_i": pack(inp.lowside, 1),
            "phase_fault_i": pack(inp.fault, 1),
            "phase_fault_next_i": pack(inp.fault_next, 1),
            "installed_next_i": pack(inp.installed_next, 1),
            "bal_end_i": pack(inp.bal_end, 1),
            "bal_off_i": pack(inp.bal_off, 1),
            "tre_allon_i": int(inp.allon),
            "tre_alloff_i": int(inp.alloff),
            "cfg_dmax_i": inp.dmax,
            "cfg_ind_i": inp.ind,
            "itot_i": inp.itot & ((1 << 13) - 1),
            "vin_i": inp.vin,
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
            seen = (fine >> (k * FINE_BITS)) & FINE_MASK
            want = self.model.fine(k)
            if self.model.last_high(k):
                assert seen == want, f"{where}: fine_o[{k}] {seen} in the last high clock, expected {want}"
                self.checked_fine += 1
            else:
                # the code moves only at the edge that starts a last high clock
                assert seen == want, f"{where}: fine_o[{k}] {seen} outside a last high clock, expected {want} held"
        self.measure(pwm, fine)
        self.trace.append((pwm, enable, fine))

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
        planned = self.hard_values()
        self.drive(planned)
        self.model.step(self.applied(planned))
        self.hard = planned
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
        self.hard = self.hard_values()
        self.drive(self.hard)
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
        self.trace = []

    async def start(self, clocks=3):
        self.dut.rst_n.value = 0
        self.hard = self.hard_values()
        self.drive(self.hard)
        await Timer(1, unit="ns")
        await self.reset(clocks)

    def load(self, duty):
        self.inputs.duty = [value & DUTY_MASK for value in duty]
        self.inputs.load = True

    def rises(self, k):
        """Rise clocks of channel k, the pulse still high included."""
        rises = [pulse.rise for pulse in self.pulses[k]]
        if self.open_pulse[k] is not None:
            rises.append(self.open_pulse[k].rise)
        return rises

    def enable_at(self, k, clock):
        return (self.trace[clock][1] >> k) & 1

    def fine_at(self, k, clock):
        return (self.trace[clock][2] >> (k * FINE_BITS)) & FINE_MASK

    def rises_ahead(self):
        """Channels that the model raises at the end of this clock if no new stop latches
        there, each with the kind of its rise: start, waiting or fired."""
        model = self.model
        inp = self.inputs
        candidates = [
            k for k, ch in enumerate(model.channels)
            if not ch.high and (ch.waiting or inp.allon
                                or model.count in (model.live_offset(ch.offset), model.live_offset(model.offset_in[k])))
        ]
        if not candidates or not model.counting:
            return {}
        probe = copy.deepcopy(model)
        probe.step(self.applied(self.hard_values()))
        rises = {}
        for k in candidates:
            if probe.channels[k].high:
                waiting = model.channels[k].waiting and probe.events.get("late_rise", 0) > model.events.get("late_rise", 0)
                rises[k] = "fired" if probe.channels[k].fired_pulse else "waiting" if waiting else "start"
        return rises

    async def run_until(self, names, limit, stimulus=None):
        """Runs on, a few periods at a time and at most limit clocks, until the
        model has seen every named event, then requires them."""
        clocks = 0
        while clocks < limit and any(self.model.events.get(name, 0) == 0 for name in names):
            await self.run(8 * 416, stimulus)
            clocks += 8 * 416
        self.require(names)

    def require(self, names):
        events = self.model.events
        missing = [name for name in names if events.get(name, 0) == 0]
        self.dut._log.info("model events: %s, fine codes checked: %d", dict(sorted(events.items())), self.checked_fine)
        assert not missing, f"stimulus never produced: {missing}"


class RiseStops:
    """Now and then sets a kill, a phase fault or an INSTALLED clear so that it latches at
    an edge at which the model raises a channel, and lifts it a few clocks later. chance
    gives the share of rises of each kind that are stopped."""

    def __init__(self, seed, chance, causes=("kill", "fault", "installed")):
        self.rng = random.Random(seed)
        self.chance = chance
        self.causes = causes
        self.release = []
        self.stopped = dict.fromkeys(chance, 0)

    def __call__(self, b):
        inp = b.inputs
        for item in [item for item in self.release if b.time >= item[0]]:
            self.release.remove(item)
            _, cause, k = item
            set_stop(inp, cause, k, False)
        for k, kind in b.rises_ahead().items():
            if self.rng.random() < self.chance[kind]:
                cause = self.rng.choice(self.causes)
                set_stop(inp, cause, k, True)
                self.release.append((b.time + self.rng.randrange(1, 24), cause, k))
                self.stopped[kind] += 1


def set_stop(inputs, cause, k, held):
    if cause == "kill":
        inputs.kill = held
    elif cause == "fault":
        inputs.fault[k] = held
    else:
        inputs.installed[k] = not held


def expected_on_time(duty, period, min_on, min_off, carry):
    """On-time of an undisturbed pulse in fine steps, or None when skipped."""
    if duty < min_on * UNITS_PER_CLOCK:
        return None
    return on_time_fine(duty, carry, period - min_off, min_on)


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
    """Pulses read off the pins against the on-time rule alone, apart from the channel state."""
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
        low = expected_on_time(word, period, min_on, min_off, 0)
        high = expected_on_time(word, period, min_on, min_off, 1)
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
    """A raised minimum off-time delays the next rise."""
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


@cocotb.test()
async def test_period_shrinks_under_offsets(dut):
    """A period that shrinks below held offsets: each such channel starts its next period at
    count P - 1 of the new counter cycle, so no pulse is delayed, skipped or cut, whether the
    pulse runs over the wrap or not."""
    old, new, coarse = 416, 100, 30
    word = coarse << 7
    for lead in (8, 40, 200):
        bench = Bench(dut, 31 + lead)
        await bench.start()
        bench.load([word] * PHASES)
        await bench.run(2 * old + 1)
        while bench.model.count != old - lead:
            await bench.clock()
        bench.inputs.period = new
        change = bench.time
        # the wrap that takes the new period, in the clock after count old - 1
        wrap = change + lead
        await bench.run(6 * new)
        for k in range(PHASES):
            offset = slot_offsets(old)[k]
            where = f"channel {k} (offset {offset}), period {old} to {new} with {lead} clocks left"
            rises = [rise for rise in bench.rises(k) if rise > change]
            pulses = [pulse.clocks for pulse in bench.pulses[k] if pulse.rise > change]
            # a start still to come in the old cycle, then the held offset acts as P - 1 of the
            # new period, or as itself below it
            wanted = [change + offset - (old - lead) + 1] if offset >= old - lead else []
            wanted.append(wrap + (offset if offset < new else new - 1) + 1)
            assert rises[: len(wanted)] == wanted, f"{where}: rises {rises[:3]}, expected {wanted}"
            rises = rises[len(wanted) - 1:]
            gaps = [after - before for before, after in zip(rises, rises[1:])]
            assert all(gap == new for gap in gaps), f"{where}: rise spacing {gaps}"
            assert all(clocks == coarse for clocks in pulses), f"{where}: pulses {pulses}"


@cocotb.test()
async def test_period_taken_at_wrap(dut):
    """The counter takes at its wrap the period driven one clock earlier, so a period driven
    at count P - 2 starts the next counter cycle, and one driven at count P - 1 only the cycle
    after it. Channel 0 (offset 0) rises one clock after each count of 0."""
    old, new, coarse = 416, 200, 40
    bench = Bench(dut, 38)
    for lead in (2, 1):
        bench.inputs.period = old
        await bench.start()
        bench.load([coarse << 7] * PHASES)
        await bench.run(old + 1)
        while bench.model.count != old - lead:
            await bench.clock()
        bench.inputs.period = new
        wrap = bench.time + lead
        following = wrap + (new if lead == 2 else old)
        wanted = [wrap + 1, following + 1, following + new + 1]
        await bench.run(wanted[-1] + coarse + 2 - bench.time)
        rises = [rise for rise in bench.rises(0) if rise > wrap - coarse]
        where = f"period {new} driven {lead} clocks before the wrap in clock {wrap}"
        assert rises[:3] == wanted, f"{where}: rises {rises[:3]}, expected {wanted}"
        pulses = [(p.clocks, p.fine) for p in bench.pulses[0] if p.rise in wanted]
        assert pulses == [(coarse, 0)] * 3, f"{where}: pulses {pulses}"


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
    """Fault kill with the low-side pattern, phase faults and removed phases, some of them
    timed to latch at an edge at which a channel would rise."""
    bench = Bench(dut, 6)
    await bench.start()
    bench.load([(200 << 7) | (21 << 2) | 3] * PHASES)
    stops = RiseStops(60, {"start": 1 / 6, "waiting": 1, "fired": 1})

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
        stops(b)

    await bench.run(STRETCH * 50 * 416, stimulus)
    dut._log.info("stops timed to rise edges: %s", stops.stopped)
    bench.require(["kill_end", "fault_end", "duty_end", "stop_at_start"])


@cocotb.test()
async def test_kill_enable_after_pulse(dut):
    """A kill that ends a pulse early keeps pwm_en_o high for the one clock after pwm_o falls,
    so the stage drives the delay-cell extension, and takes it low in the clock after that.
    The pins are read against the override rule, apart from the model."""
    period, coarse, fine = 416, 100, 13
    bench = Bench(dut, 8)
    await bench.start()
    bench.inputs.lowside = [False] * PHASES
    bench.load([(coarse << 7) | (fine << 2)] * PHASES)
    await bench.run(2 * period)
    findings = []
    for into in (1, 2, 20, coarse - 2):
        limit = bench.time + 2 * period
        # the kill is set a clock ahead of the one into the pulse that it reaches, and the
        # model tells a rise in the clock about to be compared
        while True:
            pulse = bench.open_pulse[0]
            rise = pulse.rise if pulse is not None else bench.time if bench.model.pwm(0) else None
            if rise is not None and rise + into == bench.time + 1:
                break
            assert bench.time < limit, f"no pulse of channel 0 reached {into} clocks"
            await bench.clock()
        kill = bench.time + 1
        bench.inputs.kill = True
        await bench.run(3)
        bench.inputs.kill = False
        await bench.run(2 * period)
        pwm = [(bench.trace[kill + step][0] & 1) for step in range(3)]
        enable = [(bench.trace[kill + step][1] & 1) for step in range(3)]
        assert pwm == [1, 0, 0], f"kill {into} clocks into the pulse: pwm_o[0] {pwm} from the kill clock"
        if enable[1:] != [1, 0]:
            findings.append(f"kill {into} clocks into the pulse: pwm_en_o[0] {enable[1:]} in the two clocks after "
                            f"pwm_o falls, expected [1, 0]")
    bench.require(["kill_end"])
    assert not findings, "; ".join(findings)


@cocotb.test()
async def test_hard_stop_fine_code(dut):
    """A kill, a phase fault or a removed phase that reaches the unit in high clock n of a
    pulse makes that clock the last high one with fine code 0, also when the duty count ends
    the pulse in that clock. At n = 1 it latches at the rise edge, which gives no pulse. The
    pins are read against the override rule, apart from the model."""
    period, coarse, fine = 416, 100, 13
    bench = Bench(dut, 37)
    await bench.start()
    bench.load([(coarse << 7) | (fine << 2)] * PHASES)
    await bench.run(2 * period)
    findings = []
    for cause in ("kill", "fault", "installed"):
        for nth in (1, 2, 60, coarse - 1, coarse, coarse + 1):
            rise = first_start(0, period, bench.time + 2) + 1
            stop = rise + nth - 1
            # the cause is set a clock ahead of the one it reaches
            while bench.time < stop - 1:
                await bench.clock()
            for held in (True, False):
                if cause == "kill":
                    bench.inputs.kill = held
                elif cause == "fault":
                    bench.inputs.fault[0] = held
                else:
                    bench.inputs.installed[0] = not held
                await bench.run(3 if held else period + coarse + 4)
            pulses = [(p.rise, p.clocks, p.fine) for p in bench.pulses[0] if p.rise >= rise][:2]
            want = [(rise, min(nth, coarse), 0 if nth <= coarse else fine), (rise + period, coarse, fine)]
            if nth == 1:
                want = want[1:]
            if pulses != want:
                findings.append(f"{cause} in high clock {nth}: pulses (rise, clocks, fine) {pulses}, expected {want}")
    bench.require(["hard_last", "hard_at_duty_end", "kill_end", "fault_end", "stop_at_start"])
    assert not findings, "; ".join(findings)


STOP_EVENTS = {"start": "stop_at_start", "waiting": "stop_at_waiting_rise", "fired": "stop_at_fired_rise"}


@cocotb.test()
async def test_stop_at_rise_edges(dut):
    """A kill, a phase fault or an INSTALLED clear that latches at an edge at which a channel
    would rise keeps pwm_o low at that edge: the rise at the period start of an active and of
    an idle channel, a waiting rise, and the fired rise of an active and of a shed channel.
    pwm_en_o does not rise at that edge and fine_o holds, from the next edge the override
    list rules, and the channel stays inactive up to its next period start. The stopped
    start of the idle channel is its one start of that counter cycle, so an offset input
    moved ahead starts no period in it. The model without the stop rises at each of these
    edges, and the pins are read against the rule as well as against the model."""
    period = 416
    word = (100 << 7) | (13 << 2) | 1
    shed = 1
    bench = Bench(dut, 42)
    findings = []
    cases = [(kind, cause) for kind in ("start", "start_idle", "waiting", "fired", "fired_shed")
             for cause in ("kill", "fault", "installed")]
    for index, (kind, cause) in enumerate(cases):
        inp = bench.inputs
        inp.period, inp.min_on, inp.min_off = period, 10, 10
        inp.offset = slot_offsets(period)
        inp.mask = list(ALL_ON)
        inp.allon = inp.kill = False
        inp.fault = [False] * PHASES
        inp.installed = list(ALL_ON)
        idle = kind in ("start_idle", "fired_shed")
        k = shed if kind == "fired_shed" else 0
        inp.lowside = [idle] * PHASES
        if idle:
            inp.mask[k] = False
        await bench.start()
        bench.load([DUTY_MASK if kind == "waiting" else word] * PHASES)
        await bench.run(2 * period)

        # bring the channel to the rise that is to be stopped
        if kind == "start_idle":
            inp.mask[k] = True
        elif kind == "waiting":
            # a longer minimum off-time just after the fall holds the next rise past its start
            while not (bench.model.pwm(k) == 0 and bench.model.channels[k].fall_time == bench.time):
                await bench.clock()
            inp.min_off = 50
        elif kind.startswith("fired"):
            while counter_at(bench.time, period) != 300:
                await bench.clock()
            inp.allon = True
        limit = bench.time + 2 * period
        while True:
            rises = bench.rises_ahead()
            if k in rises:
                break
            assert bench.time < limit, f"{kind}: channel {k} never rose"
            await bench.clock()
        edge = bench.time
        seen = rises[k]
        events = dict(bench.model.events)
        hold = 1 + 2 * (index % 3)
        set_stop(inp, cause, k, True)
        await bench.run(hold)
        set_stop(inp, cause, k, False)
        if kind == "start_idle":
            inp.offset[k] = 100
        offset = inp.offset[k]
        start = first_start(offset, period, edge + hold + 1)
        if kind == "start_idle":
            start = first_start(offset, period, edge + period)
        await bench.run(start + 3 - bench.time)
        inp.allon = False
        await bench.run(period)

        where = f"{cause} latching at the {kind} rise edge after clock {edge}, channel {k}, held {hold}"
        wanted_kind = "fired" if kind.startswith("fired") else kind.removesuffix("_idle")
        assert seen == wanted_kind, f"{where}: the edge is a {seen} rise"
        stop_event = STOP_EVENTS[wanted_kind]
        assert bench.model.events.get(stop_event, 0) > events.get(stop_event, 0), f"{where}: no {stop_event}"
        pins = [((bench.trace[c][0] >> k) & 1, bench.enable_at(k, c), bench.fine_at(k, c))
                for c in range(edge, start + 3)]
        if pins[1][0] or pins[1][1] != pins[0][1] or pins[1][2] != pins[0][2]:
            findings.append(f"{where}: pwm_o, pwm_en_o, fine_o {pins[1]} after the edge, {pins[0]} before")
        # kill: low side only where the discharge holds it, fault and removal: tri-state, and
        # inactive after the cause up to the period start
        lowside = int(idle and cause == "kill")
        after = [pins[c - edge][:2] for c in range(edge + 2, start + 1)]
        wanted = [(0, lowside if c <= edge + hold + 1 else 0) for c in range(edge + 2, start + 1)]
        if after != wanted:
            first = next(n for n, (a, b) in enumerate(zip(after, wanted)) if a != b)
            findings.append(f"{where}: pwm_o, pwm_en_o {after[first]} in clock {edge + 2 + first}, "
                            f"expected {wanted[first]}")
        if not pins[start + 1 - edge][0]:
            findings.append(f"{where}: no rise after the period start in clock {start}")
    bench.require(list(STOP_EVENTS.values()))
    assert not findings, "; ".join(findings)


@cocotb.test()
async def test_stop_at_a_start_without_a_pulse(dut):
    """A kill, with and without the OVP-discharge low side, a phase fault or an INSTALLED
    clear that latches at the period start at which an idle channel becomes active without
    a pulse (a duty word of 0 or below MIN_ON x 128) keeps pwm_en_o low at that edge, and
    from the next edge the override list rules. The start is the channel's one start of the
    counter cycle, so an offset input moved ahead starts no period in it. A copy of the
    model without the stop raises the enable at that edge, and the pins are read against
    the rule as well as against the model."""
    period = 416
    word = (100 << 7) | (13 << 2) | 1
    k = 0
    bench = Bench(dut, 43)
    findings = []
    cases = [(quiet, cause) for quiet in (0, 10 * UNITS_PER_CLOCK - 1)
             for cause in ("kill", "kill_lowside", "fault", "installed")]
    for index, (quiet, cause) in enumerate(cases):
        inp = bench.inputs
        inp.period, inp.min_on, inp.min_off = period, 10, 10
        inp.offset = slot_offsets(period)
        inp.mask = list(ALL_ON)
        inp.mask[k] = False
        inp.allon = inp.kill = False
        inp.fault = [False] * PHASES
        inp.installed = list(ALL_ON)
        inp.lowside = [cause == "kill_lowside"] * PHASES
        await bench.start()
        bench.load([quiet] + [word] * (PHASES - 1))
        await bench.run(2 * period)

        # the edge at which the model without the stop raises the enable of the idle channel
        inp.mask[k] = True
        limit = bench.time + 2 * period
        while True:
            probe = copy.deepcopy(bench.model)
            probe.step(bench.applied(bench.hard_values()))
            if probe.enable(k) and not bench.model.enable(k):
                break
            assert bench.time < limit, f"{cause}, duty {quiet:#06x}: channel {k} never became active"
            await bench.clock()
        edge = bench.time
        events = bench.model.events.get("stop_at_start_without_pulse", 0)
        assert not probe.pwm(k) and probe.events.get("stop_at_start_without_pulse", 0) == events
        hold = 1 + 2 * (index % 3)
        set_stop(inp, cause.removesuffix("_lowside"), k, True)
        await bench.run(hold)
        set_stop(inp, cause.removesuffix("_lowside"), k, False)
        inp.offset[k] = 100
        start = first_start(100, period, edge + period)
        await bench.run(start + 3 - bench.time)

        where = f"{cause} latching at the start without a pulse after clock {edge}, duty {quiet:#06x}, held {hold}"
        assert bench.model.events.get("stop_at_start_without_pulse", 0) == events + 1, f"{where}: no stop in the model"
        pins = [((bench.trace[c][0] >> k) & 1, bench.enable_at(k, c), bench.fine_at(k, c))
                for c in range(edge, start + 3)]
        if pins[1] != (0, 0, pins[0][2]):
            findings.append(f"{where}: pwm_o, pwm_en_o, fine_o {pins[1]} after the edge, {pins[0]} before")

        # kill: low side only where the discharge holds it, fault and removal: tri-state, and
        # inactive after the cause up to the start at the moved offset in the next counter cycle
        lowside = int(cause == "kill_lowside")
        after = [pins[c - edge][:2] for c in range(edge + 2, start + 2)]
        wanted = [(0, lowside if c <= edge + hold + 1 else 0) for c in range(edge + 2, start + 1)] + [(0, 1)]
        if after != wanted:
            first = next(n for n, (a, b) in enumerate(zip(after, wanted)) if a != b)
            findings.append(f"{where}: pwm_o, pwm_en_o {after[first]} in clock {edge + 2 + first}, "
                            f"expected {wanted[first]}")
    bench.require(["stop_at_start_without_pulse", "skip_duty"])
    assert not findings, "; ".join(findings)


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
    # the balance and drop-share inputs draw from their own generators and leave the main
    # sequence unchanged
    balance_rng = random.Random(80)
    share_rng = random.Random(81)
    stops = RiseStops(82, {"start": 1 / 12, "waiting": 1, "fired": 1}, ("fault", "installed"))
    offtime_rng = random.Random(83)
    restore = []

    def stimulus(b):
        inp = b.inputs
        rng = b.rng
        for k in range(PHASES):
            if inp.bal_end[k] or inp.bal_off[k]:
                if balance_rng.random() < 1 / 8:
                    inp.bal_end[k] = inp.bal_off[k] = False
            elif balance_rng.random() < 1 / 2000:
                inp.bal_end[k] = True
            elif balance_rng.random() < 1 / 3000:
                inp.bal_off[k] = True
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
        if share_rng.random() < 1 / 200:
            inp.itot = share_rng.choice([0, -8, 40, 320, 800, 2400, 4095, share_rng.randrange(-4096, 4096)])
            inp.vin = share_rng.choice([0, 63, 64, 400, 600, 700, 1023, share_rng.randrange(1024)])
        if share_rng.random() < 1 / 2000:
            inp.ind = share_rng.choice([0, 1, 100, 470, 1023])
            inp.dmax = share_rng.choice([0, 5000, 20000, 51968, 65535])

        # a longer minimum off-time just after a fall that lies closer to the channel's next
        # period start holds the rise of that start
        model = b.model
        if restore and b.time >= restore[0]:
            inp.min_off = restore[1]
            restore.clear()
        elif not restore:
            longer = inp.min_off + offtime_rng.choice([10, 20, 40])
            for ch in model.channels:
                ahead = (model.live_offset(ch.offset) - model.count) % model.period
                if ch.fall_time == b.time and ahead + 1 < longer and offtime_rng.random() < 1 / 2:
                    restore[:] = [b.time + 80, inp.min_off]
                    inp.min_off = longer
                    break
        stops(b)

    # the override mix leaves few pulses per channel, so the run goes on, up to four times
    # its length, until every listed case has come up
    await bench.run(STRETCH * 80 * 416, stimulus)
    await bench.run_until(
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
            "limit_cut_end",
            "off_end",
            "share_pulse",
            "share_cancel",
            "stop_at_start",
            "stop_at_waiting_rise",
        ],
        3 * STRETCH * 80 * 416,
        stimulus,
    )
    dut._log.info("stops timed to rise edges: %s", stops.stopped)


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


def counter_at(clock, period):
    """Counter value in a clock after reset release, for a period that never changes."""
    return (clock - 1) % period


def first_start(offset, period, since):
    """First clock from since on in which the counter equals offset."""
    clock = max(since, 1)
    while counter_at(clock, period) != offset:
        clock += 1
    return clock


@cocotb.test()
async def test_enable_with_interleaved_offsets(dut):
    """Switching starts with the interleave offsets in place: each channel's first
    rise comes at its own offset, and its rises are one period apart."""
    period = 416
    bench = Bench(dut, 11)
    duty = [(90 << 7) | (k << 2) for k in range(PHASES)]

    # clock in which switch_i is first high, and when the offsets arrive:
    # before reset release, while switching is off, or with the switch itself
    cases = [
        (0, "reset"),
        (1, "reset"),
        (2, "with"),
        (53, "reset"),
        (54, "before"),
        (300, "with"),
        (417, "before"),
        (600, "reset"),
        (803, "with"),
    ]
    for index, (switch_clock, arrival) in enumerate(cases):
        order = list(range(PHASES))
        if index % 2:
            bench.rng.shuffle(order)
        offsets = slot_offsets(period, order)
        bench.inputs.switch = switch_clock == 0
        bench.inputs.offset = list(offsets) if arrival == "reset" else [0] * PHASES
        await bench.start()
        bench.load(duty)
        while bench.time < switch_clock:
            if arrival == "before" and bench.time == switch_clock // 2:
                bench.inputs.offset = list(offsets)
            await bench.clock()
        bench.inputs.offset = list(offsets)
        bench.inputs.switch = True
        await bench.run(5 * period)

        for k in range(PHASES):
            rises = bench.rises(k)
            where = f"switch at clock {switch_clock}, offsets {arrival}, channel {k} (offset {offsets[k]})"
            start = first_start(offsets[k], period, switch_clock)
            wanted = (bench.time - 1 - (start + 1)) // period + 1
            assert rises, f"{where}: no pulse"
            assert rises[0] == start + 1, f"{where}: first rise at clock {rises[0]}, expected {start + 1}"
            gaps = [after - before for before, after in zip(rises, rises[1:])]
            assert all(gap == period for gap in gaps), f"{where}: rise spacing {gaps}"
            assert len(rises) == wanted, f"{where}: {len(rises)} rises, expected {wanted}"
            enabled = [clock for clock in range(start + 1) if bench.enable_at(k, clock)]
            assert not enabled, f"{where}: pwm_en_o high at clocks {enabled[:4]} before the first period"

    # switching stops, the slots move while every phase is tri-stated, and switching resumes
    offsets = slot_offsets(period, list(reversed(range(PHASES))))
    bench.inputs.switch = False
    await bench.run(period)
    bench.inputs.offset = list(offsets)
    await bench.run(period + 77)
    resume = bench.time
    bench.inputs.switch = True
    await bench.run(4 * period)
    for k in range(PHASES):
        where = f"switch resumed at clock {resume}, channel {k} (offset {offsets[k]})"
        rises = [rise for rise in bench.rises(k) if rise > resume - period]
        start = first_start(offsets[k], period, resume)
        assert rises and rises[0] == start + 1, f"{where}: rises {rises[:2]}, expected the first at {start + 1}"
        assert all(after - before == period for before, after in zip(rises, rises[1:])), f"{where}: rises {rises}"


def cut_pulse(delay, coarse, fine, min_on, held):
    """Clocks and fine code of a pulse without dither carry whose override is
    high for one clock, delay clocks after its first high clock.  A held
    override (switch-off, tri-state) counts for the rest of the pulse, and the
    current limit only in that clock."""
    if delay + 1 >= coarse:
        return coarse, fine
    if delay + 2 < min_on and not held:
        return coarse, fine
    return max(delay + 2, min_on), 0


class OneClockOverride:
    """Raises one override input of each channel for one clock, a set number of
    clocks after the first rise seen from the clock the round begins."""

    def __init__(self, bench, name, plan):
        self.name = name
        self.plan = plan
        self.begin = bench.time
        self.rise = [None] * PHASES

    def __call__(self, b):
        values = getattr(b.inputs, self.name)
        for k in range(PHASES):
            pulse = b.open_pulse[k]
            if self.rise[k] is None and pulse is not None and pulse.rise >= self.begin:
                self.rise[k] = pulse.rise
            values[k] = self.rise[k] is not None and b.time - self.rise[k] == self.plan[k]

    def pulse_and_next(self, bench, k):
        index = next(i for i, pulse in enumerate(bench.pulses[k]) if pulse.rise == self.rise[k])
        return bench.pulses[k][index], bench.pulses[k][index + 1]


@cocotb.test()
async def test_current_limit(dut):
    """The cycle-by-cycle limit ends a pulse at the next clock, never before the
    minimum on-time, and a pulse that starts under it lasts exactly MIN_ON.  A
    limit that is gone before the minimum on-time leaves the pulse alone."""
    period, min_on = 416, 10
    coarse, fine = 150, 20
    word = (coarse << 7) | (fine << 2)
    delays = [0, 3, min_on - 3, min_on - 2, min_on - 1, 40, coarse - 2, coarse - 1]
    bench = Bench(dut, 12)
    await bench.start()
    bench.load([word] * PHASES)
    await bench.run(2 * period)

    # one clock of limit at a different point of each channel's pulse
    for shift in range(2):
        plan = [delays[(k + shift * PHASES) % len(delays)] for k in range(PHASES)]
        override = OneClockOverride(bench, "bal_end", plan)
        await bench.run(period + max(delays) + 2, override)
        bench.inputs.bal_end = [False] * PHASES
        await bench.run(period)
        for k in range(PHASES):
            cut, after = override.pulse_and_next(bench, k)
            want = cut_pulse(plan[k], coarse, fine, min_on, held=False)
            assert (cut.clocks, cut.fine) == want, (
                f"channel {k}: limit {plan[k]} clocks into the pulse gave {cut.clocks} clocks, fine {cut.fine}, "
                f"expected {want}"
            )
            assert (after.clocks, after.fine) == (coarse, fine), f"channel {k}: pulse after the limit {after.clocks}"
            assert after.rise - cut.rise == period, f"channel {k}: rises {cut.rise}, {after.rise}"

    # a limit held high: every pulse still starts at its offset and lasts MIN_ON
    marks = [len(bench.pulses[k]) for k in range(PHASES)]
    bench.inputs.bal_end = [True] * PHASES
    await bench.run(4 * period)
    bench.inputs.bal_end = [False] * PHASES
    await bench.run(2 * period)
    for k in range(PHASES):
        held = [(p.clocks, p.fine) for p in bench.pulses[k][marks[k] + 1 : marks[k] + 4]]
        assert held == [(min_on, 0)] * 3, f"channel {k}: pulses under the limit {held}"
        last = bench.pulses[k][-1]
        assert (last.clocks, last.fine) == (coarse, fine), f"channel {k}: pulse after release {last.clocks}"
        rises = bench.rises(k)[marks[k] :]
        assert all(after - before == period for before, after in zip(rises, rises[1:])), f"channel {k}: rises {rises}"
    bench.require(["limit_cut_end", "rise_under_limit"])


@cocotb.test()
async def test_balance_tristate(dut):
    """The balance tri-state ends a pulse as switch-off does and keeps the phase
    tri-stated until its next period start, where it switches again."""
    period, min_on = 416, 10
    coarse, fine = 150, 20
    word = (coarse << 7) | (fine << 2)
    delays = [0, 4, min_on - 2, min_on - 1, 60, coarse - 2, coarse - 1, 200]
    offsets = slot_offsets(period)
    bench = Bench(dut, 13)
    await bench.start()
    bench.load([word] * PHASES)
    await bench.run(2 * period)

    # one clock of tri-state during or after each channel's pulse
    for shift in range(2):
        plan = [delays[(k + shift * PHASES) % len(delays)] for k in range(PHASES)]
        override = OneClockOverride(bench, "bal_off", plan)
        await bench.run(period + max(delays) + 2, override)
        bench.inputs.bal_off = [False] * PHASES
        await bench.run(period)
        for k in range(PHASES):
            cut, after = override.pulse_and_next(bench, k)
            where = f"channel {k}, tri-state {plan[k]} clocks after the rise"
            want = cut_pulse(plan[k], coarse, fine, min_on, held=True)
            assert (cut.clocks, cut.fine) == want, f"{where}: {cut.clocks} clocks, fine {cut.fine}, expected {want}"
            start = after.rise - 1
            assert counter_at(start, period) == offsets[k], f"{where}: next rise at clock {after.rise}"
            assert after.rise - cut.rise == period and (after.clocks, after.fine) == (coarse, fine)

            # enable: one clock past the fall, then low through the next start clock
            fall = cut.rise + cut.clocks
            low_from = max(fall + 1, cut.rise + plan[k] + 1)
            clocks = range(cut.rise, after.rise + 1)
            enable = [bench.enable_at(k, clock) for clock in clocks]
            wanted = [int(clock < low_from or clock > start) for clock in clocks]
            assert enable == wanted, f"{where}: pwm_en_o from clock {cut.rise} differs from the rule"

    # tri-state in the start clock: no pulse and no enable for that period
    begin = bench.time
    starts = [first_start(offsets[k], period, begin) for k in range(PHASES)]

    def at_start(b):
        for k in range(PHASES):
            b.inputs.bal_off[k] = b.time == starts[k]

    await bench.run(period, at_start)
    bench.inputs.bal_off = [False] * PHASES
    await bench.run(2 * period)
    for k in range(PHASES):
        rises = bench.rises(k)
        skipped = starts[k] + 1
        assert skipped not in rises and skipped - period in rises, f"channel {k}: rises {rises[-4:]}"
        assert skipped + period in rises, f"channel {k}: no rise one period after the skipped one"
        enabled = [clock for clock in range(skipped, skipped + period) if bench.enable_at(k, clock)]
        assert not enabled, f"channel {k}: pwm_en_o high at clocks {enabled[:4]} in the skipped period"
    bench.require(["off_end"])


@cocotb.test()
async def test_balance_random(dut):
    """Current limits and tri-states from the balance stage at random, with the
    other inputs moving as well."""
    bench = Bench(dut, 14)
    await bench.start()
    bench.load([(120 << 7) | (5 << 2) | 1] * PHASES)

    def stimulus(b):
        inp = b.inputs
        rng = b.rng
        for k in range(PHASES):
            if inp.bal_end[k]:
                inp.bal_end[k] = rng.random() >= 1 / 6
            elif rng.random() < 1 / 250:
                inp.bal_end[k] = True
            if inp.bal_off[k]:
                inp.bal_off[k] = rng.random() >= 1 / 20
            elif rng.random() < 1 / 600:
                inp.bal_off[k] = True
        if rng.random() < 1 / 16:
            b.load([random_duty(rng, max(inp.period, 32), max(inp.min_on, 1), max(inp.min_off, 1)) for _ in range(PHASES)])
        if rng.random() < 1 / 500:
            k = rng.randrange(PHASES)
            inp.mask[k] = not inp.mask[k]
        if rng.random() < 1 / 1200:
            order = list(range(PHASES))
            rng.shuffle(order)
            inp.offset = slot_offsets(max(inp.period, 32), order)
        if rng.random() < 1 / 2000:
            inp.period = rng.choice([416, 352, 256, 120])
        if rng.random() < 1 / 3000:
            inp.switch = not inp.switch
        if rng.random() < 1 / 2500:
            inp.min_on = rng.choice([3, 10, 20])
            inp.min_off = rng.choice([3, 10, 20])

    await bench.run(STRETCH * 60 * 416, stimulus)
    bench.require(["limit_cut_end", "off_end", "rise_under_limit", "idle_offset", "duty_end", "min_on_end", "skip_duty"])


def fired_phases(inputs):
    return [inputs.installed[k] and not inputs.fault[k] for k in range(PHASES)]


@cocotb.test()
async def test_allon(dut):
    """All-on at several points of the period: every installed, healthy phase
    fires, shed ones too, the end flag still cuts pulses, and each channel
    resumes at its own period start once all-on is over."""
    period, min_on, min_off = 416, 10, 10
    word = (60 << 7) | (9 << 2)
    offsets = slot_offsets(period)
    bench = Bench(dut, 31)
    await bench.start()
    bench.inputs.mask = [k % 3 != 1 for k in range(PHASES)]
    bench.inputs.fault = [k == PHASES - 1 and PHASES > 2 for k in range(PHASES)]
    bench.inputs.installed = [k != PHASES - 2 or PHASES == 2 for k in range(PHASES)]
    bench.load([word] * PHASES)
    await bench.run(2 * period)

    for start_shift, length in ((0, 150), (37, 600), (205, 40), (411, 3), (123, 1)):
        while (bench.time - 1) % period != start_shift:
            await bench.clock()
        begin = bench.time
        cut_phase = 0
        marks = [len(bench.pulses[k]) for k in range(PHASES)]

        def during(b):
            b.inputs.bal_end[cut_phase] = b.time - begin in (30, 31, 32, 200)

        bench.inputs.allon = True
        await bench.run(length, during)
        bench.inputs.allon = False
        bench.inputs.bal_end = [False] * PHASES
        end = bench.time
        await bench.run(2 * period)

        fired = fired_phases(bench.inputs)
        for k in range(PHASES):
            where = f"all-on from clock {begin} for {length}, channel {k}"
            pulses = bench.pulses[k][marks[k]:]
            if not fired[k]:
                assert not pulses and not any(bench.enable_at(k, c) for c in range(begin, bench.time)), (
                    f"{where}: output on a faulted or missing phase"
                )
                continue
            # high by MIN_OFF + 2 clocks into all-on, whatever the channel was doing
            if length > min_off + 2:
                probe = begin + min_off + 2
                assert any(p.rise <= probe < p.rise + p.clocks for p in pulses), f"{where}: low in clock {probe}"
            for pulse in pulses:
                assert pulse.clocks >= min_on, f"{where}: pulse of {pulse.clocks} clocks at {pulse.rise}"

            # after all-on a shed phase stays off, and an active one rises at its own offset, the
            # first time after MIN_OFF at the latest
            later = [p.rise for p in pulses if p.rise > end]
            if not bench.inputs.mask[k]:
                assert not later, f"{where}: shed phase switched after all-on at {later}"
                continue
            assert later, f"{where}: no pulse after all-on"
            last = [p for p in pulses if p.rise <= end][-1]
            first = max(first_start(offsets[k], period, end) + 1, last.rise + last.clocks + min_off)
            assert later[0] == first, f"{where}: first rise after all-on at {later[0]}, expected {first}"
            late = [(counter_at(rise - 1, period) - offsets[k]) % period for rise in later[1:]]
            assert all(d == 0 for d in late), f"{where}: rises {later} after all-on"
            gaps = [b - a for a, b in zip(later[1:], later[2:])]
            assert all(gap == period for gap in gaps), f"{where}: rises after all-on {later}"
    bench.require(["allon_rise", "allon_end", "allon_limit_end", "shed_fired", "start_while_fired"])


@cocotb.test()
async def test_allon_limit_holds_off(dut):
    """Under all-on a channel whose end flag is high ends its pulse at MIN_ON at
    the earliest, and it rises again only once the flag is low and MIN_OFF has
    passed, also when the flag is high as all-on begins."""
    period, min_on, min_off = 416, 10, 10
    length = 260
    bench = Bench(dut, 36)
    await bench.start()
    bench.load([60 << 7] * PHASES)
    await bench.run(2 * period)
    while (bench.time - 1) % period != 295:
        await bench.clock()
    begin = bench.time + 5

    # flag windows from the all-on start, and the pulses they leave: rise offset and clocks
    windows = {0: [(-5, 40), (70, 71), (90, 180)], 1: [(20, 21), (60, 150)]}
    expected = {0: [(41, 31), (82, 10), (181, 81)], 1: [(1, 21), (32, 30), (151, 111)]}
    marks = [len(bench.pulses[k]) for k in range(PHASES)]

    def flagged(k, clock):
        return any(low <= clock - begin < high for low, high in windows.get(k, []))

    def during(b):
        b.inputs.allon = begin <= b.time < begin + length
        b.inputs.bal_end = [flagged(k, b.time) for k in range(PHASES)]

    await bench.run(5 + length + period, during)

    for k, want in expected.items():
        pulses = [p for p in bench.pulses[k][marks[k]:] if begin <= p.rise <= begin + length]
        seen = [(p.rise - begin, p.clocks) for p in pulses]
        assert seen == want, f"channel {k}: pulses (rise, clocks) {seen} under all-on, expected {want}"
        assert all(p.fine == 0 for p in pulses), f"channel {k}: fine codes {[p.fine for p in pulses]}"
        for p in pulses:
            assert not flagged(k, p.rise - 1), f"channel {k}: rise at {p.rise} with the end flag high"
    bench.require(["allon_limit_waits", "allon_limit_end"])


@cocotb.test()
async def test_alloff(dut):
    """All-off at several points of the pulse: the pulse ends at the later of
    the next clock and MIN_ON with fine code 0, every phase is tri-stated, and
    switching resumes at each channel's first period start after it."""
    period, min_on = 416, 10
    coarse, fine = 150, 20
    word = (coarse << 7) | (fine << 2)
    offsets = slot_offsets(period)
    bench = Bench(dut, 32)
    await bench.start()
    bench.load([word] * PHASES)
    await bench.run(2 * period)
    for delay, length in ((0, 1), (4, 30), (min_on - 2, 100), (60, 500), (coarse - 2, 5), (coarse - 1, 2)):
        window = {"begin": None, "armed": bench.time}

        def stimulus(b):
            pulse = b.open_pulse[0]
            if window["begin"] is None and pulse is not None and pulse.rise > window["armed"]:
                if b.time - pulse.rise == delay:
                    window["begin"] = b.time
            begin = window["begin"]
            b.inputs.alloff = begin is not None and b.time < begin + length

        while window["begin"] is None or bench.time < window["begin"] + length:
            await bench.clock(stimulus)
        bench.inputs.alloff = False
        begin = window["begin"]
        end = begin + length
        await bench.run(2 * period)
        cut = next(pulse for pulse in bench.pulses[0] if pulse.rise == begin - delay)
        want = cut_pulse(delay, coarse, fine, min_on, held=True)
        assert (cut.clocks, cut.fine) == want, f"all-off {delay} clocks in: pulse {cut.clocks}, {cut.fine}, expected {want}"
        for k in range(PHASES):
            where = f"all-off at clock {begin} for {length}, channel {k}"
            fall_limit = begin + max(2, min_on)
            enabled = [c for c in range(fall_limit + 1, end + 1) if bench.enable_at(k, c)]
            assert not enabled, f"{where}: pwm_en_o high at clocks {enabled[:4]}"
            rises = [r for r in bench.rises(k) if r > begin]
            first = first_start(offsets[k], period, end)
            assert rises and rises[0] == first + 1, f"{where}: first rise {rises[:1]}, expected {first + 1}"
    bench.require(["alloff_end"])


@cocotb.test()
async def test_transient_random(dut):
    """All-on and all-off windows at random, with the balance flags, mask,
    faults, kills, switch-offs and duty moving as well."""
    bench = Bench(dut, 33)
    await bench.start()
    bench.load([(120 << 7) | (5 << 2) | 1] * PHASES)
    override_rng = random.Random(34)
    stops = RiseStops(35, {"start": 1 / 12, "waiting": 1 / 2, "fired": 1 / 4}, ("fault", "installed"))

    def stimulus(b):
        inp = b.inputs
        rng = b.rng
        if inp.allon or inp.alloff:
            if override_rng.random() < 1 / 120:
                inp.allon = inp.alloff = False
        elif override_rng.random() < 1 / 900:
            if override_rng.random() < 0.6:
                inp.allon = True
            else:
                inp.alloff = True
        for k in range(PHASES):
            if inp.bal_end[k]:
                inp.bal_end[k] = rng.random() >= 1 / 6
            elif rng.random() < 1 / 400:
                inp.bal_end[k] = True
            if inp.bal_off[k]:
                inp.bal_off[k] = rng.random() >= 1 / 20
            elif rng.random() < 1 / 3000:
                inp.bal_off[k] = True
        if rng.random() < 1 / 16:
            b.load([random_duty(rng, max(inp.period, 32), max(inp.min_on, 1), max(inp.min_off, 1)) for _ in range(PHASES)])
        if rng.random() < 1 / 400:
            k = rng.randrange(PHASES)
            inp.mask[k] = not inp.mask[k]
        if rng.random() < 1 / 1500:
            order = list(range(PHASES))
            rng.shuffle(order)
            inp.offset = slot_offsets(max(inp.period, 32), order)
        if rng.random() < 1 / 4000:
            inp.switch = not inp.switch
        elif not inp.switch and rng.random() < 1 / 300:
            inp.switch = True
        if inp.kill and rng.random() < 1 / 20:
            inp.kill = False
        elif rng.random() < 1 / 8000:
            inp.kill = True
            inp.lowside = [rng.random() < 0.5 for _ in range(PHASES)]
        if rng.random() < 1 / 1500:
            k = rng.randrange(PHASES)
            inp.fault[k] = not inp.fault[k]
        if rng.random() < 1 / 3000:
            k = rng.randrange(PHASES)
            inp.installed[k] = not inp.installed[k]
        if rng.random() < 1 / 3000:
            inp.min_on = rng.choice([3, 10, 20])
            inp.min_off = rng.choice([3, 10, 20])
        if rng.random() < 1 / 3000:
            inp.period = rng.choice([416, 352, 256, 120])
        stops(b)

    await bench.run(STRETCH * 60 * 416, stimulus)
    await bench.run_until(
        [
            "allon_rise",
            "allon_waits",
            "allon_limit_waits",
            "allon_end",
            "allon_limit_end",
            "alloff_end",
            "shed_fired",
            "start_while_fired",
            "kill_end",
            "fault_end",
            "off_end",
            "stop_end",
            "stop_at_start",
            "stop_at_fired_rise",
        ],
        3 * STRETCH * 60 * 416,
        stimulus,
    )
    dut._log.info("stops timed to rise edges: %s", stops.stopped)


@cocotb.test()
async def test_allon_stopped(dut):
    """A phase fault, a balance tri-state or a kill during all-on keeps the
    channel low until its next period start, where all-on fires it again."""
    period = 416
    offsets = slot_offsets(period)
    bench = Bench(dut, 35)
    await bench.start()
    bench.load([(60 << 7) | (3 << 2)] * PHASES)
    await bench.run(2 * period)
    fault_phase, off_phase = 0, PHASES - 1
    begin = bench.time
    causes = []

    # the fault and the kill are set a clock ahead, so they reach the unit in clocks 100 to 104
    # and 700 to 702
    def stimulus(b):
        t = b.time - begin
        b.inputs.fault[fault_phase] = 99 <= t < 104
        b.inputs.bal_off[off_phase] = 180 <= t < 186
        b.inputs.kill = 699 <= t < 702

    bench.inputs.allon = True
    await bench.run(3 * period, stimulus)
    bench.inputs.allon = False
    await bench.run(period)
    causes = [(fault_phase, begin + 105, [fault_phase]), (off_phase, begin + 186, [off_phase]),
              (None, begin + 703, list(range(PHASES)))]
    for _, clear, channels in causes:
        for k in channels:
            start = first_start(offsets[k], period, clear)
            high = [c for c in range(clear, start + 1) if (bench.trace[c][0] >> k) & 1]
            assert not high, f"channel {k}: high at clocks {high[:4]} after the cause cleared at {clear}"
            assert (bench.trace[start + 1][0] >> k) & 1, f"channel {k}: not fired after its period start {start}"


def manager_offsets(count, period):
    """Slot offsets as the phase manager computes them, s x P x ceil(65536 / n) >> 16."""
    step = period * -(-65536 // count)
    return [(slot * step) >> 16 for slot in range(count)]


def check_moved_rises(bench, k, change, old, new, period, coarse, fine):
    """The channel takes the new offset at its first period start from the change on, and
    the period that follows runs to the new offset in the next counter cycle."""
    # the channel sees the new offset one clock after it is driven
    taken = first_start(old, period, change + 1)
    following = taken + period + new - old
    rises = [rise for rise in bench.rises(k) if rise > change + 1]
    wanted = [taken + 1, following + 1]
    while wanted[-1] + period < bench.time - coarse - 2:
        wanted.append(wanted[-1] + period)
    where = f"channel {k}: offset {old} to {new} in clock {change} (counter {counter_at(change, period)})"
    assert rises[: len(wanted)] == wanted, f"{where}: rises {rises[:len(wanted) + 1]}, expected {wanted}"
    pulses = [(p.clocks, p.fine) for p in bench.pulses[k] if p.rise > change + 1]
    assert pulses and all(p == (coarse, fine) for p in pulses), f"{where}: pulses {pulses}"


@cocotb.test()
async def test_offset_moves(dut):
    """A slot offset moves later and earlier at points all over the period, as a drop from
    three phases to two and the add back do: one full pulse per period, with the moved
    period ending at the new offset in the next counter cycle."""
    period, min_on, min_off = 416, 10, 10
    coarse, fine = 60, 12
    word = (coarse << 7) | (fine << 2)
    three = manager_offsets(3, period)
    two = manager_offsets(2, period)
    bench = Bench(dut, 15)
    await bench.start()
    bench.inputs.mask = [k < 2 for k in range(PHASES)]
    bench.inputs.offset = [0] * PHASES
    bench.inputs.offset[1] = three[1]
    bench.load([word] * PHASES)
    await bench.run(2 * period)

    points = [0, 60, three[1] - 1, three[1], three[1] + 1, three[1] + 30, three[1] + coarse + 1,
              two[1] - 1, two[1], two[1] + 1, 350, period - 1]
    for point in points:
        for old, new in ((three[1], two[1]), (two[1], three[1])):
            bench.inputs.offset[1] = old
            await bench.run(2 * period)
            while bench.model.count != point:
                await bench.clock()
            change = bench.time
            bench.inputs.offset[1] = new
            await bench.run(3 * period)
            check_moved_rises(bench, 1, change, old, new, period, coarse, fine)
    bench.require(["offset_later", "start_held"])

    # a shed phase, fired by all-on, gets its slot while it is fired: it takes the new offset
    # at the counter zero (its held offset 0) and starts its next period there in the
    # following counter cycle
    for new in (20, 104, 300):
        for length in (156, 316):
            bench.inputs.mask[1] = False
            bench.inputs.offset[1] = 0
            await bench.run(2 * period)
            while bench.model.count != 300:
                await bench.clock()
            fire = bench.time
            bench.inputs.allon = True
            await bench.run(50)
            bench.inputs.mask[1] = True
            bench.inputs.offset[1] = new
            await bench.run(length - 50)
            bench.inputs.allon = False
            end = bench.time
            await bench.run(4 * period)

            zero = first_start(0, period, fire)
            wanted = [zero + period + new + m * period + 1 for m in range(4)]
            wanted = [rise for rise in wanted if end < rise < bench.time - coarse - 2]
            where = f"offset {new} given under all-on from clock {fire} for {length}"
            rises = [rise for rise in bench.rises(1) if rise > end]
            assert rises[: len(wanted)] == wanted, f"{where}: rises {rises[:4]}, expected {wanted}"
            pulses = [(p.clocks, p.fine) for p in bench.pulses[1] if p.rise > end]
            assert all(p == (coarse, fine) for p in pulses), f"{where}: pulses {pulses}"


ITOT_LSB = 0.125
VIN_LSB = 0.02
FINE_SECONDS = 3e-9 / FINE_STEPS


def expected_raised_on_time(word, before, after, old_offset, new_offset, period, min_on, min_off, itot, dmax=51968,
                            vin=600, ind=100):
    """On-time in fine steps of a kept channel's raised period, word without dither bits."""
    raise_fine = drop_share_raise(before, after, itot, vin, ind, word, old_offset, new_offset, period)
    length = period + new_offset - old_offset
    return on_time_fine(raised_word(word, raise_fine, dmax), 0, length - min_off, min_on)


def physical_raise(before, after, itot, vin=600, ind=100):
    """On-time in fine steps that lifts a phase current by I (n - m) / (n m) through L at Vin,
    in floating point."""
    current = itot * ITOT_LSB * (before - after) / (before * after)
    return ind * 1e-9 * current / (vin * VIN_LSB) / FINE_SECONDS


async def drop_and_measure(bench, before, after, point, period, settle=3):
    """Drops the count from before to after with the manager's slot offsets when the counter
    is at point, and returns the drive clock and the on-times of each kept channel's pulses
    that rise from the clock in which the channels see the drop."""
    old = manager_offsets(before, period)
    new = manager_offsets(after, period)
    bench.inputs.mask = [k < before for k in range(PHASES)]
    bench.inputs.offset = [old[k] if k < before else 0 for k in range(PHASES)]
    await bench.run(settle * period)
    while bench.model.count != point:
        await bench.clock()
    change = bench.time
    bench.inputs.mask = [k < after for k in range(PHASES)]
    bench.inputs.offset = [new[k] if k < after else 0 for k in range(PHASES)]
    await bench.run(4 * period)
    # a period that starts in the clock the drop is driven still sees the old mask
    seen = {}
    for k in range(after):
        seen[k] = [p.clocks * FINE_STEPS + p.fine for p in bench.pulses[k] if p.rise > change + 1]
    return change, old, new, seen


@cocotb.test()
async def test_drop_share(dut):
    """A drop raises every kept channel's next period once, by the on-time that lifts its
    current by I (n - m) / (n m) through the phase inductance plus the stretch of its moved
    period, wherever in the counter cycle the drop lands, for several loads and input
    voltages; an add raises nothing."""
    period, min_on, min_off = 416, 10, 10
    coarse, fine = 40, 8
    word = (coarse << 7) | (fine << 2)
    normal = coarse * FINE_STEPS + fine
    bench = Bench(dut, 16)
    await bench.start()
    bench.load([word] * PHASES)
    high = min(3, PHASES)
    points = [0, 1, 2, 5, 60, 138, 139, 140, 207, 208, 209, 300, 415]
    loads = [(320, 600), (0, 600), (640, 500), (200, 700), (-40, 600)]
    for index, point in enumerate(points):
        itot, vin = loads[index % len(loads)]
        bench.inputs.itot, bench.inputs.vin = itot, vin
        for count in range(high, 1, -1):
            change, old, new, seen = await drop_and_measure(bench, count, count - 1, point, period)
            for k in range(count - 1):
                first = expected_raised_on_time(word, count, count - 1, old[k], new[k], period, min_on, min_off, itot,
                                                vin=vin)
                where = f"channel {k}: drop {count} to {count - 1} at counter {point}, Itot {itot}, Vin {vin}"
                assert seen[k][:3] == [first, normal, normal], f"{where}: on-times {seen[k][:3]}, expected {first} once"
                if new[k] == old[k] and itot > 0:
                    # the share is the physical on-time within the rounding of the reciprocals
                    physical = physical_raise(count, count - 1, itot, vin)
                    assert abs(first - normal - physical) <= 0.01 * physical + 2, f"{where}: {first - normal} against {physical:.1f}"

            # the add back raises nothing
            change = bench.time
            bench.inputs.mask = [k < count for k in range(PHASES)]
            bench.inputs.offset = [old[k] if k < count else 0 for k in range(PHASES)]
            await bench.run(3 * period)
            for k in range(count):
                pulses = [p.clocks * FINE_STEPS + p.fine for p in bench.pulses[k] if p.rise > change]
                assert pulses and set(pulses) == {normal}, f"channel {k}: add to {count}: on-times {pulses}"
    bench.require(["drop_share", "share_pulse", "share_cancel"])


@cocotb.test()
async def test_dr36_stretch_scales_duty(dut):
    """The stretch of a moved period scales the duty word, and the share adds to it: with no
    current the raised on-time is D (P + d) / P, for a period shortened and a period
    lengthened by the move, and a current adds the share on top of that."""
    period, min_on, min_off = 416, 10, 10
    coarse = 40
    word = coarse << 7
    bench = Bench(dut, 36)
    await bench.start()
    bench.load([word] * PHASES)
    # (count before, count after, kept phase watched): a drop to one phase moves phase 1 from
    # its slot to offset 0, and a drop from three to two moves it from slot 1 later
    cases = [(PHASES, 1, 1)] + ([(3, 2, 1)] if PHASES > 2 else [])
    for itot in (0, 480):
        bench.inputs.itot = itot
        for before, after, keep in cases:
            old = manager_offsets(before, period)
            new = manager_offsets(after, period)
            kept = [k for k in range(PHASES) if k < before and (k == keep or after > 1)][:after]
            bench.inputs.mask = [k < before for k in range(PHASES)]
            bench.inputs.offset = [old[k] if k < before else 0 for k in range(PHASES)]
            await bench.run(3 * period)
            while bench.model.count != 5:
                await bench.clock()
            change = bench.time
            bench.inputs.mask = [k in kept for k in range(PHASES)]
            bench.inputs.offset = [0] * PHASES
            for slot, k in enumerate(kept):
                bench.inputs.offset[k] = new[slot]
            await bench.run(3 * period)
            shift = new[kept.index(keep)] - old[keep]
            pulses = [p.clocks * FINE_STEPS + p.fine for p in bench.pulses[keep] if p.rise > change + 1]
            want = expected_raised_on_time(word, before, after, old[keep], new[kept.index(keep)], period, min_on,
                                           min_off, itot)
            where = f"drop {before} to {after}, phase {keep} from offset {old[keep]} by {shift}, Itot {itot}"
            assert pulses[:2] == [want, coarse * FINE_STEPS], f"{where}: on-times {pulses[:2]}, expected {want} once"
            scaled = coarse * FINE_STEPS * (period + shift) / period
            share = physical_raise(before, after, itot)
            assert abs(want - scaled - share) <= 0.01 * (scaled + share) + 4, f"{where}: {want} against {scaled:.1f} + {share:.1f}"
    bench.require(["drop_share_stretch", "share_pulse"])


@cocotb.test()
async def test_dr40_raise_within_dmax(dut):
    """A raise never takes a pulse past DMAX: with DMAX at 5000 and the 0.75 V duty word of
    3328, a drop at a high current gives the kept phases a pulse of DMAX, and a duty word above
    DMAX (a balance trim) is not raised at all."""
    period, min_on, min_off = 416, 10, 10
    dmax = 5000
    bench = Bench(dut, 40)
    await bench.start()
    bench.inputs.dmax = dmax
    bench.inputs.itot = 1600
    for word in (3328, 5120):
        bench.load([word] * PHASES)
        for point in (0, 100, 300):
            change, old, new, seen = await drop_and_measure(bench, 2, 1, point, period)
            want = expected_raised_on_time(word, 2, 1, old[0], new[0], period, min_on, min_off, 1600, dmax=dmax)
            where = f"word {word}, drop at counter {point}"
            assert want == max(word, dmax) >> DITHER_BITS, f"{where}: the case does not reach the cap ({want})"
            assert seen[0][:2] == [want, word >> DITHER_BITS], f"{where}: on-times {seen[0][:2]}, expected {want} once"
    bench.require(["share_pulse"])


@cocotb.test()
async def test_dr35_raise_cancelled_by_add(dut):
    """A rise of the count cancels a pending raise and ends a raise in progress, so a kept
    channel delivers no raised pulse while the larger set switches again. An add that comes
    after a raised pulse has passed D ends that pulse at the next clock."""
    period, min_on, min_off = 416, 10, 10
    coarse = 40
    word = coarse << 7
    normal = coarse * FINE_STEPS
    bench = Bench(dut, 35)
    await bench.start()
    bench.inputs.itot = 480
    bench.load([word] * PHASES)
    count = min(3, PHASES)
    old = manager_offsets(count, period)
    new = manager_offsets(count - 1, period)
    target = count - 2
    point = (old[target] - 8) % period
    # (counter at the drop, clocks to the add): pending raises, and a raised pulse of the last
    # kept channel that the add reaches before D and after it
    cases = [(10, 16), (10, 100), (0, 30), (200, 40), (point, 20), (point, 56)]
    for point, delay in cases:
        bench.inputs.mask = [k < count for k in range(PHASES)]
        bench.inputs.offset = [old[k] if k < count else 0 for k in range(PHASES)]
        await bench.run(3 * period)
        while bench.model.count != point:
            await bench.clock()
        change = bench.time
        bench.inputs.mask = [k < count - 1 for k in range(PHASES)]
        bench.inputs.offset = [new[k] if k < count - 1 else 0 for k in range(PHASES)]
        await bench.run(delay)
        added = bench.time
        bench.inputs.mask = [k < count for k in range(PHASES)]
        bench.inputs.offset = [old[k] if k < count else 0 for k in range(PHASES)]
        await bench.run(4 * period)
        for k in range(count - 1):
            where = f"channel {k}: drop at counter {point}, add {delay} clocks later"
            pulses = [(p.rise, p.clocks, p.fine) for p in bench.pulses[k] if p.rise > change + 1]
            late = [pulse for pulse in pulses if pulse[0] + coarse < added + 4]
            for rise, clocks, fine in pulses:
                if (rise, clocks, fine) in late:
                    # the raise held the pulse past D; the channels see the add in the clock after it is
                    # driven, whose decision uses D, so the clock after that is the last high one
                    assert clocks == added + 3 - rise and fine == 0, f"{where}: pulse at {rise}: {clocks} clocks, fine {fine}"
                else:
                    assert clocks * FINE_STEPS + fine == normal, f"{where}: pulse at {rise}: {clocks} clocks after the add"
            assert len(late) == (1 if (k == target and delay == 56) else 0), f"{where}: pulses {pulses[:3]}"
    bench.require(["drop_share", "share_cancel"])


@cocotb.test()
async def test_min_times_above_period(dut):
    """MIN_ON + MIN_OFF above the period: no pulse in any period, the active channels keep
    their low side on, and an all-on still fires every channel with both minimum times."""
    period = 416
    bench = Bench(dut, 41)
    await bench.start()
    bench.load([(100 << 7)] * PHASES)
    await bench.run(2 * period)
    bench.inputs.min_on, bench.inputs.min_off = 200, 250
    await bench.run(2)
    quiet = bench.time
    await bench.run(3 * period)
    for k in range(PHASES):
        rises = [rise for rise in bench.rises(k) if rise > quiet + period]
        assert not rises, f"channel {k}: rises {rises[:3]} with MIN_ON + MIN_OFF above the period"
        assert all(bench.enable_at(k, clock) for clock in range(quiet + period, bench.time)), f"channel {k}: low side released"
    # under all-on a one-clock end flag every 300 clocks ends each fired pulse
    def limit(b):
        b.inputs.bal_end = [(b.time - fire) % 300 == 299] * PHASES

    bench.inputs.allon = True
    fire = bench.time
    await bench.run(3 * period, limit)
    bench.inputs.allon = False
    bench.inputs.bal_end = [False] * PHASES
    await bench.run(2 * period)
    for k in range(PHASES):
        pulses = [p for p in bench.pulses[k] if p.rise > fire]
        assert len(pulses) >= 2, f"channel {k}: {len(pulses)} fired pulses"
        assert all(p.clocks >= 200 for p in pulses), f"channel {k}: pulses {[p.clocks for p in pulses]}"
        gaps = [after.rise - (before.rise + before.clocks) for before, after in zip(pulses, pulses[1:])]
        assert all(gap >= 250 for gap in gaps), f"channel {k}: low times {gaps}"
    bench.require(["skip_window", "allon_rise"])
