import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

OFFSET_W = 9
FRAME = 16
INVERSE_ONE = 1 << 16

TMR_INSTANCES = ("u_snap", "u_ctrl", "u_inverse", "u_step", "u_angle", "u_work", "u_out")


def inverse(count):
    """1/count in 16 fraction bits, rounded up."""
    return 0 if count == 0 else -(-INVERSE_ONE // count)


def popcount(value):
    return bin(value).count("1")


def offsets_for(mask, period, phases):
    """Slot s is the s-th active phase in index order; its offset is s*P/count through the table."""
    count = popcount(mask)
    step = period * inverse(count)
    offsets = [0] * phases
    slot = 0
    for k in range(phases):
        if (mask >> k) & 1:
            offsets[k] = (slot * step) >> 16
            slot += 1
    return offsets


class PhmgrModel:
    """Clock-level model: a new target is presented at the first update at least
    one pass (phases + 3 clocks) after it first appeared."""

    def __init__(self, phases):
        self.phases = phases
        self.pass_clocks = phases + 3
        self.reset()

    def reset(self):
        self.cycle = 0
        self.mask = 0
        self.count = 0
        self.offsets = [0] * self.phases
        self.target = None
        self.pending = None
        self.pending_ready = 0
        self.tmr_err = 0
        self.upset = False

    def outputs(self):
        return {
            "mask": self.mask,
            "count": self.count,
            "offsets": list(self.offsets),
            "tmr_err": self.tmr_err,
        }

    def step(self, x):
        if x["upd"] and self.pending is not None and self.cycle >= self.pending_ready:
            self.mask, self.count, self.offsets = self.pending
        target = (x["installed"] & ~x["fault"] & ((1 << self.phases) - 1), x["period"])
        if target != self.target:
            mask, period = target
            self.target = target
            self.pending = (mask, popcount(mask), offsets_for(mask, period, self.phases))
            self.pending_ready = self.cycle + self.pass_clocks
        self.tmr_err = int(self.upset)
        self.upset = False
        self.cycle += 1


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.phases = len(dut.phmgr_mask_o)
        self.model = PhmgrModel(self.phases)
        self.x = {"upd": 0, "installed": (1 << self.phases) - 1, "period": 416, "fault": 0}
        self.out = None
        self.cycle = 0
        self.frame = 0
        self.presented = set()
        self.upsets = 0
        self.tmr_pulses = 0
        self.at_falling_edge = False

    async def start(self):
        self.dut.rst_n.value = 0
        self._drive()
        cocotb.start_soon(Clock(self.dut.clk, 3, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.x["upd"] = 0
        self._drive()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.at_falling_edge = True

    def _drive(self):
        self.dut.upd_i.value = self.x["upd"]
        self.dut.cfg_installed_i.value = self.x["installed"]
        self.dut.cfg_period_i.value = self.x["period"]
        self.dut.phase_fault_i.value = self.x["fault"]

    def _read(self):
        packed = int(self.dut.phmgr_offset_o.value)
        return {
            "mask": int(self.dut.phmgr_mask_o.value),
            "count": int(self.dut.phmgr_count_o.value),
            "offsets": [(packed >> (OFFSET_W * k)) & ((1 << OFFSET_W) - 1) for k in range(self.phases)],
            "tmr_err": int(self.dut.phmgr_tmr_err_o.value),
        }

    async def step(self, upd=None, upsets=(), **changes):
        """One clock; the update strobe comes every 16 clocks unless upd is given."""
        if not self.at_falling_edge:
            await FallingEdge(self.dut.clk)
        self.at_falling_edge = False
        self.x.update(changes)
        self.x["upd"] = int(self.frame == 0) if upd is None else upd
        self._drive()
        for name, copy, bit in upsets:
            handle = getattr(getattr(self.dut, name), f"u_copy{copy}").q
            handle.value = int(handle.value) ^ (1 << (bit % len(handle)))
            self.model.upset = True
            self.upsets += 1
        await ReadOnly()
        expected = self.model.outputs()
        self.out = self._read()
        assert self.out == expected, f"clock {self.cycle}: expected {expected}, seen {self.out}"
        self.presented.add((self.out["count"], tuple(self.out["offsets"])))
        self.tmr_pulses += self.out["tmr_err"]
        self.model.step(self.x)
        self.cycle += 1
        self.frame = (self.frame + 1) % FRAME

    async def idle(self, cycles, **changes):
        for _ in range(cycles):
            await self.step(**changes)


async def new_bench(dut):
    bench = Bench(dut)
    dut._log.info("%d phases", bench.phases)
    await bench.start()
    return bench


def check_offsets(out, phases, period):
    """Independent check of the presented set: s*P/count within one step below."""
    count = out["count"]
    assert count == popcount(out["mask"]), out
    slot = 0
    for k in range(phases):
        offset = out["offsets"][k]
        if (out["mask"] >> k) & 1:
            exact = slot * period / count
            assert exact - 1 < offset <= exact + slot * period * (count - 1) / (count * INVERSE_ONE) + 1e-9, (
                f"slot {slot} of {count}, period {period}: offset {offset}, exact {exact}"
            )
            assert offset < period or period == 0, out
            slot += 1
        else:
            assert offset == 0, out


@cocotb.test()
async def test_first_set(dut):
    """Outputs stay zero after reset until the first update after a complete pass."""
    b = await new_bench(dut)
    n = b.phases
    await b.idle(n + 4, upd=1)
    assert b.out["mask"] == 0 and b.out["count"] == 0, b.out
    await b.idle(1, upd=1)
    assert b.out["mask"] == (1 << n) - 1 and b.out["count"] == n, b.out
    assert b.out["offsets"] == [k * 416 // n for k in range(n)], b.out


@cocotb.test()
async def test_masks_and_periods(dut):
    """Every count and corner period through the 1/N table."""
    b = await new_bench(dut)
    n = b.phases
    rng = random.Random(5)
    full = (1 << n) - 1
    masks = [0, 1, 1 << (n - 1), full, 0xA5 & full, 0x5A & full] + [rng.randrange(1 << n) for _ in range(10)]
    for count in range(n + 1):
        masks.append((1 << count) - 1)
    for period in (0, 1, 7, 100, 416, 511):
        for mask in masks:
            await b.step(installed=mask, period=period)
            await b.idle(2 * FRAME)
            assert b.out["mask"] == mask, (mask, b.out)
            check_offsets(b.out, n, period)
    counts = {count for count, _ in b.presented}
    assert counts == set(range(n + 1)), counts


@cocotb.test()
async def test_fault_removal(dut):
    """A faulted phase leaves the mask and the slots close up at the next update."""
    b = await new_bench(dut)
    n = b.phases
    await b.idle(3 * FRAME)
    for phase in range(n):
        await b.step(fault=1 << phase)
        await b.idle(2 * FRAME)
        assert b.out["mask"] == ((1 << n) - 1) & ~(1 << phase), b.out
        check_offsets(b.out, n, 416)
    await b.step(fault=(1 << n) - 1)
    await b.idle(2 * FRAME)
    assert b.out["mask"] == 0 and b.out["count"] == 0 and b.out["offsets"] == [0] * n, b.out


@cocotb.test()
async def test_change_timing(dut):
    """Changes at every position in the frame, and changes during a pass."""
    b = await new_bench(dut)
    n = b.phases
    await b.idle(2 * FRAME)
    for position in range(FRAME):
        while b.frame != position:
            await b.step()
        await b.step(installed=((1 << n) - 1) >> (position % n))
        await b.idle(FRAME + 3)
    # a second change in the middle of a pass restarts it
    for gap in range(1, n + 4):
        await b.step(period=300 + gap)
        await b.idle(gap - 1)
        await b.step(period=200 + gap)
        await b.idle(2 * FRAME)
        assert b.out["offsets"][1] == offsets_for(b.out["mask"], 200 + gap, n)[1], b.out


@cocotb.test()
async def test_tmr_upsets(dut):
    """A single-copy upset in any state register is outvoted and counted."""
    b = await new_bench(dut)
    rng = random.Random(9)
    await b.idle(2 * FRAME)
    plan = [(name, copy, rng.randrange(128)) for name in TMR_INSTANCES for copy in range(3)]
    rng.shuffle(plan)
    for index, upset in enumerate(plan):
        changes = {"period": rng.choice([416, 300])} if index % 3 == 0 else {}
        await b.step(upsets=[upset], **changes)
        await b.idle(rng.randrange(2, 12))
    await b.idle(2)
    assert b.tmr_pulses == b.upsets == len(plan), (b.tmr_pulses, b.upsets)


@cocotb.test()
async def test_random(dut):
    """Random configuration, faults and update spacing, with resets, against the model."""
    b = await new_bench(dut)
    n = b.phases
    rng = random.Random(77)
    for block in range(8):
        for _ in range(1000):
            changes = {}
            r = rng.random()
            if r < 0.01:
                changes["installed"] = rng.randrange(1 << n)
            elif r < 0.02:
                changes["fault"] = rng.randrange(1 << n) & rng.randrange(1 << n)
            elif r < 0.025:
                changes["period"] = rng.randrange(512)
            upd = None if block % 2 == 0 else int(rng.random() < 0.1)
            await b.step(upd=upd, **changes)
        if block % 3 == 2:
            await b.reset(cycles=rng.randrange(1, 4))
    assert len(b.presented) > 20, len(b.presented)
