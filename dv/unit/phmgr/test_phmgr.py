import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from phmgr_model import ITOT_W, LEVELS, PhmgrModel, popcount

OFFSET_W = 9
FRAME = 16
LEVEL_W = ITOT_W

TMR_INSTANCES = (
    "u_mask",
    "u_count",
    "u_slot",
    "u_shown_offset",
    "u_bank",
    "u_staged",
    "u_dwell",
    "u_timer",
    "u_pointer",
    "u_flag",
    "u_filter.u_strobe",
    "u_filter.u_diff",
    "u_filter.u_state",
    "u_filter.u_flag",
    "u_offset.u_source",
    "u_offset.u_step",
    "u_offset.u_offset",
    "u_offset.u_settle",
)

AMPS = 8  # total current codes per ampere


def reset_levels():
    """PH_THRESH reset values: ADD 240n, DROP max(0, 240(n-1) - 80)."""
    add = [240 * n for n in range(1, LEVELS + 1)]
    drop = [max(0, 240 * (n - 1) - 80) for n in range(1, LEVELS + 1)]
    return add, drop


def defaults(phases):
    add, drop = reset_levels()
    return {
        "upd": 0,
        "regulate": 0,
        "itot": 0,
        "installed": (1 << phases) - 1,
        "manage": 0,
        "rotate": 0,
        "dwell": 2083,
        "rotate_time": 20833,
        "filter": 4,
        "add": add,
        "drop": drop,
        "fast": 125829,
        "slew": 62915,
        "vid": 1500,
        "ref": 1500 << 16,
        "period": 416,
        "fault": 0,
        "tre_apply": 0,
        "tre_active": 0,
    }


def pack(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return word


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.phases = len(dut.phmgr_mask_o)
        self.model = PhmgrModel(self.phases)
        self.x = defaults(self.phases)
        self.out = None
        self.cycle = 0
        self.frame = 0
        self.updates = 0
        self.history = []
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
        self.x["tre_apply"] = 0
        self._drive()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.frame = 0
        self.at_falling_edge = True

    def _drive(self):
        d = self.dut
        x = self.x
        d.upd_i.value = x["upd"]
        d.regulate_i.value = x["regulate"]
        d.itot_i.value = x["itot"] & ((1 << ITOT_W) - 1)
        d.cfg_installed_i.value = x["installed"]
        d.cfg_manage_i.value = x["manage"]
        d.cfg_rotate_i.value = x["rotate"]
        d.cfg_dwell_i.value = x["dwell"]
        d.cfg_rotate_time_i.value = x["rotate_time"]
        d.cfg_ph_filter_i.value = x["filter"]
        d.cfg_ph_add_i.value = pack(x["add"], LEVEL_W)
        d.cfg_ph_drop_i.value = pack(x["drop"], LEVEL_W)
        d.cfg_dvid_fast_i.value = x["fast"]
        d.cfg_dvid_slew_i.value = x["slew"]
        d.cfg_vid_i.value = x["vid"]
        d.ref_value_i.value = x["ref"]
        d.cfg_period_i.value = x["period"]
        d.phase_fault_i.value = x["fault"]
        d.tre_apply_i.value = x["tre_apply"]
        d.tre_active_i.value = x["tre_active"]

    def _read(self):
        packed = int(self.dut.phmgr_offset_o.value)
        return {
            "mask": int(self.dut.phmgr_mask_o.value),
            "count": int(self.dut.phmgr_count_o.value),
            "offsets": [(packed >> (OFFSET_W * k)) & ((1 << OFFSET_W) - 1) for k in range(self.phases)],
            "bank": int(self.dut.phmgr_bank_o.value),
            "no_phase": int(self.dut.phmgr_no_phase_o.value),
            "tmr_err": int(self.dut.phmgr_tmr_err_o.value),
        }

    def _handle(self, path):
        handle = self.dut
        for name in path.split("."):
            handle = getattr(handle, name)
        return handle

    async def step(self, upd=None, upsets=(), **changes):
        """One clock; the update strobe comes every 16 clocks unless upd is given.
        tre_apply is a one-clock pulse."""
        if not self.at_falling_edge:
            await FallingEdge(self.dut.clk)
        self.at_falling_edge = False
        self.x["tre_apply"] = 0
        self.x.update(changes)
        self.x["upd"] = int(self.frame == FRAME - 1) if upd is None else upd
        self._drive()
        for path, copy, bit in upsets:
            handle = getattr(self._handle(path), f"u_copy{copy}").q
            handle.value = int(handle.value) ^ (1 << (bit % len(handle)))
            self.model.upset = True
            self.upsets += 1
        await ReadOnly()
        expected = self.model.outputs()
        self.out = self._read()
        assert self.out == expected, f"clock {self.cycle}: expected {expected}, seen {self.out}"
        self.tmr_pulses += self.out["tmr_err"]
        if self.x["upd"]:
            self.updates += 1
            self.history.append(dict(self.out))
        self.model.step(self.x)
        self.cycle += 1
        self.frame = (self.frame + 1) % FRAME

    async def idle(self, cycles, **changes):
        for _ in range(cycles):
            await self.step(**changes)

    async def frames(self, count, **changes):
        """Run until count more update strobes have been sampled."""
        target = self.updates + count
        while self.updates < target:
            await self.step(**changes)

    async def settle(self):
        """Finish the present frame so that outputs after its edge 0 are visible."""
        await self.frames(1)
        await self.step()


async def new_bench(dut, **config):
    bench = Bench(dut)
    bench.x.update(config)
    dut._log.info("%d phases", bench.phases)
    await bench.start()
    return bench


def check_offsets(out, phases, period):
    """Independent check of a set in index order: s*P/count, at most one step below."""
    count = out["count"]
    assert count == popcount(out["mask"]), out
    slot = 0
    for k in range(phases):
        offset = out["offsets"][k]
        if (out["mask"] >> k) & 1:
            exact = slot * period / count
            assert exact - 1 < offset <= exact + 1e-9 + slot * period * (count - 1) / (count * 65536), (
                f"slot {slot} of {count}, period {period}: offset {offset}, exact {exact}"
            )
            assert offset < period or period == 0, out
            slot += 1
        else:
            assert offset == 0, out


def count_changes(history):
    """Index in the update history of each change of count, with old and new count."""
    return [
        (i, history[i - 1]["count"], history[i]["count"])
        for i in range(1, len(history))
        if history[i]["count"] != history[i - 1]["count"]
    ]


def check_announce(history):
    """Every count change was announced on the bank one update before, and the bank equals
    the count at every other update."""
    for i in range(1, len(history)):
        before, now = history[i - 1], history[i]
        if now["count"] != before["count"]:
            assert before["bank"] == now["count"], (i, before, now)
        if now["bank"] != now["count"]:
            assert i + 1 >= len(history) or history[i + 1]["count"] == now["bank"], (i, now)


def managed(**extra):
    """Phase management on, starting outside REGULATE with the fixed set."""
    config = {"manage": 1, "regulate": 0, "dwell": 3, "filter": 0}
    config.update(extra)
    return config


async def shed_to_one(b, dwell=2):
    """Enter REGULATE at zero current and wait until one phase is left."""
    b.x["dwell"] = dwell
    await b.frames(3)
    assert b.out["count"] == popcount(b.x["installed"] & ~b.x["fault"]), b.out
    await b.frames(1, regulate=1, itot=0)
    while b.out["count"] > 1:
        await b.frames(1)
    await b.frames(2)


@cocotb.test()
async def test_first_set(dut):
    """After reset the first edge 0 stages the fixed set and the second presents it."""
    b = await new_bench(dut)
    n = b.phases
    await b.frames(1)
    await b.step()
    assert b.out["mask"] == 0 and b.out["count"] == 0 and b.out["bank"] == n, b.out
    await b.frames(1)
    await b.step()
    assert b.out["mask"] == (1 << n) - 1 and b.out["count"] == n and b.out["bank"] == n, b.out
    assert b.out["offsets"] == [k * 416 // n for k in range(n)], b.out


@cocotb.test()
async def test_fixed_masks_and_periods(dut):
    """Fixed phases: every count and corner period through the 1/N table."""
    b = await new_bench(dut)
    n = b.phases
    rng = random.Random(5)
    full = (1 << n) - 1
    masks = [0, 1, 1 << (n - 1), full, 0xA5 & full, 0x5A & full] + [rng.randrange(1 << n) for _ in range(10)]
    for count in range(n + 1):
        masks.append((1 << count) - 1)
    seen = set()
    for period in (0, 1, 7, 100, 416, 511):
        for mask in masks:
            await b.step(installed=mask, period=period)
            await b.frames(3)
            await b.step()
            assert b.out["mask"] == mask, (mask, b.out)
            check_offsets(b.out, n, period)
            seen.add(b.out["count"])
    assert seen == set(range(n + 1)), seen
    check_announce(b.history)


@cocotb.test()
async def test_add_drop_every_count(dut):
    """Current ramps up through every count and back down: one phase per announce,
    hysteresis between add and drop, and at least the dwell between moves."""
    b = await new_bench(dut, **managed())
    n = b.phases
    add, drop = b.x["add"], b.x["drop"]
    await shed_to_one(b, dwell=4)
    assert b.out["count"] == 1, b.out
    first = len(b.history)
    for c in range(1, n):
        # just above ADD[c]; at c + 1 phases this lies inside the hysteresis band
        await b.frames(3 * 6, itot=add[c - 1] + 1)
        assert b.out["count"] == c + 1, (c, b.out)
        await b.frames(12)
        assert b.out["count"] == c + 1, (c, b.out)
    await b.frames(12, itot=4000)
    assert b.out["count"] == n, b.out
    for c in range(n, 1, -1):
        await b.frames(3 * 6, itot=drop[c - 1] - 1)
        assert b.out["count"] == c - 1, (c, b.out)
    await b.frames(12, itot=-100)
    assert b.out["count"] == 1, b.out
    changes = count_changes(b.history[first:])
    assert len(changes) == 2 * (n - 1), changes
    assert all(abs(new - old) == 1 for _, old, new in changes), changes
    for (i, _, _), (j, _, _) in zip(changes, changes[1:]):
        assert j - i >= b.x["dwell"] + 2, (i, j)
    check_announce(b.history)


@cocotb.test()
async def test_hysteresis_band(dut):
    """A current between DROP[n] and ADD[n] never moves the count."""
    b = await new_bench(dut, **managed(filter=2))
    await shed_to_one(b, dwell=1)
    await b.frames(40, itot=b.x["add"][0] + 40)
    assert b.out["count"] == 2, b.out
    rng = random.Random(3)
    for _ in range(200):
        await b.frames(1, itot=rng.randrange(b.x["drop"][1], b.x["add"][1] + 1))
        assert b.out["count"] == 2, b.out


@cocotb.test()
async def test_dwell_restarts(dut):
    """The dwell counts updates in REGULATE at the present count and restarts outside it."""
    b = await new_bench(dut, **managed(dwell=20))
    n = b.phases
    for _ in range(2):
        await b.frames(4, regulate=0)
        assert b.out["count"] == n, b.out
        await b.frames(1, regulate=1, itot=0)
        start = b.updates
        while b.out["count"] == n:
            await b.frames(1)
        assert b.updates - start >= 21, b.updates - start
    check_announce(b.history)


@cocotb.test()
async def test_swap_restarts_dwell(dut):
    """A rotation or a replacement restarts the dwell, so an add that is wanted waits
    DWELL updates from the swap."""
    dwell = 20
    b = await new_bench(dut, **managed(rotate=1, rotate_time=30))
    await shed_to_one(b)
    b.x["dwell"] = dwell
    quiet = b.x["add"][0] - 40
    for cause in ("rotation", "replacement", "rotation"):
        await b.frames(3 * dwell, itot=quiet)
        assert b.out["count"] == 1, b.out
        if cause == "replacement":
            await b.frames(2, fault=b.out["mask"])
        else:
            mask = b.out["mask"]
            while b.out["mask"] == mask:
                await b.frames(1)
        swap = len(b.history)
        assert b.history[-1]["count"] == 1 and b.history[-1]["mask"] != b.history[-2]["mask"], b.history[-2:]
        await b.frames(dwell + 8, itot=b.x["add"][0] + 8, fault=0)
        announce = next((i for i in range(swap, len(b.history)) if b.history[i]["bank"] == 2), None)
        assert announce is not None, f"{cause}: no add after the swap"
        assert announce - swap >= dwell, f"{cause}: add announced {announce - swap} updates after the swap"
        await b.frames(4 * dwell, itot=-100)
        assert b.out["count"] == 1, b.out
    check_announce(b.history)


@cocotb.test()
async def test_rotation(dut):
    """Over a long run every installed phase takes a share; the count never changes."""
    b = await new_bench(dut, **managed(rotate=1, rotate_time=3))
    n = b.phases
    await shed_to_one(b)
    await b.frames(40, itot=b.x["add"][0] + 8)
    assert b.out["count"] == 2, b.out
    start = len(b.history)
    share = [0] * n
    await b.frames(24 * n)
    for entry in b.history[start:]:
        assert entry["count"] == 2, entry
        for k in range(n):
            share[k] += entry["mask"] >> k & 1
    assert all(share), share
    check_announce(b.history)
    # with no idle phase a rotation does nothing
    await b.frames(60, itot=4000)
    assert b.out["count"] == n, b.out
    mask, offsets = b.out["mask"], b.out["offsets"]
    await b.frames(20)
    assert b.out["mask"] == mask and b.out["offsets"] == offsets, b.out


@cocotb.test()
async def test_fault_replacement(dut):
    """A faulted phase is replaced by an idle healthy phase with the count unchanged,
    until none is idle; then the count drops, and with none healthy no_phase rises."""
    b = await new_bench(dut, **managed())
    n = b.phases
    await shed_to_one(b)
    for _ in range(n - 1):
        active = b.out["mask"]
        leaving = active.bit_length() - 1
        fault = b.x["fault"] | active
        await b.frames(1, fault=fault)
        await b.step()
        assert b.out["count"] == 1 and b.out["bank"] == 1, b.out
        entering = b.out["mask"].bit_length() - 1
        assert entering != leaving and not (fault >> entering) & 1, (fault, b.out)
    await b.frames(1, fault=(1 << n) - 1)
    await b.step()
    assert b.out["bank"] == 0 and b.out["count"] == 1 and b.out["no_phase"] == 1, b.out
    await b.frames(1)
    await b.step()
    assert b.out["count"] == 0 and b.out["mask"] == 0, b.out
    check_announce(b.history)


@cocotb.test()
async def test_fault_replacement_in_slot(dut):
    """With two phases active the entering phase takes the offset of the faulted one."""
    b = await new_bench(dut, **managed())
    n = b.phases
    await shed_to_one(b)
    await b.frames(40, itot=b.x["add"][0] + 8)
    assert b.out["count"] == 2, b.out
    active = b.out["mask"]
    offsets = list(b.out["offsets"])
    leaving = active.bit_length() - 1
    await b.frames(1, fault=1 << leaving)
    await b.step()
    if n > 2:
        assert b.out["count"] == 2 and b.out["bank"] == 2, b.out
        entering = (b.out["mask"] & ~active).bit_length() - 1
        assert b.out["offsets"][entering] == offsets[leaving] == 208, (offsets, b.out)
    else:
        assert b.out["bank"] == 1 and b.out["count"] == 2, b.out
    check_announce(b.history)


@cocotb.test()
async def test_manage_clear_after_replacement(dut):
    """After a replacement that leaves H in index order, clearing MANAGE stages nothing, so a
    fault at the next edge 0 is announced at once."""
    b = await new_bench(dut, **managed())
    n = b.phases
    await b.frames(3)
    await b.frames(4, regulate=1, itot=4000)
    assert b.out["count"] == n, b.out
    for _ in range(20):
        await b.frames(1, itot=240 * (n - 1) - 120)
        if b.out["count"] == n - 1:
            break
    await b.frames(2)
    assert b.out["mask"] == (1 << (n - 1)) - 1 and b.out["count"] == n - 1, b.out
    await b.frames(1, fault=1 << (n - 2))
    await b.frames(1)
    assert b.out["mask"] == ((1 << (n - 2)) - 1) | (1 << (n - 1)), b.out
    assert b.out["bank"] == b.out["count"] == n - 1, b.out
    await b.frames(1, manage=0)
    assert b.out["bank"] == n - 1, b.out
    await b.frames(1, fault=(1 << (n - 2)) | (1 << (n - 1)))
    await b.step()
    assert b.out["bank"] == n - 2 and b.out["count"] == n - 1, b.out
    await b.frames(1)
    await b.step()
    assert b.out["count"] == n - 2 and b.out["mask"] == (1 << (n - 2)) - 1, b.out
    check_announce(b.history)


@cocotb.test()
async def test_fault_no_idle(dut):
    """With every healthy phase active a fault drops the count through the announce."""
    b = await new_bench(dut, **managed())
    n = b.phases
    await b.frames(3)
    await b.frames(4, regulate=1, itot=4000)
    assert b.out["count"] == n, b.out
    await b.frames(1, fault=1)
    await b.step()
    assert b.out["bank"] == n - 1 and b.out["count"] == n, b.out
    await b.frames(1)
    await b.step()
    assert b.out["count"] == n - 1 and not b.out["mask"] & 1, b.out
    check_offsets(b.out, n, 416)
    check_announce(b.history)


@cocotb.test()
async def test_allin_transient(dut):
    """A transient apply brings every healthy phase in without dwell; moves by current hold
    while the override is active."""
    b = await new_bench(dut, **managed())
    n = b.phases
    await shed_to_one(b)
    b.x["dwell"] = 50
    await b.step(tre_apply=1, tre_active=1)
    await b.frames(1)
    await b.step()
    assert b.out["bank"] == n and b.out["count"] == 1, b.out
    await b.frames(1)
    await b.step()
    assert b.out["count"] == n and b.out["mask"] == (1 << n) - 1, b.out
    check_offsets(b.out, n, 416)
    await b.frames(60, itot=0, tre_active=1)
    assert b.out["count"] == n, b.out
    await b.frames(3, tre_active=0)
    assert b.out["count"] == n - 1, b.out
    check_announce(b.history)


@cocotb.test()
async def test_allin_dvid(dut):
    """The start of a fast upward DVID brings every healthy phase in once."""
    b = await new_bench(dut, **managed(fault=1))
    n = b.phases
    await shed_to_one(b)
    b.x["dwell"] = 30
    await b.frames(3, vid=1600, slew=b.x["fast"])
    assert b.out["count"] == 1, b.out
    await b.frames(3, vid=1500, ref=1500 << 16)
    await b.frames(1, vid=1700, slew=b.x["fast"] + 1)
    await b.step()
    assert b.out["bank"] == n - 1, b.out
    await b.frames(1)
    await b.step()
    assert b.out["count"] == n - 1 and b.out["mask"] == ((1 << n) - 1) & ~1, b.out
    # the ramp goes on without a second start, and phases are shed after the dwell
    await b.frames(40, ref=1600 << 16)
    if n > 2:
        assert b.out["count"] < n - 1, b.out
    starts = [event for event in b.model.events if event[1] == "allin"]
    assert len(starts) == 1, starts
    check_announce(b.history)


@cocotb.test()
async def test_manage_toggle(dut):
    """Clearing MANAGE restores every healthy phase in index order; setting it starts from
    the presented set."""
    b = await new_bench(dut, **managed(rotate=1, rotate_time=2))
    n = b.phases
    await shed_to_one(b)
    await b.frames(8 * n, itot=b.x["add"][0] + 8)
    await b.frames(2, manage=0)
    await b.frames(2)
    assert b.out["mask"] == (1 << n) - 1, b.out
    check_offsets(b.out, n, 416)
    await b.frames(2, manage=1)
    assert b.out["count"] >= n - 1, b.out
    check_announce(b.history)


@cocotb.test()
async def test_tmr_upsets(dut):
    """A single-copy upset in any state register is outvoted and flagged."""
    b = await new_bench(dut, **managed(rotate=1, rotate_time=2))
    rng = random.Random(9)
    await b.frames(3)
    b.x["regulate"] = 1
    plan = [(name, copy, rng.randrange(512)) for name in TMR_INSTANCES for copy in range(3)]
    rng.shuffle(plan)
    for index, upset in enumerate(plan):
        changes = {"itot": rng.choice([0, 300, 900, 2000])} if index % 3 == 0 else {}
        await b.step(upsets=[upset], **changes)
        await b.idle(rng.randrange(2, 12))
    await b.idle(2)
    assert b.tmr_pulses == b.upsets == len(plan), (b.tmr_pulses, b.upsets)


@cocotb.test()
async def test_random(dut):
    """Random configuration, current, faults, events and update spacing, with resets."""
    b = await new_bench(dut)
    n = b.phases
    rng = random.Random(77)
    rules = set()
    for block in range(10):
        b.x.update(
            manage=int(rng.random() < 0.8),
            rotate=rng.randrange(2),
            dwell=rng.choice([0, 1, 3, 8]),
            rotate_time=rng.choice([0, 1, 4, 9]),
            filter=rng.randrange(16),
        )
        for _ in range(1500):
            changes = {}
            r = rng.random()
            if r < 0.02:
                changes["itot"] = rng.randrange(-400, 2400)
            elif r < 0.025:
                changes["installed"] = rng.randrange(1 << n)
            elif r < 0.03:
                changes["fault"] = rng.randrange(1 << n) & rng.randrange(1 << n) & rng.randrange(1 << n)
            elif r < 0.032:
                changes["period"] = rng.randrange(512)
            elif r < 0.04:
                changes["regulate"] = int(rng.random() < 0.85)
            elif r < 0.045:
                changes["tre_apply"] = 1
            elif r < 0.05:
                changes["tre_active"] = rng.randrange(2)
            elif r < 0.055:
                changes["vid"] = rng.randrange(1400, 1700)
                changes["slew"] = rng.choice([b.x["fast"], b.x["fast"] + 1])
            elif r < 0.06:
                changes["ref"] = rng.randrange(1400, 1700) << 16
            elif r < 0.062:
                changes["manage"] = rng.randrange(2)
            upd = int(rng.random() < 0.15) if block % 3 == 2 else None
            await b.step(upd=upd, **changes)
        rules.update(event[1] for event in b.model.events)
        if block % 4 == 3:
            await b.reset(cycles=rng.randrange(1, 4))
    dut._log.info("rules taken: %s", sorted(rules))
    for rule in ("present", "wait", "fixed", "replace", "fault_drop", "allin", "add", "drop", "rotate"):
        assert rule in rules, (rule, rules)
