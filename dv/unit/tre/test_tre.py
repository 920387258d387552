import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from tre_model import COUNT_MAX, INTEG_BITS, Inputs, TreModel, preset_value

CLOCK_NS = 3
FRAME = 16
ERR_BITS = 9
ITOT_BITS = 13
INTEG_MASK = (1 << INTEG_BITS) - 1


def read(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._path} is {value}"
    return int(value)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Bench:
    """Drives evr_tre on the falling edge with the inputs of the coming clock,
    checks every output against the model in that clock, and keeps an
    update frame of 16 clocks with the error and total current changing at
    edge 0 and the integrator at edge 3 outside overrides."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TreModel()
        self.inputs = Inputs()
        self.time = 0
        self.phase = 0
        self.current = 0
        self.gap = FRAME
        self.pending_err = 0
        self.pending_itot = 0
        self.pending_up = False
        self.pending_integ = None
        self.integ_hold = False
        self.high_run = 0
        self.high_limit = None
        self.high_runs = []
        self.handbacks = []
        self.driven = {}
        Clock(dut.clk, CLOCK_NS, unit="ns").start()

    def drive(self):
        inp = self.inputs
        values = {
            "upd_i": int(inp.upd),
            "err_s0_i": inp.err & ((1 << ERR_BITS) - 1),
            "regulate_i": int(inp.regulate),
            "itot_i": inp.itot & ((1 << ITOT_BITS) - 1),
            "pid_integ_i": inp.integ & INTEG_MASK,
            "cfg_tre_apply_level_i": inp.apply_level,
            "cfg_tre_apply_slope_i": inp.apply_slope,
            "cfg_tre_apply_lag_i": inp.apply_lag,
            "phmgr_dvid_up_i": int(inp.dvid_up),
            "cfg_tre_release_level_i": inp.release_level,
            "cfg_tre_release_slope_i": inp.release_slope,
            "cfg_tre_exit_apply_i": inp.exit_apply,
            "cfg_tre_exit_release_i": inp.exit_release,
            "cfg_tre_time_apply_i": inp.time_apply,
            "cfg_tre_time_release_i": inp.time_release,
            "cfg_tre_blank_i": inp.blank,
            "cfg_tre_en_i": int(inp.enable),
            "cfg_tre_gain_i": inp.gain,
            "cfg_ocp_limit_i": inp.ocp_limit & ((1 << ITOT_BITS) - 1),
        }
        for name, value in values.items():
            if self.driven.get(name) != value:
                getattr(self.dut, name).value = value
                self.driven[name] = value

    def compare(self):
        dut = self.dut
        want = self.model.outputs(self.inputs)
        seen = {
            "allon": read(dut.tre_allon_o),
            "alloff": read(dut.tre_alloff_o),
            "active": read(dut.tre_active_o),
            "apply": read(dut.tre_apply_o),
            "warn": read(dut.tre_warn_o),
            "handback": read(dut.tre_handback_o),
        }
        for name, value in seen.items():
            assert value == int(want[name]), f"clock {self.time}: tre_{name} {value}, expected {int(want[name])}"
        if want["handback"]:
            preset = signed(read(dut.tre_preset_o), INTEG_BITS)
            expected = self.model.preset(self.inputs)
            assert preset == expected, (
                f"clock {self.time}: tre_preset {preset}, expected {expected} "
                f"(integrator {self.inputs.integ}, charge {self.model.charge}, samples {self.model.count}, "
                f"gain {self.inputs.gain})"
            )
            self.handbacks.append((self.time, self.model.count, preset))

        # override length against the programmed time, apart from the model
        if seen["active"]:
            if self.high_run == 0:
                time = self.inputs.time_apply if seen["allon"] else self.inputs.time_release
                self.high_limit = max(time, 1)
            self.high_run += 1
            assert self.high_run <= self.high_limit, f"clock {self.time}: override longer than {self.high_limit}"
        elif self.high_run:
            self.high_runs.append(self.high_run)
            self.high_run = 0
        assert not (seen["allon"] and seen["alloff"]), f"clock {self.time}: all-on and all-off together"

    def frame_inputs(self):
        """Moves the frame on by one clock: adc_upd, then the error and the
        current at edge 0 and the integrator at edge 3."""
        inp = self.inputs
        self.current = self.phase
        if self.phase == 1:
            inp.err = self.pending_err
            inp.itot = self.pending_itot
            inp.dvid_up = self.pending_up
        if self.phase == 3 and self.pending_integ is not None and not self.integ_hold:
            inp.integ = self.pending_integ
        inp.upd = self.phase == 0
        if inp.upd:
            self.integ_hold = self.model.kind is not None
        self.phase += 1
        if self.phase >= self.gap:
            self.phase = 0

    async def clock(self, stimulus=None):
        self.frame_inputs()
        if stimulus is not None:
            stimulus(self)
        self.drive()
        await Timer(1, unit="ps")
        self.compare()
        self.model.step(self.inputs)
        self.time += 1
        await FallingEdge(self.dut.clk)

    async def run(self, clocks, stimulus=None):
        for _ in range(clocks):
            await self.clock(stimulus)

    async def updates(self, count, errors=None, stimulus=None):
        """Runs count updates from the next adc_upd clock on; errors gives the
        error code of each update, or the current pending value is kept."""
        while self.phase != 0:
            await self.clock(stimulus)
        for index in range(count):
            if errors is not None:
                self.pending_err = errors[index]
            await self.run(self.gap, stimulus)

    async def settle(self, count=14):
        await self.updates(count, [0] * count)

    async def reset(self, clocks=3):
        self.dut.rst_n.value = 0
        self.drive()
        await Timer(1, unit="ns")
        await FallingEdge(self.dut.clk)
        for _ in range(clocks):
            for name in ("tre_allon_o", "tre_alloff_o", "tre_active_o", "tre_apply_o", "tre_warn_o"):
                assert read(getattr(self.dut, name)) == 0, f"{name} not held at 0 in reset"
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.phase = 0
        self.high_run = 0

    def require(self, names):
        events = self.model.events
        self.dut._log.info("model events: %s, hand-backs: %d", dict(sorted(events.items())), len(self.handbacks))
        missing = [name for name in names if events.get(name, 0) == 0]
        assert not missing, f"stimulus never produced: {missing}"


async def start(dut, seed, **settings):
    bench = Bench(dut, seed)
    bench.inputs = replace(bench.inputs, **settings)
    bench.pending_integ = bench.inputs.integ
    await bench.reset()
    return bench


@cocotb.test()
async def test_detection_rules(dut):
    """Each condition at its threshold and one past it, and the level of one
    direction against the slope of the other."""
    bench = await start(dut, 1, apply_level=40, apply_slope=24, release_level=30, release_slope=20,
                        time_apply=4, time_release=4, blank=0)
    # (e[n-2], e[n-1], e[n], override expected)
    cases = [
        (30, 30, 40, None),
        (30, 30, 41, "on"),
        (10, 10, 34, None),
        (10, 10, 35, "on"),
        (-25, -25, -30, None),
        (-25, -25, -31, "off"),
        (-5, -5, -25, None),
        (-5, -5, -26, "off"),
        (-200, -100, -60, "off"),
        (200, 100, 60, "on"),
        (-256, -256, 255, "on"),
        (255, 255, -256, "off"),
        (-30, -10, 0, "on"),
        (30, 10, 0, "off"),
    ]
    for older, old, now, expected in cases:
        # the history is kept outside REGULATE, where no override starts
        bench.inputs.regulate = False
        await bench.updates(3, [0, older, old])
        bench.pending_err = now
        await bench.run(1)
        bench.inputs.regulate = True
        await bench.run(1)
        kind = "on" if read(dut.tre_allon_o) else "off" if read(dut.tre_alloff_o) else None
        assert kind == expected, f"samples {older}, {old}, {now}: override {kind}, expected {expected}"
        await bench.settle(3)
    bench.require(["start_on_level", "start_on_slope", "start_off_level", "start_off_slope", "both_directions"])


@cocotb.test()
async def test_timeout_and_exit(dut):
    """The override lasts exactly its time when the error stays out, and ends
    at edge 1 of the first update whose error is back inside the exit level."""
    bench = await start(dut, 2, blank=12, exit_apply=8, exit_release=8)
    for time in (0, 1, 2, 15, 16, 17, 31, 33, 100):
        for kind in ("on", "off"):
            bench.inputs.time_apply = time
            bench.inputs.time_release = time
            sign = 1 if kind == "on" else -1
            runs = len(bench.high_runs)
            await bench.updates(12, [sign * 100] * 12)
            await bench.settle()
            assert bench.high_runs[runs:] == [max(time, 1)], (
                f"time {time}, {kind}: override runs {bench.high_runs[runs:]}, expected one of {max(time, 1)}"
            )

    # exit on the third sample after the start
    bench.inputs.time_apply = 4000
    bench.inputs.time_release = 4000
    for kind in ("on", "off"):
        sign = 1 if kind == "on" else -1
        for inside in (8, 0, -8, -100):
            runs = len(bench.high_runs)
            await bench.updates(5, [sign * 100, sign * 100, sign * 50, sign * inside, sign * inside])
            await bench.settle()
            assert bench.high_runs[runs:] == [3 * FRAME], f"{kind} exit at {sign * inside}: runs {bench.high_runs[runs:]}"
        # one step outside the exit level holds it
        runs = len(bench.high_runs)
        await bench.updates(4, [sign * 100, sign * 9, sign * 9, 0])
        await bench.settle()
        assert bench.high_runs[runs:] == [3 * FRAME], f"{kind} exit at {sign * 9}: runs {bench.high_runs[runs:]}"
    bench.require(["end_timeout", "end_exit"])


@cocotb.test()
async def test_handback_and_blanking(dut):
    """Hand-back lands on the first update after the override, also when the
    override's last clock is an adc_upd clock, and blanking holds off the
    next event for exactly BLANK updates after it."""
    bench = await start(dut, 3, exit_apply=8, blank=5)
    # the override is high from two clocks after adc_upd, so T = 15 ends in an adc_upd clock
    for time in (14, 15, 16):
        bench.inputs.time_apply = time
        count = len(bench.handbacks)
        await bench.updates(0)
        upd_clock = bench.time
        last_high = upd_clock + 2 + time - 1
        await bench.updates(4, [100, 100, 100, 0])
        assert len(bench.handbacks) == count + 1, f"time {time}: hand-backs {bench.handbacks[count:]}"
        clock = bench.handbacks[-1][0]
        expected = upd_clock + FRAME * -(-(last_high - upd_clock + 1) // FRAME)
        assert clock == expected, f"time {time}: last override clock {last_high}, hand-back in clock {clock}"
        await bench.settle(8)

    # an error that comes back inside the exit level and goes out again starts
    # an override again after BLANK updates
    bench.inputs.time_apply = 20
    for blank in (0, 1, 3, 6):
        bench.inputs.blank = blank
        starts = bench.model.events.get("start_on_level", 0)
        first = bench.time
        await bench.updates(blank + 4, [100, 0] + [100] * (blank + 2))
        assert bench.model.events.get("start_on_level", 0) == starts + 2, f"blank {blank}: starts"
        rises = [clock for clock, _, _ in bench.handbacks if clock >= first]
        assert rises and rises[0] == first + 2 * FRAME, f"blank {blank}: hand-backs {rises}"
        await bench.settle(blank + 5)
    bench.require(["masked_blank", "masked_waiting", "handback"])


@cocotb.test()
async def test_level_rearm(dut):
    """A level condition that has started an override starts no other until
    the error has been inside the exit level on one update, while the slope
    conditions still start one."""
    bench = await start(dut, 8, time_apply=20, time_release=20, blank=1, exit_apply=8, exit_release=8)
    for sign, kind in ((1, "on"), (-1, "off")):
        bench.inputs.apply_slope = 511
        bench.inputs.release_slope = 511
        starts = bench.model.events.get(f"start_{kind}_level", 0)
        await bench.updates(12, [sign * 100] * 12)
        assert bench.model.events.get(f"start_{kind}_level", 0) == starts + 1, f"{kind}: held error restarted"

        # one step outside the exit level keeps it disarmed, the exit level itself re-arms it
        await bench.updates(6, [sign * 9] * 3 + [sign * 100] * 3)
        assert bench.model.events.get(f"start_{kind}_level", 0) == starts + 1, f"{kind}: re-armed at 9"
        await bench.updates(6, [sign * 8] * 3 + [sign * 100] * 3)
        assert bench.model.events.get(f"start_{kind}_level", 0) == starts + 2, f"{kind}: not re-armed at 8"

        # disarmed, a slope past its threshold still starts one
        bench.inputs.apply_slope = 24
        bench.inputs.release_slope = 24
        slopes = bench.model.events.get(f"start_{kind}_slope", 0)
        await bench.updates(8, [sign * 100] * 4 + [sign * 60, sign * 60, sign * 100, sign * 100])
        assert bench.model.events.get(f"start_{kind}_slope", 0) == slopes + 1, f"{kind}: no slope start"
        await bench.settle()
    bench.require(["masked_disarmed", "start_on_slope", "start_off_slope"])


@cocotb.test()
async def test_ramp_allowance(dut):
    """While the DVID flag is set, and afterwards until the error has been
    inside the apply exit level, the apply level is raised by LAG: a ramp lag
    of 30 codes over a level of 20 starts nothing, a load step to 40 on top of
    it starts an all-on, and once the error has come back inside the exit
    level a lag of 30 without the flag starts one again."""
    bench = await start(dut, 9, apply_level=20, apply_lag=16, apply_slope=511, time_apply=20, blank=1,
                        exit_apply=8)
    events = bench.model.events

    # the lag of a fast ramp, then its tail after the flag clears
    bench.pending_up = True
    await bench.updates(12, [2 * n for n in range(1, 16)][:12])
    await bench.updates(8, [30] * 8)
    bench.pending_up = False
    await bench.updates(6, [30] * 6)
    assert events.get("start_on_level", 0) == 0, "the ramp lag started an all-on"
    assert read(dut.tre_active_o) == 0

    # inside the exit level the allowance ends
    await bench.updates(2, [8, 8])
    await bench.updates(3, [30] * 3)
    assert events.get("start_on_level", 0) == 1, "no all-on at 30 once the ramp had ended"
    await bench.settle()

    # a load step on top of the lag
    bench.pending_up = True
    await bench.updates(6, [10, 20, 30, 30, 30, 30])
    assert events.get("start_on_level", 0) == 1, "the ramp lag started an all-on"
    await bench.updates(3, [40] * 3)
    assert events.get("start_on_level", 0) == 2, "no all-on for a load step during the ramp"
    bench.pending_up = False
    await bench.settle()

    # a zero allowance leaves the level as it is
    bench.inputs.apply_lag = 0
    bench.pending_up = True
    await bench.updates(4, [10, 21, 21, 21])
    assert events.get("start_on_level", 0) == 3, "no all-on at 21 with LAG 0"
    bench.pending_up = False
    await bench.settle()
    bench.require(["lag_allowed"])


@cocotb.test()
async def test_abort(dut):
    """Leaving REGULATE or a cleared enable ends the override at the next
    clock, and the hand-back still follows."""
    bench = await start(dut, 4, time_apply=400, time_release=400, blank=4)
    for cause in ("regulate", "enable"):
        for delay in (0, 1, 7, 16, 40):
            count = len(bench.handbacks)
            await bench.updates(1, [0])
            await bench.updates(1, [150 if delay % 2 else -150])
            await bench.run(1 + delay)
            setattr(bench.inputs, cause, False)
            await bench.run(1)
            assert not read(dut.tre_active_o), f"{cause} cleared {delay} clocks in: override still on"
            setattr(bench.inputs, cause, True)
            await bench.settle(6)
            assert len(bench.handbacks) == count + 1, (
                f"{cause} abort {delay}: hand-backs {bench.handbacks[count:]}, {bench.model.events}"
            )
    # no event out of REGULATE
    bench.inputs.regulate = False
    await bench.updates(4, [200, 200, -200, -200])
    bench.inputs.regulate = True
    bench.require(["end_abort", "masked_state"])


@cocotb.test()
async def test_preset(dut):
    """Preset with the sample count at its ends and the sum and gain at
    their extremes, including saturation of the integrator."""
    # the highest OCP level puts the all-on ceiling at 3072, the largest total current used
    bench = await start(dut, 5, time_apply=4095, time_release=4095, blank=2, exit_apply=8, exit_release=8,
                        ocp_limit=4095)
    cases = [
        (0, 0, 3072, 255, 0),
        (12345 << 16, 1, -4096, 255, 3),
        ((1 << 35) - 1000, 5, 3072, 255, 40),
        (-(1 << 35) + 1000, 5, -4096, 255, 40),
        (-(1 << 35), 3, 3072, 255, 256),
        (777, 0, -3000, 0, 7),
        (-5 << 16, 50, 2000, 5, 1),
        (3 << 20, -4096, 3072, 128, 255),
    ]
    for integ, start_itot, itot, gain, samples in cases:
        bench.inputs.integ = integ
        bench.pending_integ = integ
        bench.inputs.gain = gain
        bench.pending_itot = start_itot
        await bench.settle(4)
        await bench.updates(1, [100])
        count = len(bench.handbacks)
        bench.pending_itot = itot
        if samples:
            await bench.updates(samples, [100] * samples)
        await bench.settle(4)
        assert len(bench.handbacks) == count + 1, f"case {integ}, {samples}: hand-backs {bench.handbacks[count:]}"
        _, seen_count, preset = bench.handbacks[count]

        # the zero sample that ends the override is an override sample too, and 4095 clocks
        # hold 256 adc_upd clocks
        expected_count = min(samples + 1, COUNT_MAX)
        assert seen_count == expected_count, f"case {integ}, {samples}: {seen_count} samples"
        charge = (itot - start_itot) * seen_count
        independent = preset_value(integ, charge, seen_count, gain)
        assert preset == independent, f"case {integ}, {samples}: preset {preset}, expected {independent}"
    bench.require(["count_full"])


def reactive(bench):
    """A crude loop: load steps push the error out, the overrides pull it
    back, and the total current follows the override."""
    rng = bench.rng
    model = bench.model
    inp = bench.inputs
    if bench.current == 5:
        err = bench.pending_err
        if model.kind == "on":
            err -= rng.randrange(5, 40)
            bench.pending_itot = min(bench.pending_itot + rng.randrange(40, 400), 4095)
        elif model.kind == "off":
            err += rng.randrange(5, 40)
            bench.pending_itot = max(bench.pending_itot - rng.randrange(40, 400), -4096)
        else:
            err = int(err * 0.7) + rng.randrange(-4, 5)
            bench.pending_itot = max(min(bench.pending_itot + rng.randrange(-30, 31), 4095), -4096)
        roll = rng.random()
        if roll < 0.04:
            err += rng.randrange(20, 160)
        elif roll < 0.08:
            err -= rng.randrange(20, 160)
        elif roll < 0.09:
            err = rng.choice([255, -256])
        bench.pending_err = max(min(err, 255), -256)
        bench.pending_integ = (inp.integ + rng.randrange(-(1 << 20), 1 << 20)) if rng.random() < 0.8 else \
            rng.randrange(-(1 << 35), 1 << 35)
    if rng.random() < 1 / 3000:
        inp.regulate = not inp.regulate
    if rng.random() < 1 / 5000:
        inp.enable = not inp.enable
    if not inp.regulate and rng.random() < 1 / 200:
        inp.regulate = True
    if not inp.enable and rng.random() < 1 / 300:
        inp.enable = True
    if bench.current == 1 and rng.random() < 1 / 40:
        # applied registers change at edge 0
        inp.apply_level = rng.choice([0, 5, 40, 100, 255, 511])
        inp.apply_slope = rng.choice([0, 10, 24, 60, 511])
        inp.release_level = rng.choice([0, 5, 40, 100, 256, 511])
        inp.release_slope = rng.choice([0, 10, 24, 60, 511])
        inp.exit_apply = rng.choice([0, 8, 30, 511])
        inp.exit_release = rng.choice([0, 8, 30, 511])
        inp.time_apply = rng.choice([0, 1, 5, 16, 40, 100, 300, 4095])
        inp.time_release = rng.choice([0, 1, 5, 16, 40, 100, 300, 4095])
        inp.blank = rng.choice([0, 1, 2, 5, 20])
        inp.gain = rng.randrange(256)
    if bench.current == 0:
        # now and then a frame whose error conversion timed out, so no update
        bench.gap = 2 * FRAME if rng.random() < 1 / 50 else FRAME


@cocotb.test()
async def test_random(dut):
    """Random error and current traces with the overrides acting on them,
    configuration changes, run-state and enable changes."""
    bench = await start(dut, 6, blank=2)
    await bench.run(60000, reactive)
    bench.require(
        [
            "start_on_level",
            "start_on_slope",
            "start_off_level",
            "start_off_slope",
            "end_timeout",
            "end_exit",
            "end_abort",
            "masked_blank",
            "masked_state",
            "masked_disarmed",
            "handback",
            "both_directions",
        ]
    )


@cocotb.test()
async def test_reset_mid_override(dut):
    """Reset during an override and during the wait for the hand-back clears
    the engine, which then detects again at once."""
    bench = await start(dut, 7, time_apply=25, blank=10)
    for delay in (3, 30):
        await bench.updates(1, [0])
        await bench.updates(1, [120])
        await bench.run(delay)
        await bench.reset(1 + bench.rng.randrange(3))
        bench.pending_err = 0
        await bench.updates(3, [0, 0, 120])
        await bench.run(2)
        assert read(dut.tre_allon_o), f"reset {delay} clocks in: no override after reset"
        await bench.updates(3, [0, 0, 0])
