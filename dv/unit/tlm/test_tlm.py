import os
import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tlm_model import (
    COUNTER_ADDRESSES,
    COUNTER_TOP,
    COUNTERS,
    ENERGY_HI,
    ENERGY_LO,
    ENERGY_W,
    FAULT_W,
    IOUT_AVG,
    IOUT_PEAK,
    ITOT_W,
    LOG_BASE,
    LOG_ENTRIES,
    LOG_STATUS,
    LOG_STRIDE,
    POUT_AVG,
    POUT_PEAK,
    PREACC_W,
    READ_ADDRESSES,
    TIMESTAMP,
    VOUT_AVG,
    VOUT_PEAK,
    Inputs,
    TlmModel,
)

CLOCK_NS = 3
FRAME = 16

# the frame timer keeps updates at least four clocks apart
FAST_FRAME = 4

SOURCES = tuple(source for _, _, source in COUNTERS)
ITOT_MIN = -(1 << (ITOT_W - 1))
ITOT_MAX = (1 << (ITOT_W - 1)) - 1
VOUT_MAX = 4095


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


def log_address(slot, cause=False):
    return LOG_BASE + LOG_STRIDE * slot + (4 if cause else 0)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = TlmModel(PHASES)
        self.inputs = Inputs()
        self.clocks = 0
        self.rng = random.Random(cocotb.RANDOM_SEED)

    def drive(self, inputs):
        dut = self.dut
        dut.upd_i.value = inputs.upd
        dut.vout_i.value = inputs.vout & VOUT_MAX
        dut.itot_i.value = inputs.itot & ((1 << ITOT_W) - 1)
        dut.paddr_i.value = inputs.addr
        dut.tlm_rd_i.value = inputs.rd
        dut.tlm_clear_i.value = inputs.clear
        dut.cfg_window_i.value = inputs.window
        dut.fault_evt_i.value = inputs.fault & ((1 << FAULT_W) - 1)
        dut.phase_fault_evt_i.value = inputs.phase_fault & ((1 << PHASES) - 1)
        for source in SOURCES:
            getattr(dut, source).value = inputs.events.get(source, 0)

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self.inputs = Inputs()
        self.drive(self.inputs)
        self.dut.rst_n.value = 0
        await Timer(2 * CLOCK_NS, unit="ns")
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()

    def compare(self, address, where=""):
        seen = read(self.dut.tlm_rdata_o)
        expected = self.model.read(address)
        assert seen == expected, (
            f"clock {self.clocks}{where}: read {address:#05x} gave {seen:#x}, expected {expected:#x}"
        )

    async def check_all(self, where=""):
        """Every telemetry address in the present clock, with the read strobe low."""
        self.dut.tlm_rd_i.value = 0
        for address in READ_ADDRESSES:
            self.dut.paddr_i.value = address
            await Timer(1, unit="ps")
            self.compare(address, where)
        self.dut.paddr_i.value = self.inputs.addr
        self.dut.tlm_rd_i.value = self.inputs.rd
        await Timer(1, unit="ps")

    async def cycle(self, inputs=None, full=False, deposit=None, release=False):
        """One clock: drive, compare the read of this clock, then let the edge act on both."""
        if inputs is not None:
            self.inputs = inputs
        await FallingEdge(self.dut.clk)
        if release:
            self.dut.rst_n.value = 1
            self.model.reset()
        self.drive(self.inputs)
        if deposit is not None:
            deposit()
            await Timer(1, unit="ps")
        if full:
            await self.check_all()
        await ReadOnly()
        self.compare(self.inputs.addr)
        await RisingEdge(self.dut.clk)
        self.model.edge(self.inputs)
        self.clocks += 1

    async def skip(self, count):
        """Idle clocks with no read strobe and no check, for the long windows."""
        idle = replace(self.inputs, upd=0, rd=0, clear=0, fault=0, phase_fault=0, events={})
        await FallingEdge(self.dut.clk)
        self.drive(idle)
        # one timer to just past the last rising edge, far cheaper than a trigger per clock
        await Timer(CLOCK_NS * count - CLOCK_NS / 3, unit="ns")
        for _ in range(count):
            self.model.edge(idle)
        self.clocks += count
        self.inputs = idle

    def any_sample(self):
        return self.rng.randrange(VOUT_MAX + 1), self.rng.randrange(ITOT_MIN, ITOT_MAX + 1)

    def random_inputs(self, upd, **changes):
        rng = self.rng
        inputs = replace(
            self.inputs,
            upd=upd,
            addr=rng.choice(READ_ADDRESSES),
            rd=int(rng.random() < 0.5),
            clear=0,
            fault=0,
            phase_fault=0,
            events={},
        )
        if upd:
            inputs.vout = rng.randrange(VOUT_MAX + 1)
            inputs.itot = rng.randrange(ITOT_MIN, ITOT_MAX + 1)
        return replace(inputs, **changes)

    async def frames(self, count, frame=FRAME, full=False, sample=None, quick=False):
        """Updates one frame apart, each with fresh samples from sample() if given. A quick
        frame checks only the reads of its first two clocks."""
        for _ in range(count):
            for clock in range(2 if quick else frame):
                inputs = self.random_inputs(int(clock == 0))
                if clock == 1 and sample is not None:
                    inputs.vout, inputs.itot = sample()
                await self.cycle(inputs, full=full)
            if quick:
                await self.skip(frame - 2)


METER_REGISTERS = (VOUT_AVG, IOUT_AVG, POUT_AVG, VOUT_PEAK, IOUT_PEAK, POUT_PEAK)


def meter_registers(model):
    return {address: model.read(address) for address in METER_REGISTERS}


@cocotb.test()
async def test_reset(dut):
    """Reset clears every register, in mid-traffic too, and the first clock after it is served."""
    bench = Bench(dut)
    await bench.start()
    await bench.cycle(Inputs(), full=True)
    for address in READ_ADDRESSES:
        assert bench.model.read(address) == 0

    # traffic with faults and counter events
    for clock in range(40 * FAST_FRAME):
        inputs = bench.random_inputs(int(clock % FAST_FRAME == 0), window=1)
        if clock % 7 == 3:
            inputs.fault = bench.rng.randrange(1, 1 << FAULT_W)
        inputs.events = {source: int(bench.rng.random() < 0.3) for source in SOURCES}
        await bench.cycle(inputs)
    assert any(bench.model.read(address) for address in READ_ADDRESSES)

    # reset between edges, with an update in flight
    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    dut.rst_n.value = 0
    await Timer(100, unit="ps")
    bench.model.reset()
    for address in READ_ADDRESSES:
        dut.paddr_i.value = address
        await Timer(1, unit="ps")
        bench.compare(address, ", reset asserted")

    # updates and events during reset are ignored
    for clock in range(6):
        await FallingEdge(dut.clk)
        bench.drive(bench.random_inputs(int(clock == 0), fault=1, events={source: 1 for source in SOURCES}))
        await RisingEdge(dut.clk)

    # first clock after reset: an update and a fault, every address read
    await bench.cycle(bench.random_inputs(1, fault=2, events={SOURCES[0]: 1}), full=True, release=True)
    for _ in range(FAST_FRAME - 1):
        await bench.cycle(bench.random_inputs(0), full=True)
    await bench.frames(40, frame=FAST_FRAME)
    await bench.cycle(bench.random_inputs(0), full=True)
    assert bench.model.read(TIMESTAMP) == 41
    assert bench.model.read(LOG_STATUS) == 1 | (1 << 4)


async def window_run(bench, k, windows, sample, quick=False):
    """Clear, then run k-windows to their close, checking every address after each close."""
    await bench.cycle(bench.random_inputs(0, window=k, clear=1, rd=0))
    for _ in range(windows):
        await bench.frames(1 << k, frame=FAST_FRAME, sample=sample, quick=quick)
        for _ in range(5):
            await bench.cycle(bench.random_inputs(0))
        await bench.cycle(bench.random_inputs(0), full=True)


@cocotb.test()
async def test_averages_short_windows(dut):
    """Block averages for k = 0 to 12, with rounding toward minus infinity."""
    bench = Bench(dut)
    await bench.start()
    for k in range(13):
        await window_run(bench, k, 2 if k < 10 else 1, bench.any_sample, quick=k >= 10)
        closed = meter_registers(bench.model)
        assert closed[VOUT_AVG] != 0, f"k {k}: no Vout average after the window closed"


@cocotb.test()
async def test_averages_long_windows(dut):
    """k = 13 to 15 at the top of every range, so each sum reaches its full width."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    extremes = (
        lambda: (VOUT_MAX - rng.randrange(4), ITOT_MAX - rng.randrange(4)),
        lambda: (VOUT_MAX - rng.randrange(4), ITOT_MIN + rng.randrange(4)),
        lambda: (rng.randrange(VOUT_MAX + 1), rng.randrange(ITOT_MIN, ITOT_MAX + 1)),
    )
    # the meter has no phase width, so the two-phase run takes only the shortest of these
    windows = (15, 14, 13) if PHASES == 8 else (13,)
    for k, sample in zip(windows, extremes[-len(windows) :]):
        await window_run(bench, k, 1, sample, quick=True)
    assert bench.model.read(POUT_AVG) != 0


@cocotb.test()
async def test_window_change(dut):
    """A new WINDOW applies from the next window, and averages hold between closes."""
    bench = Bench(dut)
    await bench.start()
    await bench.cycle(bench.random_inputs(0, window=2, clear=1, rd=0))
    await bench.frames(2, full=True)
    bench.inputs.window = 4
    await bench.frames(2, full=True)
    # the window of four closes here, the next one takes sixteen updates
    await bench.frames(8, full=True)
    held = meter_registers(bench.model)
    await bench.frames(7)
    await bench.cycle(bench.random_inputs(0), full=True)
    assert meter_registers(bench.model)[VOUT_AVG] == held[VOUT_AVG]
    bench.inputs.window = 0
    await bench.frames(12, full=True)


@cocotb.test()
async def test_peaks(dut):
    """Peaks load on the first update after clear and compare signed for the current."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    await bench.cycle(bench.random_inputs(0, clear=1, rd=0))
    await bench.frames(20, full=True, sample=lambda: (rng.randrange(100, 200), rng.randrange(ITOT_MIN, -1)))
    assert bench.model.read(IOUT_PEAK) >> 31 == 1, "all-negative current must leave a negative peak"
    assert bench.model.read(POUT_PEAK) == 0
    await bench.frames(20, full=True, sample=bench.any_sample)
    for clock in range(6):
        await bench.cycle(bench.random_inputs(int(clock == 0), clear=int(clock == 3), rd=0), full=True)
    assert bench.model.read(VOUT_PEAK) == 0
    await bench.frames(10, full=True, sample=lambda: (0, 0))


@cocotb.test()
async def test_energy(dut):
    """Energy over a long run, carries out of the pre-accumulator, and the latched high half."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    total = 0

    def sample():
        nonlocal total
        vout = rng.randrange(VOUT_MAX - 200, VOUT_MAX + 1)
        if rng.random() < 0.9:
            itot = rng.randrange(ITOT_MAX - 400, ITOT_MAX + 1)
        else:
            itot = rng.randrange(ITOT_MIN, 0)
        total += vout * max(itot, 0)
        return vout, itot

    await bench.frames(3000, frame=FAST_FRAME, sample=sample)
    for _ in range(5):
        await bench.cycle(bench.random_inputs(0))
    await bench.cycle(bench.random_inputs(0), full=True)
    expected = total >> PREACC_W
    assert bench.model.energy_value() == expected, f"energy {bench.model.energy_value()}, sum {expected}"
    assert expected > 2000

    # an energy read in the clock of each increment, with the high half crossing a carry
    energy = bench.dut.u_meter.energy_q
    start = (1 << 32) - 3
    bench.model.energy = start
    await bench.cycle(bench.random_inputs(0), deposit=lambda: setattr(energy, "value", start))
    for _ in range(12):
        for clock in range(FAST_FRAME + 1):
            addr = ENERGY_LO if clock == FAST_FRAME else ENERGY_HI
            inputs = bench.random_inputs(int(clock == 0), addr=addr, rd=1)
            if clock == 1:
                inputs.vout, inputs.itot = VOUT_MAX, ITOT_MAX
            await bench.cycle(inputs, full=(clock == FAST_FRAME))
    await bench.cycle(bench.random_inputs(0, addr=ENERGY_LO, rd=1))
    await bench.cycle(bench.random_inputs(0, addr=ENERGY_HI, rd=1))
    assert bench.model.energy >> 32 == 1

    # the register wraps at 2^48
    top = (1 << ENERGY_W) - 2
    bench.model.energy = top
    await bench.cycle(bench.random_inputs(0), deposit=lambda: setattr(energy, "value", top))
    await bench.frames(8, frame=FAST_FRAME, sample=lambda: (VOUT_MAX, ITOT_MAX))
    await bench.frames(1, full=True)
    assert bench.model.energy < 8


@cocotb.test()
async def test_clear(dut):
    """A clear at every clock of an update in flight."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng

    def positive():
        return rng.randrange(VOUT_MAX + 1), rng.randrange(ITOT_MAX)

    await bench.frames(8, frame=FAST_FRAME)
    for offset in range(-1, 7):
        await bench.frames(6, frame=FAST_FRAME, sample=positive)
        for clock in range(FAST_FRAME + 6):
            inputs = bench.random_inputs(int(clock == 1), clear=int(clock == offset + 1), rd=0)
            await bench.cycle(inputs, full=True)
    await bench.frames(8, frame=FAST_FRAME, full=True)


@cocotb.test()
async def test_log(dut):
    """Log order, simultaneous latches, consecutive clocks, wrap, and reads in the write clock."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    all_phases = (1 << PHASES) - 1

    # one fault, then a fault and phase faults together, then three clocks in a row
    await bench.frames(2)
    await bench.cycle(bench.random_inputs(0, fault=1 << 3, addr=log_address(0)), full=True)
    both = bench.random_inputs(0, fault=0x401, phase_fault=all_phases & 0x81, addr=log_address(1, True))
    await bench.cycle(both, full=True)
    for index in range(3):
        phase = 1 << (index % PHASES)
        await bench.cycle(bench.random_inputs(0, phase_fault=phase, addr=log_address(2 + index)), full=True)

    # a fault in the clock before edge 0 is stamped before the count
    await bench.cycle(bench.random_inputs(1, fault=1 << 5, addr=TIMESTAMP), full=True)
    await bench.cycle(bench.random_inputs(0), full=True)
    assert bench.model.read(log_address(5)) + 1 == bench.model.read(TIMESTAMP)

    # fill and wrap, reading the slot being written in its own clock
    for _ in range(3):
        await bench.cycle(bench.random_inputs(0))
    for index in range(2 * LOG_ENTRIES + 3):
        slot = bench.model.slot
        inputs = bench.random_inputs(int(index % 4 == 0), addr=log_address(slot, rng.random() < 0.5))
        inputs.fault = rng.randrange(0, 1 << FAULT_W)
        inputs.phase_fault = rng.randrange(0, 1 << PHASES) if inputs.fault else rng.randrange(1, 1 << PHASES)
        await bench.cycle(inputs)
        if index % 5 == 0:
            await bench.cycle(bench.random_inputs(0), full=True)
    await bench.cycle(bench.random_inputs(0), full=True)
    assert bench.model.read(LOG_STATUS) >> 4 == LOG_ENTRIES


@cocotb.test()
async def test_counters(dut):
    """Counters step once per clock with their source high, saturate, and read old values."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng

    # random pulses, with the read on a counter whose source is high
    for _ in range(600):
        events = {source: int(rng.random() < 0.25) for source in SOURCES}
        stepping = [address for address, source in zip(COUNTER_ADDRESSES, SOURCES) if events[source]]
        addr = rng.choice(stepping) if stepping else rng.choice(COUNTER_ADDRESSES)
        await bench.cycle(bench.random_inputs(0, events=events, addr=addr))
    await bench.cycle(bench.random_inputs(0), full=True)

    # a mismatch held for fifty clocks counts fifty
    before = bench.model.counters["UPSET_PHMGR"]
    for _ in range(50):
        await bench.cycle(bench.random_inputs(0, events={"phmgr_tmr_err_i": 1}, addr=COUNTER_ADDRESSES[1]))
    await bench.cycle(bench.random_inputs(0), full=True)
    assert bench.model.counters["UPSET_PHMGR"] == before + 50

    # saturation, from a count deposited just below the top
    for index, (name, address, source) in enumerate(COUNTERS):
        handle = bench.dut.g_counter[index].u_counter.count_q
        value = COUNTER_TOP - 2
        bench.model.counters[name] = value

        def deposit(handle=handle, value=value):
            handle.value = value

        await bench.cycle(bench.random_inputs(0, addr=address), deposit=deposit)
        for _ in range(5):
            await bench.cycle(bench.random_inputs(0, events={source: 1}, addr=address))
        await bench.cycle(bench.random_inputs(0, addr=address), full=True)
        assert bench.model.counters[name] == COUNTER_TOP


@cocotb.test()
async def test_close_updates(dut):
    """Updates one to six clocks apart, with short windows that change length and clears."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    gap = 0
    for clock in range(4000):
        upd = int(gap == 0)
        gap = rng.randrange(6) if upd else gap - 1
        inputs = bench.random_inputs(upd)
        inputs.vout, inputs.itot = bench.any_sample()
        if rng.random() < 0.05:
            inputs.window = rng.randrange(4)
        if rng.random() < 0.004:
            inputs.clear = 1
            inputs.rd = 0
        await bench.cycle(inputs, full=(clock % 53 == 0))


@cocotb.test()
async def test_random(dut):
    """Everything at once on a fixed seed: updates, clears, window changes, faults and events."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    for clock in range(12000):
        gap = clock % FRAME
        inputs = bench.random_inputs(int(gap == 0))
        if rng.random() < 0.002:
            inputs.clear = 1
            inputs.rd = 0
        if rng.random() < 0.01:
            inputs.window = rng.randrange(6)
        if rng.random() < 0.03:
            inputs.fault = rng.randrange(1 << FAULT_W)
            inputs.phase_fault = rng.randrange(1 << PHASES)
        inputs.events = {source: int(rng.random() < 0.1) for source in SOURCES}
        await bench.cycle(inputs, full=(clock % 97 == 0))
