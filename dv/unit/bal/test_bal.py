import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import bal_model
from bal_model import (
    DUTY_MAX,
    FILTER_FRACTION,
    IPH_BITS,
    TRIM_MAX,
    BalModel,
    Inputs,
    clamp,
    signed,
)

CLOCK_NS = 3
FRAME = 16
CMD_EDGE = 5
TRIM_BITS = 7
IPH_MASK = (1 << IPH_BITS) - 1
IPH_MIN = -(1 << (IPH_BITS - 1))
IPH_MAX = (1 << (IPH_BITS - 1)) - 1


def bench_parameters():
    values = {}
    for item in os.environ.get("EVR_BENCH_PARAMS", "").split():
        name, value = item.split("=", 1)
        values[name] = int(value, 0)
    return values


PHASES = bench_parameters().get("PHASES", 8)


def read(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._path} is {value}"
    return int(value)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count, is_signed=False):
    values = [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]
    return [signed(v, width) for v in values] if is_signed else values


def code(amps):
    return clamp(round(amps / 0.125), IPH_MIN, IPH_MAX)


class CurrentSource:
    """Per-phase currents with an offset, an 800 kHz ripple and rare spikes."""

    def __init__(self, rng):
        self.rng = rng
        self.base = [rng.uniform(-5.0, 40.0) for _ in range(PHASES)]
        self.ripple = rng.uniform(0.0, 9.0)
        self.spike = [0] * PHASES
        self.spike_code = [0] * PHASES

    def sample(self, clock, k):
        rng = self.rng
        if self.spike[k]:
            self.spike[k] -= 1
            return self.spike_code[k]
        if rng.random() < 0.004:
            self.spike[k] = rng.randrange(1, 6)
            self.spike_code[k] = rng.choice([IPH_MAX, IPH_MIN, rng.randrange(IPH_MIN, IPH_MAX + 1)])
            return self.spike_code[k]
        if rng.random() < 0.002:
            self.base[k] = rng.uniform(-30.0, 60.0)
        phase = ((clock + 52 * k) % 416) / 416.0
        tri = 2.0 * phase if phase < 0.5 else 2.0 - 2.0 * phase
        return code(self.base[k] + self.ripple * (tri - 0.5) + rng.gauss(0.0, 0.3))


class Bench:
    """Drives evr_bal on the falling edge and holds every output and trim to
    the model in every clock."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = BalModel(PHASES)
        self.inputs = Inputs.idle(PHASES)
        self.inputs.balance = True
        self.inputs.iph = [0] * PHASES
        self.driven = {}
        self.time = 0
        self.frame = 0
        self.events = {}
        self.source = CurrentSource(self.rng)
        self.rr = 0
        self.adc_pending = []
        self.wrong_tags = True
        Clock(dut.clk, CLOCK_NS, unit="ns").start()

    def note(self, name, condition=True):
        if condition:
            self.events[name] = self.events.get(name, 0) + 1

    def drive(self):
        inp = self.inputs
        values = {
            "upd_i": int(inp.upd),
            "cmd_duty_i": inp.cmd_duty,
            "cmd_vld_i": int(inp.cmd_vld),
            "iph_i": pack(inp.iph, IPH_BITS),
            "iph_vld_i": int(inp.iph_vld),
            "iph_tag_i": inp.iph_tag,
            "phase_mask_i": pack(inp.mask, 1),
            "phase_count_i": inp.count,
            "cfg_balance_i": int(inp.balance),
            "cfg_diode_i": int(inp.diode),
            "cfg_bal_limit_i": inp.bal_limit,
            "cfg_bal_gain_i": inp.bal_gain,
            # this bench checks the proportional trim, with the integral trim off
            "cfg_bal_igain_i": 0,
            "cfg_ocp_phase_cbc_i": inp.cbc_limit & IPH_MASK,
            "cfg_ocp_neg_i": inp.ocp_neg,
            "cfg_de_i": inp.de & IPH_MASK,
        }
        for name, value in values.items():
            if self.driven.get(name) != value:
                getattr(self.dut, name).value = value
                self.driven[name] = value

    def compare(self, inputs):
        dut = self.dut
        model = self.model
        where = f"clock {self.time}"
        duty = unpack(read(dut.bal_duty_o), 16, PHASES)
        assert duty == model.duty, f"{where}: bal_duty_o {duty}, expected {model.duty}"
        vld = read(dut.bal_vld_o)
        assert vld == int(model.vld), f"{where}: bal_vld_o {vld}, expected {int(model.vld)}"
        end = read(dut.bal_end_o)
        want_end = pack(model.end, 1)
        assert end == want_end, f"{where}: bal_end_o {end:0{PHASES}b}, expected {want_end:0{PHASES}b}"
        off = read(dut.bal_off_o)
        want_off = pack(model.off, 1)
        assert off == want_off, f"{where}: bal_off_o {off:0{PHASES}b}, expected {want_off:0{PHASES}b}"
        trims = unpack(read(dut.trim), TRIM_BITS, PHASES, is_signed=True)
        want = model.trims(inputs)
        assert trims == want, f"{where}: trims {trims}, expected {want}"
        self.observe(inputs, want)

    def observe(self, inp, trims):
        limit = bal_model.effective_limit(inp.bal_limit)
        for k in range(PHASES):
            t = trims[k]
            self.note("trim_high", limit > 0 and t == limit)
            self.note("trim_low", limit > 0 and t == -limit)
            self.note("trim_inside", 0 < abs(t) < limit)
            self.note("end", self.model.end[k])
            self.note("off", self.model.off[k])
        self.note("duty_max", self.model.vld and DUTY_MAX in self.model.duty)
        self.note("limit_capped", inp.bal_limit > TRIM_MAX and any(abs(t) == TRIM_MAX for t in trims))

    def adc(self):
        """Current samples: one every two clocks, round-robin over the active
        phases, landing in the latest-sample vector with a one-clock strobe."""
        inp = self.inputs
        inp.iph_vld = False
        if self.adc_pending and self.adc_pending[0][0] <= self.time:
            _, k, value = self.adc_pending.pop(0)
            inp.iph_vld = True
            inp.iph_tag = k
            if k < PHASES:
                inp.iph[k] = value
        if self.time % 2 == 0 and any(inp.mask):
            order = [(self.rr + j) % PHASES for j in range(PHASES)]
            k = next(j for j in order if inp.mask[j])
            self.rr = (k + 1) % PHASES
            tag = k
            if self.wrong_tags and self.rng.random() < 0.01:
                # a tag with no phase behind it, or of an idle phase
                tag = self.rng.randrange(8)
            latency = self.rng.choice([1, 2, 2, 3])
            self.adc_pending.append((self.time + latency, tag, self.source.sample(self.time, k)))
            self.adc_pending.sort(key=lambda entry: entry[0])

    async def clock(self, stimulus=None):
        """One clock, entered and left at a falling edge."""
        inp = self.inputs
        inp.upd = False
        inp.cmd_vld = False
        self.adc()
        if stimulus is not None:
            stimulus(self)
        self.drive()
        snapshot = Inputs(**{**vars(inp), "iph": list(inp.iph), "mask": list(inp.mask)})
        self.model.step(snapshot)
        self.time += 1
        await FallingEdge(self.dut.clk)
        self.compare(snapshot)

    async def run(self, clocks, stimulus=None):
        for _ in range(clocks):
            await self.clock(stimulus)

    async def reset(self, clocks=3):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await Timer(1, unit="ps")
        self.check_cleared("in reset")
        self.inputs.upd = False
        self.inputs.cmd_vld = False
        self.drive()
        for _ in range(clocks):
            await FallingEdge(self.dut.clk)
            self.check_cleared("held in reset")
        self.dut.rst_n.value = 1
        self.model.reset()
        self.adc_pending = []
        self.time = 0

    def check_cleared(self, when):
        for name in ("bal_duty_o", "bal_vld_o", "bal_end_o", "bal_off_o", "trim"):
            assert read(getattr(self.dut, name)) == 0, f"{name} not cleared {when}"

    async def start(self, clocks=3):
        self.dut.rst_n.value = 0
        self.drive()
        await Timer(1, unit="ns")
        await self.reset(clocks)

    def require(self, names):
        missing = [name for name in names if self.events.get(name, 0) == 0]
        self.dut._log.info("events: %s", dict(sorted(self.events.items())))
        assert not missing, f"stimulus never produced: {missing}"


def frame_stimulus(change_config=None, duty=None):
    """Updates every 16 clocks with the command after edge 5, and settings
    that move only at edge 0."""

    def stimulus(bench):
        inp = bench.inputs
        phase = bench.time % FRAME
        if phase == FRAME - 1:
            inp.upd = True
        if phase == CMD_EDGE:
            inp.cmd_duty = duty(bench) if duty else random_duty(bench.rng)
            inp.cmd_vld = True
        if phase == 0 and change_config is not None:
            change_config(bench)

    return stimulus


def random_duty(rng):
    kind = rng.random()
    if kind < 0.6:
        return clamp(3328 + rng.randrange(-200, 200), 0, DUTY_MAX)
    if kind < 0.75:
        return rng.randrange(0, DUTY_MAX + 1)
    if kind < 0.85:
        return rng.randrange(DUTY_MAX - 4000, DUTY_MAX + 1)
    if kind < 0.95:
        return rng.randrange(0, 64)
    return rng.choice([0, DUTY_MAX, 1, 1024, 62000])


def set_mask(inp, mask, consistent=True):
    inp.mask = list(mask)
    inp.count = sum(inp.mask) if consistent else inp.count


@cocotb.test()
async def test_reset_and_first_clock(dut):
    """Outputs are cleared in reset, and a command in the first clock after it lands."""
    bench = Bench(dut, 1)
    await bench.start()

    def first(b):
        if b.time == 0:
            b.inputs.cmd_duty = 4000
            b.inputs.cmd_vld = True

    await bench.clock(first)
    assert read(dut.bal_vld_o) == 1, "command in the first clock after reset not taken"
    assert unpack(read(dut.bal_duty_o), 16, PHASES) == [4000] * PHASES
    await bench.run(200 * FRAME, frame_stimulus())


@cocotb.test()
async def test_steady_currents(dut):
    """Constant currents: the trims settle to the closed form of the rule,
    away from the cycle model."""
    bench = Bench(dut, 2)
    await bench.start()
    inp = bench.inputs
    rng = bench.rng
    bench.wrong_tags = False
    for gain, limit in ((8, 41), (6, 61), (10, 20), (3, 63), (0, 5)):
        inp.bal_gain = gain
        inp.bal_limit = limit
        codes = [rng.randrange(-100, 400) for _ in range(PHASES)]
        bench.source.sample = lambda clock, k, codes=codes: codes[k]
        await bench.run(400 * FRAME, frame_stimulus())
        # a filter section settles within 15/256 of a code above its input
        mean = sum(codes) / PHASES
        trims = unpack(read(dut.trim), TRIM_BITS, PHASES, is_signed=True)
        cap = min(limit, TRIM_MAX)
        for k in range(PHASES):
            ideal = (mean - codes[k]) * (1 << FILTER_FRACTION) / (1 << gain)
            slack = 1 + 32 / (1 << gain)
            low = clamp(ideal - slack, -cap, cap)
            high = clamp(ideal + slack, -cap, cap)
            assert low <= trims[k] <= high, (
                f"gain {gain} limit {limit}: phase {k} trim {trims[k]} outside [{low:.2f}, {high:.2f}] "
                f"for codes {codes}"
            )
        # phases above the average are trimmed down
        if PHASES > 1 and gain >= 6:
            top = max(range(PHASES), key=lambda k: codes[k])
            bottom = min(range(PHASES), key=lambda k: codes[k])
            if codes[top] - codes[bottom] > 8:
                assert trims[top] < 0 < trims[bottom], f"trims {trims} for codes {codes}"


@cocotb.test()
async def test_random_traffic(dut):
    """Random currents, masks, limits and gains, with settings at edge 0."""
    bench = Bench(dut, 3)
    await bench.start()

    def change(b):
        inp = b.inputs
        rng = b.rng
        if rng.random() < 0.05:
            inp.bal_gain = rng.choice([0, 1, 4, 6, 7, 8, 8, 9, 12, 15])
        if rng.random() < 0.05:
            inp.bal_limit = rng.choice([0, 1, 10, 41, 41, 60, 61, 62, 63])
        if rng.random() < 0.02:
            inp.balance = rng.random() < 0.8
        if rng.random() < 0.03:
            inp.diode = not inp.diode
        if rng.random() < 0.03:
            inp.de = rng.choice([0, 0, 8, -8, 40, rng.randrange(IPH_MIN, IPH_MAX + 1)])
        if rng.random() < 0.03:
            inp.cbc_limit = rng.choice([400, 300, 200, 511, -20, rng.randrange(IPH_MIN, IPH_MAX + 1)])
        if rng.random() < 0.03:
            inp.ocp_neg = rng.choice([200, 100, 0, 1023, rng.randrange(0, 1024)])
        if rng.random() < 0.03:
            mask = [rng.random() < 0.7 for _ in range(PHASES)]
            set_mask(inp, mask)

    await bench.run(2500 * FRAME, frame_stimulus(change))
    bench.require(["trim_high", "trim_low", "trim_inside", "end", "off", "duty_max", "limit_capped"])


@cocotb.test()
async def test_phase_add_and_drop(dut):
    """Phases come and go: an added phase starts at zero trim and its stale
    sample is ignored until a new one arrives."""
    bench = Bench(dut, 4)
    await bench.start()
    inp = bench.inputs
    inp.bal_gain = 6
    inp.cbc_limit = 100
    inp.diode = True
    inp.de = 20

    def change(b):
        if b.rng.random() < 0.1 and PHASES > 1:
            k = b.rng.randrange(PHASES)
            mask = list(b.inputs.mask)
            mask[k] = not mask[k]
            if any(mask):
                set_mask(b.inputs, mask)
                b.note("mask_change")

    await bench.run(1500 * FRAME, frame_stimulus(change))
    bench.require(["trim_high", "trim_inside", "end", "off"] + (["mask_change"] if PHASES > 1 else []))


@cocotb.test()
async def test_free_timing(dut):
    """Update and command strobes at any clock, settings changing at any clock,
    and counts that disagree with the mask."""
    bench = Bench(dut, 5)
    await bench.start()

    def stimulus(b):
        inp = b.inputs
        rng = b.rng
        inp.upd = rng.random() < 0.15
        if rng.random() < 0.2:
            inp.cmd_duty = random_duty(rng)
            inp.cmd_vld = True
        if rng.random() < 0.01:
            inp.bal_gain = rng.randrange(16)
        if rng.random() < 0.01:
            inp.bal_limit = rng.randrange(64)
        if rng.random() < 0.01:
            inp.balance = not inp.balance
        if rng.random() < 0.01:
            inp.mask = [rng.random() < 0.6 for _ in range(PHASES)]
            inp.count = rng.choice([sum(inp.mask), rng.randrange(16)])
        if rng.random() < 0.01:
            inp.cbc_limit = rng.randrange(IPH_MIN, IPH_MAX + 1)
            inp.ocp_neg = rng.randrange(1024)
            inp.de = rng.randrange(IPH_MIN, IPH_MAX + 1)
            inp.diode = rng.random() < 0.5

    await bench.run(20000, stimulus)
    bench.require(["trim_high", "trim_low", "end", "off"])


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in mid-traffic clears trims, filters and flags, and a command in
    the first clock after release is taken."""
    bench = Bench(dut, 6)
    await bench.start()
    bench.inputs.bal_gain = 5
    for _ in range(4):
        await bench.run(bench.rng.randrange(100, 300) * FRAME + bench.rng.randrange(FRAME), frame_stimulus())
        await bench.reset(1 + bench.rng.randrange(3))

        def first(b):
            if b.time == 0:
                b.inputs.cmd_duty = random_duty(b.rng)
                b.inputs.cmd_vld = True

        await bench.clock(first)
        assert read(dut.bal_vld_o) == 1, "command in the first clock after reset not taken"
        await bench.run(50 * FRAME, frame_stimulus())
