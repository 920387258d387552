import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from ref_model import (
    DAC_MAX,
    DAC_W,
    FRAC_W,
    ITOT_W,
    LOADLINE_W,
    RAMP_START,
    RAMP_STOP,
    RAMP_TRACK,
    RAMP_ZERO,
    REF_W,
    SLEW_1MV_US,
    SLEW_40MV_US,
    SLEW_5MV_US,
    SLEW_MAX,
    SLEW_W,
    Inputs,
    RefModel,
    droop_of,
    target_of,
)

CLOCK_NS = 3
FRAME = 16

# a shorter frame keeps the long ramps quick, and edges 0 to 2 still
# complete before the next update
SHORT_FRAME = 4

# triplicated registers inside evr_ref
TMR_REGISTERS = ("u_reference", "u_droop", "u_dac", "u_stage")

ITOT_MIN = -(1 << (ITOT_W - 1))
ITOT_MAX = (1 << (ITOT_W - 1)) - 1
LOADLINE_MAX = (1 << LOADLINE_W) - 1
VID_075 = 1500

# the bit of R worth 512 DAC codes
REF_BIT_512 = FRAC_W + 9


def read(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._path} is {value}"
    return int(value)


def copy_handle(dut, register, copy):
    return getattr(getattr(dut, register), f"u_copy{copy}").q


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = RefModel()
        self.inputs = Inputs()
        self.frame = FRAME
        self.clocks = 0
        self.updates = 0
        self.upsets = 0

    def drive(self):
        dut = self.dut
        inputs = self.inputs
        dut.upd_i.value = inputs.upd
        dut.ramp_i.value = inputs.ramp
        dut.cfg_vid_i.value = inputs.vid
        dut.cfg_dvid_slew_i.value = inputs.dvid_slew
        dut.cfg_ss_slew_i.value = inputs.ss_slew
        dut.cfg_sd_slew_i.value = inputs.sd_slew
        dut.cfg_loadline_i.value = inputs.loadline
        dut.itot_i.value = inputs.itot & ((1 << ITOT_W) - 1)

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self.inputs = Inputs()
        self.drive()
        self.dut.rst_n.value = 0
        await Timer(2 * CLOCK_NS, unit="ns")
        await FallingEdge(self.dut.clk)
        self.check_no_upset_status(", reset held")
        self.dut.rst_n.value = 1
        self.model.reset()

    def check(self, where=""):
        dut = self.dut
        model = self.model
        context = f"clock {self.clocks}{where}"
        value = read(dut.ref_value_o)
        dac = read(dut.ref_dac_o)
        assert value == model.value, f"{context}: R {value:#x}, expected {model.value:#x}"
        assert dac == model.dac, f"{context}: DAC code {dac}, expected {model.dac}"
        at_target = read(dut.ref_at_target_o)
        at_zero = read(dut.ref_at_zero_o)
        assert at_target == int(model.at_target(self.inputs.vid)), f"{context}: at_target {at_target}"
        assert at_zero == int(model.at_zero()), f"{context}: at_zero {at_zero}"
        if not self.upsets:
            self.check_no_upset_status(where)

    def check_no_upset_status(self, where=""):
        status = read(self.dut.ref_tmr_err_o)
        assert status == 0, f"clock {self.clocks}{where}: ref_tmr_err_o {status} with no upset since reset"

    def check_copies_agree(self):
        for register in TMR_REGISTERS:
            values = [read(copy_handle(self.dut, register, copy)) for copy in range(3)]
            assert len(set(values)) == 1, f"clock {self.clocks}: {register} copies {[hex(v) for v in values]}"

    async def upset(self, register, copy, bit):
        """Flip one bit of one copy after the falling edge, where the vote must hide it."""
        handle = copy_handle(self.dut, register, copy)
        flipped = read(handle) ^ (1 << bit)
        handle.value = flipped
        await Timer(500, unit="ps")
        await ReadOnly()
        assert read(handle) == flipped, f"{register}.u_copy{copy} did not take the upset"
        assert read(getattr(self.dut, register).mismatch_o) == 1
        self.check(f", {register}.u_copy{copy} bit {bit} upset")
        self.upsets += 1

    async def cycle(self, upd=0, upset=None):
        await FallingEdge(self.dut.clk)
        self.inputs.upd = upd
        self.drive()
        if upset is not None:
            await self.upset(*upset)
        await RisingEdge(self.dut.clk)
        self.model.edge(self.inputs)
        self.clocks += 1
        self.updates += upd
        await ReadOnly()
        self.check()
        if upset is not None:
            self.check_copies_agree()

    async def update(self, upset_at=None, upset=None):
        """One update followed by the rest of its frame, clock by clock."""
        for clock in range(self.frame):
            await self.cycle(upd=int(clock == 0), upset=upset if clock == upset_at else None)

    async def run(self, count, **changes):
        self.inputs = replace(self.inputs, **changes)
        for _ in range(count):
            await self.update()

    async def until(self, done, limit):
        """Updates until done() holds, returning how many were taken."""
        for taken in range(1, limit + 1):
            await self.update()
            if done():
                return taken
        raise AssertionError(f"not done after {limit} updates")


def ceil_div(a, b):
    return -(-a // b)


@cocotb.test()
async def test_reset(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.cycle()
    assert read(dut.ref_value_o) == 0
    assert read(dut.ref_dac_o) == 0
    assert read(dut.ref_at_zero_o) == 1
    bench.check_copies_agree()

    # reset in the middle of a soft start with a load line
    bench.frame = SHORT_FRAME
    await bench.run(40, ramp=RAMP_START, vid=VID_075, ss_slew=SLEW_40MV_US, loadline=256, itot=-800)
    assert read(dut.ref_value_o) != 0
    assert read(dut.ref_dac_o) != 0
    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    dut.rst_n.value = 0
    await Timer(100, unit="ps")
    await ReadOnly()
    assert read(dut.ref_value_o) == 0, "reset must clear R without a clock edge"
    assert read(dut.ref_dac_o) == 0, "reset must clear the DAC code without a clock edge"
    assert read(dut.ref_at_zero_o) == 1
    bench.check_no_upset_status(", reset asserted")

    # updates during reset are ignored
    for clock in range(6):
        await FallingEdge(dut.clk)
        bench.inputs.upd = int(clock % 2 == 0)
        bench.drive()
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert read(dut.ref_value_o) == 0
        assert read(dut.ref_dac_o) == 0
        bench.check_no_upset_status(", reset held")
    bench.model.reset()
    bench.check_copies_agree()

    # an update in the first clock after release
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.inputs.upd = 1
    bench.drive()
    await RisingEdge(dut.clk)
    bench.model.edge(bench.inputs)
    await ReadOnly()
    bench.check(", first clock after reset")
    assert read(dut.ref_value_o) == SLEW_40MV_US
    for _ in range(SHORT_FRAME - 1):
        await bench.cycle()
    await bench.run(10)


@cocotb.test()
async def test_soft_start(dut):
    bench = Bench(dut)
    await bench.start()
    bench.frame = SHORT_FRAME

    # upward, at a step that does not divide the target
    slew = 98765
    bench.inputs = replace(bench.inputs, ramp=RAMP_START, vid=VID_075, ss_slew=slew)
    expected = ceil_div(target_of(VID_075), slew)
    taken = await bench.until(lambda: read(dut.ref_at_target_o) == 1, expected + 5)
    assert taken == expected, f"soft start took {taken} updates, expected {expected}"
    assert read(dut.ref_value_o) == target_of(VID_075)
    assert read(dut.ref_dac_o) == VID_075
    await bench.run(5)
    assert read(dut.ref_value_o) == target_of(VID_075), "R must stay on the target"

    # downward: a soft start that begins above the target moves down by the same step
    await bench.run(1, ramp=RAMP_TRACK, vid=3001, dvid_slew=SLEW_MAX)
    await bench.until(lambda: read(dut.ref_at_target_o) == 1, 2000)
    start = read(dut.ref_value_o)
    bench.inputs = replace(bench.inputs, ramp=RAMP_START, vid=1000, ss_slew=slew)
    expected = ceil_div(start - target_of(1000), slew)
    taken = await bench.until(lambda: read(dut.ref_at_target_o) == 1, expected + 5)
    assert taken == expected, f"downward soft start took {taken} updates, expected {expected}"
    assert read(dut.ref_value_o) == target_of(1000)
    assert read(dut.ref_dac_o) == 1000

    # the 5 mV/us default over a short span, frame by frame
    bench.frame = FRAME
    await bench.run(40, vid=1010, ss_slew=SLEW_5MV_US)
    assert read(dut.ref_value_o) == target_of(1010)


@cocotb.test()
async def test_track(dut):
    bench = Bench(dut)
    await bench.start()
    bench.frame = SHORT_FRAME
    await bench.run(1, ramp=RAMP_START, vid=VID_075, ss_slew=SLEW_MAX)
    await bench.until(lambda: bench.model.at_target(VID_075), 1000)

    # up at 40 mV/us and down at an uneven step, each landing exactly
    for vid, slew in ((2400, SLEW_40MV_US), (800, 123457), (801, SLEW_1MV_US), (4095, SLEW_MAX), (0, SLEW_MAX)):
        start = read(dut.ref_value_o)
        bench.inputs = replace(bench.inputs, ramp=RAMP_TRACK, vid=vid, dvid_slew=slew)
        expected = max(1, ceil_div(abs(target_of(vid) - start), slew))
        taken = await bench.until(lambda: read(dut.ref_at_target_o) == 1, expected + 5)
        assert taken == expected, f"track to {vid} took {taken} updates, expected {expected}"
        assert read(dut.ref_value_o) == target_of(vid)
        assert read(dut.ref_dac_o) == vid

    # a target change in mid-ramp turns the ramp around
    await bench.run(20, vid=1500, dvid_slew=SLEW_40MV_US)
    middle = read(dut.ref_value_o)
    assert 0 < middle < target_of(1500)
    await bench.run(1, vid=10)
    assert read(dut.ref_value_o) == middle - SLEW_40MV_US
    await bench.until(lambda: read(dut.ref_at_target_o) == 1, 200)

    # a zero step holds the reference
    await bench.run(5, vid=900, dvid_slew=0)
    assert read(dut.ref_value_o) == target_of(10)


@cocotb.test()
async def test_soft_stop(dut):
    bench = Bench(dut)
    await bench.start()
    bench.frame = SHORT_FRAME
    await bench.run(1, ramp=RAMP_START, vid=VID_075, ss_slew=SLEW_MAX)
    await bench.until(lambda: bench.model.at_target(VID_075), 1000)

    slew = 77777
    bench.inputs = replace(bench.inputs, ramp=RAMP_STOP, sd_slew=slew)
    expected = ceil_div(target_of(VID_075), slew)
    taken = await bench.until(lambda: read(dut.ref_at_zero_o) == 1, expected + 5)
    assert taken == expected, f"soft stop took {taken} updates, expected {expected}"
    assert read(dut.ref_value_o) == 0
    assert read(dut.ref_dac_o) == 0
    await bench.run(5)
    assert read(dut.ref_value_o) == 0

    # the soft stop ignores VID
    await bench.run(1, ramp=RAMP_START, vid=300, ss_slew=SLEW_MAX)
    await bench.run(3)
    await bench.run(5, ramp=RAMP_STOP, sd_slew=SLEW_MAX, vid=4095)
    assert read(dut.ref_value_o) == 0


@cocotb.test()
async def test_load_line(dut):
    bench = Bench(dut)
    await bench.start()
    bench.frame = SHORT_FRAME
    await bench.run(1, ramp=RAMP_START, vid=VID_075, ss_slew=SLEW_MAX)
    await bench.until(lambda: bench.model.at_target(VID_075), 1000)
    bench.inputs.ramp = RAMP_TRACK

    # 150 A on 0.25 mOhm is 37.5 mV, 75 codes, below the target
    await bench.run(2, itot=1200, loadline=256)
    assert read(dut.ref_dac_o) == VID_075 - 75
    # -100 A on 0.25 mOhm raises the code by 50
    await bench.run(2, itot=-800, loadline=256)
    assert read(dut.ref_dac_o) == VID_075 + 50
    # the droop is floored: -1 x 1 is one code up, +1 x 1 none
    await bench.run(2, itot=-1, loadline=1)
    assert read(dut.ref_dac_o) == VID_075 + 1
    await bench.run(2, itot=1, loadline=1)
    assert read(dut.ref_dac_o) == VID_075
    await bench.run(2, itot=0, loadline=LOADLINE_MAX)
    assert read(dut.ref_dac_o) == VID_075

    # sweep of both signs and the load line range
    for itot in (ITOT_MIN, -2401, -800, -17, -1, 1, 17, 800, 2401, ITOT_MAX):
        for loadline in (0, 1, 37, 128, 255, 256, 257, LOADLINE_MAX):
            await bench.run(1, itot=itot, loadline=loadline)
            expected = max(0, min(DAC_MAX, VID_075 - droop_of(itot, loadline)))
            assert read(dut.ref_dac_o) == expected

    # the droop is taken at edge 1 and the code moves at edge 2 only
    bench.frame = FRAME
    await bench.run(2, itot=400, loadline=256)
    assert read(dut.ref_dac_o) == VID_075 - 25
    bench.inputs.itot = -400
    await bench.cycle(upd=1)
    assert read(dut.ref_dac_o) == VID_075 - 25, "code moved at edge 0"
    await bench.cycle()
    assert read(dut.ref_dac_o) == VID_075 - 25, "code moved at edge 1"
    bench.inputs.itot = 4000
    await bench.cycle()
    assert read(dut.ref_dac_o) == VID_075 + 25, "code did not load at edge 2 from the current held at edge 1"
    for _ in range(FRAME - 3):
        await bench.cycle()
    assert read(dut.ref_dac_o) == VID_075 + 25


@cocotb.test()
async def test_dac_clamp(dut):
    bench = Bench(dut)
    await bench.start()
    bench.frame = SHORT_FRAME
    await bench.run(1, ramp=RAMP_START, vid=4095, ss_slew=SLEW_MAX)
    await bench.until(lambda: bench.model.at_target(4095), 2000)
    bench.inputs.ramp = RAMP_TRACK

    # top rail: a negative current pushes past 4095
    await bench.run(2, itot=-1, loadline=1)
    assert read(dut.ref_dac_o) == DAC_MAX
    await bench.run(2, itot=ITOT_MIN, loadline=LOADLINE_MAX)
    assert read(dut.ref_dac_o) == DAC_MAX
    await bench.run(2, itot=32, loadline=256)
    assert read(dut.ref_dac_o) == DAC_MAX - 2

    # code exactly 4095 below the top
    await bench.run(1, vid=4000, dvid_slew=SLEW_MAX)
    await bench.until(lambda: bench.model.at_target(4000), 100)
    await bench.run(2, itot=-95 * 16, loadline=256)
    assert read(dut.ref_dac_o) == DAC_MAX
    await bench.run(2, itot=-96 * 16, loadline=256)
    assert read(dut.ref_dac_o) == DAC_MAX

    # bottom rail: a positive current pulls a low target below 0
    await bench.run(1, vid=40, itot=0, dvid_slew=SLEW_MAX)
    await bench.until(lambda: bench.model.at_target(40), 1100)
    await bench.run(2, itot=40 * 16, loadline=256)
    assert read(dut.ref_dac_o) == 0
    await bench.run(2, itot=39 * 16, loadline=256)
    assert read(dut.ref_dac_o) == 1
    await bench.run(2, itot=41 * 16, loadline=256)
    assert read(dut.ref_dac_o) == 0
    await bench.run(2, itot=ITOT_MAX, loadline=LOADLINE_MAX)
    assert read(dut.ref_dac_o) == 0


@cocotb.test()
async def test_zero_mode(dut):
    bench = Bench(dut)
    await bench.start()
    bench.frame = SHORT_FRAME
    await bench.run(1, ramp=RAMP_START, vid=VID_075, ss_slew=SLEW_MAX)
    await bench.until(lambda: bench.model.at_target(VID_075), 1000)

    # regulating with a negative current: the droop raises the code
    bench.frame = FRAME
    await bench.run(2, ramp=RAMP_TRACK, itot=ITOT_MIN, loadline=LOADLINE_MAX)
    assert read(dut.ref_dac_o) == VID_075 + 511

    # OFF, HICCUP and FAULT: R falls to 0 at edge 0 and the code to 0 at edge 2
    bench.inputs.ramp = RAMP_ZERO
    await bench.cycle(upd=1)
    assert read(dut.ref_value_o) == 0
    assert read(dut.ref_dac_o) == VID_075 + 511
    await bench.cycle()
    assert read(dut.ref_dac_o) == VID_075 + 511
    await bench.cycle()
    assert read(dut.ref_dac_o) == 0, "DAC code must be 0 in ZERO mode whatever the droop"
    for _ in range(FRAME - 3):
        await bench.cycle()

    # it stays 0 whatever the current and load line
    for itot in (ITOT_MIN, -1, 0, ITOT_MAX):
        await bench.run(2, itot=itot, loadline=LOADLINE_MAX)
        assert read(dut.ref_dac_o) == 0
        assert read(dut.ref_value_o) == 0

    # a soft start leaves ZERO mode: the droop applies from its first update
    await bench.run(1, ramp=RAMP_START, ss_slew=SLEW_5MV_US, itot=-800, loadline=256)
    assert read(dut.ref_dac_o) == 50
    await bench.run(1, ramp=RAMP_ZERO)
    assert read(dut.ref_dac_o) == 0

    # a soft stop that has reached zero still applies the droop; only ZERO mode forces 0
    await bench.run(2, ramp=RAMP_STOP, sd_slew=SLEW_MAX)
    assert read(dut.ref_dac_o) == 50

    # ZERO mode sampled at edge 0 decides edge 2, whatever the mode after edge 0
    bench.inputs.ramp = RAMP_ZERO
    await bench.cycle(upd=1)
    bench.inputs.ramp = RAMP_START
    await bench.cycle()
    await bench.cycle()
    assert read(dut.ref_dac_o) == 0
    for _ in range(FRAME - 3):
        await bench.cycle()
    bench.inputs.ramp = RAMP_STOP
    await bench.cycle(upd=1)
    bench.inputs.ramp = RAMP_ZERO
    await bench.cycle()
    await bench.cycle()
    assert read(dut.ref_dac_o) == 50
    for _ in range(FRAME - 3):
        await bench.cycle()


async def regulate(bench, itot, loadline):
    bench.frame = SHORT_FRAME
    await bench.run(1, ramp=RAMP_START, vid=VID_075, ss_slew=SLEW_MAX)
    await bench.until(lambda: bench.model.at_target(VID_075), 1000)
    bench.frame = FRAME
    await bench.run(3, ramp=RAMP_TRACK, itot=itot, loadline=loadline)


async def sweep_upsets(bench, register, trials):
    """Single-copy upsets on every bit of every copy, at random clocks of the frame."""
    width = len(copy_handle(bench.dut, register, 0))
    for trial in range(trials):
        for copy in range(3):
            for bit in range(width):
                await bench.update(upset_at=random.randrange(FRAME), upset=(register, copy, bit))


@cocotb.test()
async def test_upset_reference(dut):
    bench = Bench(dut)
    await bench.start()
    await regulate(bench, itot=800, loadline=205)
    dac = read(dut.ref_dac_o)
    assert dac == VID_075 - droop_of(800, 205)

    # the bit of R worth 512 codes in one copy, at each clock of the frame
    for clock in range(FRAME):
        await bench.update(upset_at=clock, upset=("u_reference", 0, REF_BIT_512))
        assert read(dut.ref_dac_o) == dac, f"DAC code moved after an upset of R at clock {clock}"
        assert read(dut.ref_value_o) == target_of(VID_075)
    await bench.run(3)
    assert read(dut.ref_dac_o) == dac

    await sweep_upsets(bench, "u_reference", 1)
    assert read(dut.ref_dac_o) == dac

    # also while the reference ramps
    bench.inputs = replace(bench.inputs, vid=2500, dvid_slew=SLEW_40MV_US)
    await sweep_upsets(bench, "u_reference", 1)
    dut._log.info(f"{bench.upsets} upsets of R outvoted")


@cocotb.test()
async def test_upset_droop(dut):
    bench = Bench(dut)
    await bench.start()
    await regulate(bench, itot=-1500, loadline=300)
    dac = read(dut.ref_dac_o)
    assert dac == VID_075 - droop_of(-1500, 300)
    for clock in range(FRAME):
        await bench.update(upset_at=clock, upset=("u_droop", 1, 10))
        assert read(dut.ref_dac_o) == dac, f"DAC code moved after an upset of the droop at clock {clock}"
    await sweep_upsets(bench, "u_droop", 2)
    assert read(dut.ref_dac_o) == dac
    dut._log.info(f"{bench.upsets} upsets of the droop outvoted")


@cocotb.test()
async def test_upset_dac(dut):
    bench = Bench(dut)
    await bench.start()
    await regulate(bench, itot=300, loadline=100)
    dac = read(dut.ref_dac_o)
    for clock in range(FRAME):
        await bench.update(upset_at=clock, upset=("u_dac", 2, 9))
        assert read(dut.ref_dac_o) == dac, f"DAC code moved after an upset of its register at clock {clock}"
    await sweep_upsets(bench, "u_dac", 2)
    assert read(dut.ref_dac_o) == dac

    # in ZERO mode too
    await bench.run(2, ramp=RAMP_ZERO, itot=ITOT_MIN, loadline=LOADLINE_MAX)
    await sweep_upsets(bench, "u_dac", 1)
    assert read(dut.ref_dac_o) == 0
    dut._log.info(f"{bench.upsets} upsets of the DAC code outvoted")


@cocotb.test()
async def test_upset_stage(dut):
    bench = Bench(dut)
    await bench.start()
    await regulate(bench, itot=-2000, loadline=256)
    await sweep_upsets(bench, "u_stage", 4)
    await bench.run(2, ramp=RAMP_ZERO)
    await sweep_upsets(bench, "u_stage", 4)
    dut._log.info(f"{bench.upsets} upsets of the update strobes outvoted")


def random_slew():
    return random.choice((0, 1, SLEW_1MV_US, SLEW_5MV_US, SLEW_40MV_US, SLEW_MAX, random.randrange(1 << SLEW_W)))


def random_stimulus(clocks, widths):
    """Episodes of one ramp mode with its own settings and update spacing.

    Yields the inputs of each clock, whether it takes an update, and an upset
    to deposit or None. Settings also change at random clocks inside a frame
    and the current changes often, so every edge sees fresh values."""
    modes = (RAMP_ZERO, RAMP_START, RAMP_START, RAMP_TRACK, RAMP_TRACK, RAMP_TRACK, RAMP_TRACK, RAMP_STOP)
    vids = (0, 1, VID_075, 2400, 4094, 4095, 4095, random.randrange(1 << DAC_W))
    inputs = Inputs()
    clock = 0
    while clock < clocks:
        inputs.ramp = random.choice(modes)
        inputs.vid = random.choice(vids)
        inputs.ss_slew = random.choice((SLEW_MAX, SLEW_MAX, SLEW_40MV_US, random_slew()))
        inputs.dvid_slew = random.choice((SLEW_MAX, SLEW_MAX, SLEW_40MV_US, random_slew()))
        inputs.sd_slew = random.choice((SLEW_MAX, SLEW_MAX, SLEW_40MV_US, random_slew()))
        inputs.loadline = random.choice((0, 1, 256, LOADLINE_MAX, random.randrange(1 << LOADLINE_W)))
        spacing = random.choice((FRAME, 3, 3, 4, None))
        countdown = 0
        updates = random.randint(10, 1100)

        # now and then a climb to the top of the DAC range, which short episodes seldom reach
        if random.random() < 0.2:
            inputs.ramp = RAMP_TRACK
            inputs.vid = random.choice((4094, 4095))
            inputs.dvid_slew = SLEW_MAX
            spacing = 3
            updates = 1200
        while updates > 0 and clock < clocks:
            if random.random() < 0.0003:
                inputs.vid = random.choice(vids)
            if random.random() < 0.001:
                inputs.loadline = random.randrange(1 << LOADLINE_W)
            if random.random() < 0.0003:
                inputs.ramp = random.choice(modes)
            if random.random() < 0.05:
                inputs.itot = random.choice((ITOT_MIN, ITOT_MAX, -1, 0, 1, random.randint(ITOT_MIN, ITOT_MAX)))

            # irregular spacing includes updates in back-to-back clocks
            upd = int(countdown == 0)
            updates -= upd
            if upd:
                countdown = (spacing if spacing is not None else random.randint(1, 2 * FRAME)) - 1
            else:
                countdown -= 1

            upset = None
            if random.random() < 0.01:
                register = random.choice(TMR_REGISTERS)
                upset = (register, random.randrange(3), random.randrange(widths[register]))
            yield inputs, upd, upset
            clock += 1


@cocotb.test()
async def test_random(dut):
    bench = Bench(dut)
    await bench.start()
    seen = {"target": 0, "zero": 0, "dac_min": 0, "dac_max": 0, "zero_mode_dac": 0}
    widths = {register: len(copy_handle(dut, register, 0)) for register in TMR_REGISTERS}
    assert widths["u_reference"] == REF_W and widths["u_dac"] == DAC_W
    for inputs, upd, upset in random_stimulus(120000, widths):
        bench.inputs = inputs
        await bench.cycle(upd=upd, upset=upset)
        seen["target"] += bench.model.at_target(inputs.vid)
        seen["zero"] += bench.model.at_zero()
        seen["dac_min"] += bench.model.dac == 0
        seen["dac_max"] += bench.model.dac == DAC_MAX
        seen["zero_mode_dac"] += inputs.ramp == RAMP_ZERO and bench.model.droop < 0
    dut._log.info(f"{bench.clocks} clocks, {bench.updates} updates, {bench.upsets} upsets compared, reached {seen}")
    for name, count in seen.items():
        assert count > 0, f"the random run never reached {name}"
