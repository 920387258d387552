import copy
import dataclasses
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from scipy.signal import lfilter

from evr_model import (FF_ONE, RUN_REGULATE, NextBank, PidSettings, PidUnit, PidWriters, Reference, clamp,
                       output_duty, signed)
from windup_guard import GuardFlags

CLOCK_NS = 3
FRAME = 16
COEF_W = 18
COEF_MIN = -(1 << (COEF_W - 1))
COEF_MAX = (1 << (COEF_W - 1)) - 1
ERR_MIN = -256
ERR_MAX = 255

# edges after edge 0 at which each output moves
GUARD_EDGE = 1
INTEG_EDGE = 3
SATERR_EDGE = 5
DUTY_EDGE = 6

# clocks after edge 0 in which cfg_next_* must be valid (before edges 5 to 7)
NEXT_WINDOW = range(4, 7)

# the float check allows this much between the duty and the float64 filter
FLOAT_TOLERANCE = 2.0

CFG_PORTS = {
    "kp": ("cfg_kp_i", 18),
    "ki": ("cfg_ki_i", 18),
    "kd": ("cfg_kd_i", 18),
    "alpha": ("cfg_alpha_i", 18),
    "kaw": ("cfg_kaw_i", 18),
    "imax": ("cfg_imax_i", 18),
    "imin": ("cfg_imin_i", 18),
    "umax": ("cfg_umax_i", 16),
    "umin": ("cfg_umin_i", 16),
    "integ_start": ("cfg_integ_start_i", 18),
    "vin_nom": ("cfg_vin_nom_i", 10),
    "ff_en": ("cfg_ff_en_i", 1),
    "dmin": ("cfg_dmin_i", 16),
    "dmax": ("cfg_dmax_i", 16),
}


def read(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._path} is {value}"
    return int(value)


def field(value, width):
    return value & ((1 << width) - 1)


NEXT_PORTS = {
    "kp": ("cfg_next_kp_i", 18),
    "imax": ("cfg_next_imax_i", 18),
    "imin": ("cfg_next_imin_i", 18),
}


class Record:
    """One update as driven, with the model's result and the duty seen."""

    def __init__(self, err, run, vin, cfg, expected):
        self.err = err
        self.run = run
        self.vin = vin
        self.cfg = cfg
        self.expected = expected
        self.duty_seen = None


class Bench:
    """Drives evr_pid on the falling edge and compares duty, strobe and
    integrator with the model in every clock."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        # rollback state values come from a stream of their own, so the
        # sequences drawn from rng stay as they were
        self.state_rng = random.Random(seed + 7000)
        self.guard_rng = random.Random(seed + 9000)
        self.model = PidUnit()
        self.edges = 0
        self.events = {}
        self.expect_duty = 0
        self.expect_vld = 0
        self.expect_integ = 0
        self.expect_dstate = 0
        self.expect_saterr = 0
        self.expect_guard = 0
        self.records = []
        self.pending_duty = {}
        self.cfg = PidSettings()
        # the state check must stay quiet while the model is followed
        self.checking = True
        self.quiet_clocks = 0
        self.state_pulses = []
        self.expected_pulses = set()

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.upd_i.value = 0
        dut.upd_s0_i.value = 0
        dut.err_s0_i.value = 0
        dut.run_i.value = 0
        dut.vin_i.value = 0
        dut.rpr_rollback_i.value = 0
        dut.rpr_rollback_integ_i.value = 0
        dut.rpr_rollback_dstate_i.value = 0
        dut.rpr_rollback_err_i.value = 0
        dut.rpr_rollback_guard_i.value = 0
        self.drive_level_reference()
        self.drive_writers(PidWriters())
        self.drive_next(NextBank())
        self.drive_cfg(self.cfg)
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.check_reset_outputs()
        dut.rst_n.value = 1

    def drive_cfg(self, cfg):
        for name, (port, width) in CFG_PORTS.items():
            getattr(self.dut, port).value = field(getattr(cfg, name), width)

    def drive_writers(self, writers):
        dut = self.dut
        dut.tre_active_i.value = int(writers.hold)
        dut.tre_handback_i.value = int(writers.handback is not None)
        preset = self.rng.getrandbits(36) if writers.handback is None else writers.handback
        dut.tre_preset_i.value = field(preset, 36)
        dut.regs_recompute_i.value = int(writers.recompute)

    def drive_level_reference(self):
        """The windup guard inputs with the reference on the applied VID, so
        neither ramp flag is set whatever the run state. Returns the flags
        that the model's guard takes from them."""
        vid = self.guard_rng.getrandbits(12)
        regulate = self.guard_rng.getrandbits(1)
        slew = self.guard_rng.choice((0, self.guard_rng.getrandbits(18)))
        return self.drive_reference(regulate, vid << 16, vid, slew)

    def drive_reference(self, regulate, ref_value, vid, slew):
        """The windup guard inputs as given, and the flags that the model's
        guard takes from them."""
        dut = self.dut
        dut.regulate_i.value = int(regulate)
        dut.ref_value_i.value = field(ref_value, 28)
        dut.cfg_vid_i.value = field(vid, 12)
        dut.cfg_dvid_slew_i.value = field(slew, 18)
        return GuardFlags.sampled(regulate, ref_value, vid, slew, False)

    def drive_next(self, bank):
        for name, (port, width) in NEXT_PORTS.items():
            getattr(self.dut, port).value = field(getattr(bank, name), width)

    def writer_noise(self):
        """Writer and next-bank inputs are read only in set clocks, so they
        carry random values in every other clock."""
        dut = self.dut
        dut.tre_active_i.value = self.rng.getrandbits(1)
        dut.tre_handback_i.value = self.rng.getrandbits(1)
        dut.tre_preset_i.value = self.rng.getrandbits(36)
        dut.regs_recompute_i.value = self.rng.getrandbits(1)
        dut.regulate_i.value = self.guard_rng.getrandbits(1)
        dut.ref_value_i.value = self.guard_rng.getrandbits(28)
        dut.cfg_vid_i.value = self.guard_rng.getrandbits(12)
        dut.cfg_dvid_slew_i.value = self.guard_rng.getrandbits(18)
        dut.rpr_rollback_i.value = 0
        dut.rpr_rollback_guard_i.value = self.guard_rng.getrandbits(12)
        dut.rpr_rollback_integ_i.value = self.rng.getrandbits(36)
        dut.rpr_rollback_dstate_i.value = self.state_rng.getrandbits(34)
        dut.rpr_rollback_err_i.value = self.state_rng.getrandbits(9)
        self.drive_next(NextBank(*(self.rng.getrandbits(18) for _ in range(3))))

    def rollback_pulse(self, value, dstate=None, err=None, guard=None):
        """A rollback request in this clock, taken at the next edge 0. The
        derivative state and error are drawn unless given: near the present
        state, at the limits or anywhere, and the guard word is any word."""
        rng = self.state_rng
        if dstate is None:
            dstate = rng.choice((self.model.pid.dstate + rng.randint(-(1 << 22), 1 << 22), -(1 << 33), (1 << 33) - 1,
                                 rng.randint(-(1 << 33), (1 << 33) - 1)))
        if err is None:
            err = rng.randint(-256, 255)
        if guard is None:
            guard = self.guard_rng.getrandbits(12)
        self.dut.rpr_rollback_i.value = 1
        self.dut.rpr_rollback_integ_i.value = field(value, 36)
        self.dut.rpr_rollback_dstate_i.value = field(dstate, 34)
        self.dut.rpr_rollback_err_i.value = field(err, 9)
        self.dut.rpr_rollback_guard_i.value = field(guard, 12)
        self.model.request_rollback(value, dstate, err, guard)

    def check_reset_outputs(self):
        assert read(self.dut.pid_duty_s6_o) == 0, "duty not zero in reset"
        assert read(self.dut.pid_vld_s6_o) == 0, "strobe high in reset"
        assert read(self.dut.pid_integ_o) == 0, "integrator not zero in reset"
        assert read(self.dut.pid_dstate_o) == 0, "derivative state not zero in reset"
        assert read(self.dut.pid_saterr_o) == 0, "saturation error not zero in reset"
        assert read(self.dut.pid_guard_o) == 0, "guard state word not zero in reset"
        assert read(self.dut.pid_state_err_o) == 0, "state error in reset"

    def check_outputs(self):
        dut = self.dut
        when = f"after edge {self.edges}"
        state_err = read(dut.pid_state_err_o)
        if state_err:
            self.state_pulses.append((self.edges, read(dut.pid_vld_s6_o)))
        if not self.checking:
            return
        wanted = int(self.edges in self.expected_pulses)
        assert state_err == wanted, f"state error {state_err}, wanted {wanted} {when}"
        self.quiet_clocks += 1
        assert read(dut.pid_vld_s6_o) == self.expect_vld, f"pid_vld_s6_o {when}"
        duty = read(dut.pid_duty_s6_o)
        assert duty == self.expect_duty, f"duty {duty} != {self.expect_duty} {when}"
        integ = signed(read(dut.pid_integ_o), 36)
        assert integ == self.expect_integ, f"integrator {integ} != {self.expect_integ} {when}; {self.recent()}"
        dstate = signed(read(dut.pid_dstate_o), 34)
        assert dstate == self.expect_dstate, f"derivative state {dstate} != {self.expect_dstate} {when}"
        saterr = signed(read(dut.pid_saterr_o), 18)
        assert saterr == self.expect_saterr, f"saturation error {saterr} != {self.expect_saterr} {when}"
        guard = read(dut.pid_guard_o)
        assert guard == self.expect_guard, f"guard state word {guard:#05x} != {self.expect_guard:#05x} {when}"
        record = self.pending_duty.pop(self.edges, None)
        if record is not None:
            record.duty_seen = duty

    def recent(self, count=3):
        """The last updates as the model took them, for a failure message."""
        lines = []
        for record in self.records[-count:]:
            got = record.expected
            writers = record.writers
            lines.append(f"e {record.err} run {record.run} writer {got.writer}{' held' if writers.hold else ''}"
                         f"{' marked' if got.marked else ''} regulate {int(writers.regulate)} word {got.guard:#05x}"
                         f" carry {got.carry}")
        return "; ".join(lines)

    def schedule(self, edge, action):
        self.events.setdefault(edge, []).append(action)

    async def clock(self, run_noise=True):
        """Wait for the next falling edge, apply what the last rising edge
        loaded, check the outputs and leave the free inputs random."""
        await FallingEdge(self.dut.clk)
        self.edges += 1
        for action in self.events.pop(self.edges, []):
            action()
        self.check_outputs()
        self.dut.vin_i.value = self.rng.getrandbits(10)
        self.dut.upd_i.value = 0
        self.dut.upd_s0_i.value = 0
        if run_noise:
            self.dut.err_s0_i.value = self.rng.getrandbits(9)
            self.dut.run_i.value = self.rng.getrandbits(1)
        self.writer_noise()

    async def update(
        self, err, run, cfg, gap=FRAME, vin=None, writers=None, next_bank=None, rollback=None, pulses=(),
        reference=None,
    ):
        """One update: upd_i in this clock, then gap - 1 more clocks.

        writers are the writer inputs held with upd_i, rollback a rollback
        pulse in that same clock, next_bank the cfg_next values presented in
        the frame and pulses a list of (clock after edge 0, value) rollback
        pulses for the next update. reference is (regulate, ref_value, VID)
        for the windup guard, or None for a reference held on VID."""
        assert gap >= FRAME
        dut = self.dut
        vin = self.rng.getrandbits(10) if vin is None else vin
        writers = writers or PidWriters()
        next_bank = next_bank or NextBank(*(self.rng.getrandbits(18) for _ in range(3)))
        dut.upd_i.value = 1
        dut.run_i.value = run
        dut.vin_i.value = vin
        if reference is None:
            flags = self.drive_level_reference()
        else:
            flags = self.drive_reference(*reference)
        writers = dataclasses.replace(writers, regulate=flags.regulate, ramp_up=flags.ramp_up,
                                      ramp_down=flags.ramp_down)
        self.drive_writers(writers)
        if isinstance(rollback, tuple):
            self.rollback_pulse(*rollback)
        elif rollback is not None:
            self.rollback_pulse(rollback)
        edge0 = self.edges + 1
        pending = self.model.rollback
        expected = self.model.update(err, run, vin, cfg, writers, next_bank)
        record = Record(err, run, vin, cfg, expected)
        record.writers = writers
        self.records.append(record)
        self.pending_duty[edge0 + DUTY_EDGE] = record
        pulse_at = dict(pulses)
        assert all(0 <= k <= gap - 2 for k in pulse_at), "a pulse outside the frame"

        def load_restored():
            self.expect_dstate = expected.restored
            self.expect_guard = pending[3]

        def load_guard():
            self.expect_guard = expected.guard

        def load_integ():
            self.expect_integ = expected.integ
            self.expect_dstate = expected.dstate

        def load_saterr():
            self.expect_saterr = expected.saterr

        def load_duty():
            self.expect_duty = expected.duty
            self.expect_vld = 1

        def drop_vld():
            self.expect_vld = 0

        if expected.restored is not None:
            self.schedule(edge0, load_restored)
        self.schedule(edge0 + GUARD_EDGE, load_guard)
        self.schedule(edge0 + INTEG_EDGE, load_integ)
        self.schedule(edge0 + SATERR_EDGE, load_saterr)
        self.schedule(edge0 + DUTY_EDGE, load_duty)
        self.schedule(edge0 + DUTY_EDGE + 1, drop_vld)

        await self.clock()
        # edge 0 has passed: the error and the applied settings are held
        dut.upd_s0_i.value = 1
        dut.err_s0_i.value = field(err, 9)
        self.drive_cfg(cfg)
        self.cfg = cfg
        if 0 in pulse_at:
            self.rollback_pulse(pulse_at[0])
        await self.clock(run_noise=False)
        for index in range(1, gap - 1):
            if index in NEXT_WINDOW:
                self.drive_next(next_bank)
            if index in pulse_at:
                self.rollback_pulse(pulse_at[index])
            await self.clock()
        return record

    async def reset(self, clocks):
        """Assert rst_n between clock edges, hold it, release it at a
        falling edge. The model and every expectation restart."""
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(100, unit="ps")
        self.check_reset_outputs()
        self.model.reset()
        self.events.clear()
        self.pending_duty.clear()
        self.expect_duty = 0
        self.expect_vld = 0
        self.expect_integ = 0
        self.expect_dstate = 0
        self.expect_saterr = 0
        self.expect_guard = 0
        for _ in range(clocks):
            await self.clock()
        self.dut.rst_n.value = 1


def random_cfg(rng, kind="any"):
    """Random applied settings. kind 'any' draws every field over its whole
    range, 'tame' draws a loop that mostly stays out of its clamps."""
    if kind == "any":
        return PidSettings(
            kp=rng.randint(COEF_MIN, COEF_MAX),
            ki=rng.randint(COEF_MIN, COEF_MAX),
            kd=rng.randint(COEF_MIN, COEF_MAX),
            alpha=rng.randint(COEF_MIN, COEF_MAX),
            kaw=rng.randint(COEF_MIN, COEF_MAX),
            imax=rng.randint(COEF_MIN, COEF_MAX),
            imin=rng.randint(COEF_MIN, COEF_MAX),
            umax=rng.getrandbits(16),
            umin=rng.getrandbits(16),
            integ_start=rng.randint(COEF_MIN, COEF_MAX),
            vin_nom=rng.getrandbits(10),
            ff_en=rng.getrandbits(1),
            dmin=rng.getrandbits(16),
            dmax=rng.getrandbits(16),
        )
    imin = rng.randint(-20000, 20000)
    umin = rng.randint(0, 20000)
    dmin = rng.randint(0, 20000)
    return PidSettings(
        kp=rng.randint(0, 1024),
        ki=rng.randint(0, 8192),
        kd=rng.randint(0, 2560),
        alpha=rng.randint(-(1 << 16), 124518),
        kaw=rng.randint(0, 16384),
        imax=rng.randint(imin, 60000),
        imin=imin,
        umax=rng.randint(umin, 65535),
        umin=umin,
        integ_start=rng.randint(imin, 40000),
        vin_nom=rng.randint(400, 800),
        ff_en=rng.getrandbits(1),
        dmin=dmin,
        dmax=rng.randint(dmin, 65535),
    )


def err_walk(rng, err, step, limit):
    err += rng.randint(-step, step)
    if abs(err) > limit:
        err -= (limit // 4) * (1 if err > 0 else -1)
    return max(ERR_MIN, min(ERR_MAX, err))


def check_duties(bench):
    missing = [n for n, record in enumerate(bench.records) if record.duty_seen is None]
    assert not missing, f"no duty strobe for updates {missing[:10]}"


@cocotb.test()
async def test_reset_state(dut):
    """Outputs are zero in and after reset and stay zero without updates,
    whatever the other inputs do."""
    bench = Bench(dut, 1)
    await bench.start()
    for _ in range(3 * FRAME):
        await bench.clock()


@cocotb.test()
async def test_random_bit_exact(dut):
    """Random settings over their whole range, random errors, run toggling,
    feed-forward on and off, crossed limits, random update spacing."""
    bench = Bench(dut, 2)
    rng = bench.rng
    await bench.start()
    cfg = random_cfg(rng, "tame")
    err = 0
    for n in range(1500):
        if rng.random() < 0.05:
            cfg = random_cfg(rng, rng.choice(("any", "tame", "tame")))
            if rng.random() < 0.2:
                cfg.imin, cfg.imax = max(cfg.imin, cfg.imax), min(cfg.imin, cfg.imax)
            if rng.random() < 0.2:
                cfg.umin, cfg.umax = max(cfg.umin, cfg.umax), min(cfg.umin, cfg.umax)
            if rng.random() < 0.2:
                cfg.dmin, cfg.dmax = max(cfg.dmin, cfg.dmax), min(cfg.dmin, cfg.dmax)
        if rng.random() < 0.1:
            err = rng.randint(ERR_MIN, ERR_MAX)
        else:
            err = err_walk(rng, err, 20, 120)
        run = 0 if rng.random() < 0.04 else 1
        vin = rng.choice((rng.getrandbits(10), rng.randint(0, 80), rng.randint(500, 700)))
        await bench.update(err, run, cfg, gap=rng.choice((FRAME, FRAME, FRAME + rng.randint(1, 8))), vin=vin)
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)
    seen = set().union(*(record.expected.clamps for record in bench.records))
    dut._log.info("clamps seen: %s", sorted(seen))
    assert {"integ", "dstate", "start", "u", "duty"} <= seen, f"clamps not reached: {seen}"


@cocotb.test()
async def test_saturation_rails(dut):
    """Error code held at each rail: first without anti-windup, so the
    integrator sits on its clamp, then with it, then with crossed limits."""
    bench = Bench(dut, 3)
    rng = bench.rng
    windup = PidSettings(
        kp=320,
        ki=16000,
        kd=1280,
        alpha=65536,
        kaw=0,
        imax=30000,
        imin=-5000,
        umax=25000,
        umin=2000,
        integ_start=3000,
        vin_nom=600,
        ff_en=1,
        dmin=1000,
        dmax=50000,
    )
    antiwindup = dataclasses.replace(windup, kaw=8192)
    await bench.start()
    for cfg in (windup, antiwindup):
        await bench.update(0, 0, cfg)
        for rail, count in ((ERR_MAX, 200), (0, 60), (ERR_MIN, 200), (10, 100)):
            for _ in range(count):
                err = rail if rail in (ERR_MIN, ERR_MAX) else err_walk(rng, rail, 3, 40)
                record = await bench.update(err, 1, cfg, vin=rng.randint(560, 640))
                if rail in (ERR_MIN, ERR_MAX):
                    held = record
            if cfg is windup and rail == ERR_MAX:
                assert held.expected.integ == cfg.imax << 16, "stimulus did not reach IMAX"
            if cfg is windup and rail == ERR_MIN:
                assert held.expected.integ == cfg.imin << 16, "stimulus did not reach IMIN"
            if cfg is antiwindup and rail in (ERR_MIN, ERR_MAX):
                assert held.expected.saterr != 0, "stimulus did not saturate the output"

    crossed = dataclasses.replace(windup, imin=20000, imax=10000, umin=30000, umax=20000, dmin=30000, dmax=25000)
    for err in (ERR_MAX, ERR_MIN, 0, 17):
        record = await bench.update(err, 1, crossed)
        assert record.expected.integ == crossed.imax << 16
        assert record.expected.ui == crossed.umax
        assert record.expected.duty == crossed.dmax
    record = await bench.update(5, 0, crossed)
    assert record.expected.integ == crossed.imax << 16
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)


DSTATE_W = 34
ALPHA_FRAC = 17
ACC_FRAC = 16


def edge_duty(p, integ, dstate, cfg, factor):
    """Duty of one update from its P, I and D, by the model's output stage."""
    return output_duty(p + integ + dstate, cfg.umin, cfg.umax, factor, cfg.dmin, cfg.dmax)


def derivative_edge_case(rng, high, to_fit):
    """Stimulus for three updates (start, step, edge) whose last derivative
    sum lies next to the limit of the state on the high or low side.

    The sum is alpha x D[n-1] >>> 17 plus kd x de << 10. Split at the alpha
    binary point, its high part is that of kd x de << 10 + alpha x (D[n-1] >>
    17), moved by -1, 0 or +1 through the sign and the carry of the low part.
    A case is kept when that move decides whether the sum saturates (to_fit
    True: it fits only after the move), and when the wrong decision would
    change the duty."""
    limit = 1 << (DSTATE_W - 1)
    high_limit = 1 << (DSTATE_W - 1 - ALPHA_FRAC)
    low_mask = (1 << ALPHA_FRAC) - 1
    factor = 0xFFFF
    while True:
        err_a = rng.randint(-100, 100)
        err_b = err_a + rng.choice((-1, 1)) * rng.randint(40, 150)
        kd1 = rng.randint(-(1 << 16), 1 << 16)
        d1 = (kd1 * (err_b - err_a)) << 10
        if not -limit <= d1 < limit or not d1 & low_mask:
            continue
        alpha = rng.randint(COEF_MIN, COEF_MAX)
        above = alpha * (d1 >> ALPHA_FRAC)
        low = (alpha * (d1 & low_mask)) >> ALPHA_FRAC
        err_c = rng.choice((-1, 1)) * rng.randint(40, 200)
        de = err_c - err_b
        if not ERR_MIN <= err_c <= ERR_MAX or abs(de) < 40 or abs(de) > 511:
            continue
        target = limit if high else -limit
        kd2 = (target - above) // (de << 10)
        for kd in (kd2 - 1, kd2, kd2 + 1):
            if not COEF_MIN <= kd <= COEF_MAX:
                continue
            part = above + ((kd * de) << 10)
            total = part + low
            carry = ((part & low_mask) + (low & low_mask)) >> ALPHA_FRAC
            moved = (part >> ALPHA_FRAC) + carry + (low >> ALPHA_FRAC)
            fits_before = -high_limit <= part >> ALPHA_FRAC < high_limit
            fits_after = -high_limit <= moved < high_limit
            if fits_before == fits_after or fits_after != to_fit:
                continue
            if (total >= 0) != high:
                continue
            saturated = limit - 1 if high else -limit
            wrapped = signed(total, DSTATE_W)
            dstate = total if fits_after else saturated
            wrong = saturated if fits_after else wrapped
            # P brings u near 2^29, where the duty keeps 14 fraction bits of
            # u: I cancels the bulk of D
            start = -(1 << 17) if high else (1 << 17) - 1
            integ = start << ACC_FRAC
            kp = (1 << 19) // err_c
            p = (kp * err_c) << 10
            cfg = PidSettings(
                kp=kp,
                kd=kd,
                alpha=alpha,
                imax=COEF_MAX,
                imin=COEF_MIN,
                umax=65535,
                umin=0,
                integ_start=start,
                vin_nom=1023,
                ff_en=1,
                dmin=0,
                dmax=65535,
            )
            if edge_duty(p, integ, dstate, cfg, factor) == edge_duty(p, integ, wrong, cfg, factor):
                continue
            return err_a, err_b, err_c, kd1, cfg, dstate


@cocotb.test()
async def test_derivative_saturation_edge(dut):
    """Derivative sums whose part above the alpha binary point sits at the
    state limit, where the carry and sign of the low part decide whether D
    saturates, on both sides and in both directions. Vin code 64 with
    VIN_NOM 1023 keeps the factor at 65535, so the duty shows D to 2^14."""
    bench = Bench(dut, 9)
    rng = bench.rng
    await bench.start()
    cases = 0
    for high in (True, False):
        for to_fit in (True, False):
            for _ in range(4):
                err_a, err_b, err_c, kd1, cfg, dstate = derivative_edge_case(rng, high, to_fit)
                start = dataclasses.replace(cfg, kp=0, kd=0, alpha=0)
                await bench.update(err_a, 0, start, vin=64)
                await bench.update(err_b, 1, dataclasses.replace(start, kd=kd1), vin=64)
                record = await bench.update(err_c, 1, cfg, vin=64)
                assert record.expected.factor == 0xFFFF, "factor not at its maximum"
                assert record.expected.dstate == dstate, "stimulus did not reach the intended D"
                cases += 1
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)
    dut._log.info("derivative edge cases: %d", cases)


def first_duties(cfg, errs, dstate):
    """Model duties of updates run from reset with the derivative state preset."""
    model = PidUnit()
    model.pid.dstate = dstate
    return [model.update(err, 1, 0, cfg).duty for err in errs]


def run_from_reset_case(rng):
    """Settings and errors whose first command lands exactly on a duty step.

    With feed-forward off the first duty is u >> 16, and P, I and D of the
    first update are multiples of 2^16 here. With alpha positive, a
    derivative state that reset left negative would take alpha x D >>> 17
    below zero and the first duty at least one step down."""
    err = rng.choice((-1, 1)) * rng.randint(20, 200)
    kd = rng.choice((-1, 1)) * rng.randint(1, 2560)
    total = rng.randint(1, min(2000, 60000 // abs(err)))
    ki_steps = rng.randint(0, min(2, total - 1))
    kp = 64 * (total - ki_steps) - kd
    if err < 0:
        kp, kd, ki_steps = -kp, -kd, -ki_steps
    cfg = PidSettings(
        kp=kp,
        ki=ki_steps << 14,
        kd=kd,
        alpha=rng.randint(1, COEF_MAX),
        kaw=rng.randint(0, 16384),
        imax=COEF_MAX,
        imin=COEF_MIN,
        umax=65535,
        umin=0,
        integ_start=rng.randint(-20000, 20000),
        vin_nom=600,
        ff_en=0,
        dmin=0,
        dmax=65535,
    )
    errs = [err]
    for _ in range(5):
        errs.append(err_walk(rng, errs[-1], 30, 200))
    return cfg, errs


@cocotb.test()
async def test_run_from_reset(dut):
    """Reset releases into updates that run from the first one, with Kd and
    alpha positive: the commands follow the model from zero state, which a
    derivative state left negative by reset would move."""
    bench = Bench(dut, 10)
    rng = bench.rng
    await bench.start()
    for case in range(8):
        cfg, errs = run_from_reset_case(rng)
        expected = first_duties(cfg, errs, 0)
        assert expected[0] == first_duties(cfg, errs, -1)[0] + 1, "first command does not show a D[-1] of -1"
        for err in errs:
            await bench.update(err, 1, cfg, vin=rng.getrandbits(10))
        records = bench.records[-len(errs) :]
        assert [r.expected.duty for r in records] == expected
        assert any(r.expected.dstate for r in records), "the derivative state stayed zero"
        for _ in range(FRAME):
            await bench.clock()
        await bench.reset(rng.randint(1, 3))
    check_duties(bench)
    dut._log.info("run from reset: %d cases", case + 1)


@cocotb.test()
async def test_feedforward_sweep(dut):
    """Every Vin code through the reciprocal table: kp = 0 and the run flag
    low make ui the start value, so the duty is start x f >> 14."""
    bench = Bench(dut, 4)
    await bench.start()
    cfg = PidSettings(imax=COEF_MAX, imin=0, umax=65535, umin=0, integ_start=16383, vin_nom=600, ff_en=1, dmax=65535)
    # the first update has no Vin sample behind it yet
    record = await bench.update(0, 0, cfg, vin=0)
    assert record.expected.factor == FF_ONE
    # at VIN_NOM 600 the factor saturates below a Vin code of about 150,
    # at 200 it never does
    for vin_nom in (600, 200):
        sweep = dataclasses.replace(cfg, vin_nom=vin_nom)
        for vin in list(range(1024)) + [1023, 0, 63, 64, 65, 79, 80]:
            await bench.update(0, 0, sweep, vin=vin)
    for vin_nom in (0, 1, 600, 1023):
        step = dataclasses.replace(cfg, vin_nom=vin_nom)
        for vin in (0, 64, 300, 600, 1023):
            await bench.update(0, 0, step, vin=vin)
    off = dataclasses.replace(cfg, ff_en=0)
    record = await bench.update(0, 0, off, vin=100)
    assert record.expected.factor == FF_ONE
    record = await bench.update(0, 0, cfg, vin=100)
    assert record.expected.factor != FF_ONE
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)


@cocotb.test()
async def test_reset_mid_update(dut):
    """Reset asserted at every point of the pipeline, and an update in the
    first clock after each release."""
    bench = Bench(dut, 5)
    rng = bench.rng
    await bench.start()
    cfg = random_cfg(rng, "tame")
    err = 0
    for point in range(1, FRAME + 2):
        for _ in range(4):
            err = err_walk(rng, err, 20, 120)
            await bench.update(err, 1, cfg)
        err = err_walk(rng, err, 20, 120)
        # stop the update after `point` clocks, in the middle of its pipeline
        dut.upd_i.value = 1
        dut.run_i.value = 1
        flags = bench.drive_level_reference()
        bench.drive_writers(PidWriters())
        edge0 = bench.edges + 1
        expected = bench.model.update(err, 1, 512, cfg, PidWriters(regulate=flags.regulate))
        dut.vin_i.value = 512
        await bench.clock()
        dut.upd_s0_i.value = 1
        dut.err_s0_i.value = field(err, 9)
        bench.schedule(edge0 + GUARD_EDGE, lambda e=expected: setattr(bench, "expect_guard", e.guard))
        if point >= INTEG_EDGE:
            bench.schedule(edge0 + INTEG_EDGE, lambda e=expected: setattr(bench, "expect_integ", e.integ))
            bench.schedule(edge0 + INTEG_EDGE, lambda e=expected: setattr(bench, "expect_dstate", e.dstate))
        if point >= SATERR_EDGE:
            bench.schedule(edge0 + SATERR_EDGE, lambda e=expected: setattr(bench, "expect_saterr", e.saterr))
        if point >= DUTY_EDGE:
            bench.schedule(edge0 + DUTY_EDGE, lambda e=expected: setattr(bench, "expect_duty", e.duty))
            bench.schedule(edge0 + DUTY_EDGE, lambda: setattr(bench, "expect_vld", 1))
            bench.schedule(edge0 + DUTY_EDGE + 1, lambda: setattr(bench, "expect_vld", 0))
        await bench.clock(run_noise=False)
        for _ in range(point - 1):
            await bench.clock()
        bench.pending_duty.clear()
        await bench.reset(rng.randint(1, 3))
        cfg = random_cfg(rng, "tame")
        err = err_walk(rng, 0, 20, 120)
        await bench.update(err, rng.getrandbits(1), cfg)
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)


def integral_gain(record, ki):
    """Gain of the integrator branch on one update: left out while held, and
    cut to one eighth on an update that the model's windup guard marks."""
    if record.writers.hold:
        return 0.0
    return ki / 8.0 if record.expected.marked else ki


def model_state(record):
    """I, D, e and s after an update as the model holds them, in duty LSB."""
    return (record.expected.integ / 2.0**16, record.expected.dstate / 2.0**16, record.err, record.expected.saterr)


def float_commands(window, state):
    """float64 u over the updates of a window, from the state after the
    update before it.

    The integrator branch is an lfilter over each run of updates with an
    equal gain, and the derivative branch one over each run of updates that
    are not held, with the state carried from run to run through zi. A
    hand-back starts a run of its own from the preset, and the anti-windup
    input of the state enters the first update if it accumulates."""
    integ, dstate, e_prev, saterr = state
    cfg = window[0].cfg
    kp = cfg.signed("kp") / 64.0
    ki = cfg.signed("ki") / 2.0**14
    kd = cfg.signed("kd") / 64.0
    kaw = cfg.signed("kaw") / 2.0**14
    alpha = cfg.signed("alpha") / 2.0**17
    errs = np.array([r.err for r in window], dtype=np.float64)
    integ_out = np.zeros(len(window))
    deriv_out = np.zeros(len(window))
    if window[0].expected.writer == "accumulate" and not window[0].writers.hold:
        integ += kaw * saterr

    n = 0
    while n < len(window):
        gain = integral_gain(window[n], ki)
        base = integ_out[n - 1] if n else integ
        if window[n].writers.handback is not None:
            base = signed(window[n].writers.handback, 36) / 2.0**16
        end = n + 1
        while (end < len(window) and window[end].writers.handback is None
               and integral_gain(window[end], ki) == gain):
            end += 1
        integ_out[n:end], _ = lfilter([gain], [1.0, -1.0], errs[n:end], zi=[base])
        n = end

    n = 0
    while n < len(window):
        held = window[n].writers.hold
        before_d, before_e = (deriv_out[n - 1], errs[n - 1]) if n else (dstate, e_prev)
        end = n + 1
        while end < len(window) and window[end].writers.hold == held:
            end += 1
        if held:
            deriv_out[n:end] = before_d
        else:
            zi = [alpha * before_d - kd * before_e]
            deriv_out[n:end], _ = lfilter([kd, -kd], [1.0, -alpha], errs[n:end], zi=zi)
        n = end
    return kp * errs + integ_out + deriv_out


def window_start(record):
    """An update after which an evaluation starts: the start value, or an
    update on which a clamp or saturation acted."""
    return not record.run or bool(record.expected.clamps - {"hold"}) or record.expected.saterr != 0


def float_windows(records):
    """Yield (index, float64 u, flag) for every update that is out of
    saturation since the start of its window, the flag set on the first
    update after a saturated one that takes its anti-windup input.

    A window starts from the state that the model holds after an update m
    that took the start value or on which a clamp or saturation acted (the
    integrator clamp, the start-value clamp, the saturation of D, the output
    clamp, a nonzero s or the duty clamp), and it runs over the updates after
    m for as long as none of them is clamped or saturated and the applied
    settings stay the same. Over such a window the path is the difference
    equation with P = Kp/64 e, the integrator branch Ki/2^14 / (1 - z^-1)
    with Kaw/2^14 s[m] added on update m + 1 if it accumulates, and the
    derivative branch Kd/64 (1 - z^-1) / (1 - alpha/2^17 z^-1). The integrator
    gain is Ki/2^17 on an update that the model's guard marks, and a held
    update takes no integral step and keeps the derivative state. The update
    that takes the start value is compared as well, with u = P + I."""
    for m, record in enumerate(records):
        if not window_start(record):
            continue
        state = model_state(record)
        if not record.run and not record.expected.clamps:
            yield m, record.cfg.signed("kp") / 64.0 * record.err + state[0], False
        end = m + 1
        while (end < len(records) and not window_start(records[end]) and records[end].cfg is records[m + 1].cfg
               and records[end].expected.writer in ("accumulate", "hand-back")):
            end += 1
        if end > m + 1:
            after_saturation = bool(record.run and state[3] and records[m + 1].expected.writer == "accumulate"
                                    and not records[m + 1].writers.hold)
            for offset, u in enumerate(float_commands(records[m + 1 : end], state)):
                yield m + 1 + offset, u, after_saturation and offset == 0


class GuardStimulus:
    """Errors and windup guard inputs of a regulating loop: DVID ramps at
    slews of 0, 1, 10 and 40 mV/us with a lag toward the ramp and an
    overshoot the other way after the landing, transient overrides of up to
    five held updates, each ending in a hand-back, and short bursts of large
    errors that drive the command into its clamps."""

    SLEWS = (0, 6291, 62915, 251658)

    def __init__(self, rng):
        self.rng = rng
        self.reference = Reference()
        self.vid = 1500
        self.reference.value = self.vid << 16
        self.slew = 6291
        self.err = 0
        self.tail = 0
        self.override = None
        self.burst = 0

    def next(self, run, integ):
        """(error, reference inputs, writers) of the next update, with integ
        the model's integrator before it."""
        rng = self.rng
        ref = self.reference
        stuck = self.slew == 0 and rng.random() < 0.05
        if run and (ref.at_target(self.vid) or stuck) and rng.random() < 0.05:
            self.vid = min(max(self.vid + rng.choice((-1, 1)) * rng.randint(10, 400), 200), 2400)
            self.slew = rng.choice(self.SLEWS)
        regulate = bool(run) and rng.random() > 0.03
        before = ref.value
        direction = (before < self.vid << 16) - (before > self.vid << 16)
        if regulate:
            ref.step(RUN_REGULATE, self.vid, self.slew, 0, 0)

        if self.override is None and run and rng.random() < 0.03:
            self.override = rng.randint(0, 5)
        writers = PidWriters()
        if self.override is not None and run:
            if self.override > 0:
                self.override -= 1
                err = rng.randint(-60, 60)
                writers = PidWriters(hold=True)
            else:
                self.override = None
                err = rng.choice((0, 0, rng.randint(-25, 25)))
                self.tail = err
                preset = integ + (rng.randint(-1500, 1500) << 16) + rng.getrandbits(16)
                writers = PidWriters(handback=preset)
        elif direction and regulate and self.slew:
            err = direction * rng.randint(0, 12) + rng.randint(-2, 2)
            self.tail = -direction * rng.randint(0, 15)
        elif self.burst or rng.random() < 0.03:
            if not self.burst:
                self.burst = rng.randint(3, 8)
                self.tail = rng.choice((-1, 1)) * rng.randint(150, 255)
            self.burst -= 1
            err = self.tail
            self.tail = int(self.tail * 0.6)
        elif self.tail:
            err = self.tail + rng.randint(-1, 1)
            self.tail = int(self.tail * 0.7)
        else:
            err = err_walk(rng, self.err, 3, 40)
        self.err = max(ERR_MIN, min(ERR_MAX, err))
        return self.err, (regulate, before, self.vid, self.slew), writers


async def run_float_check(dut, seed, vin_low, vin_high, ff_en, guard=False):
    """With guard set, the stimulus is that of GuardStimulus, so that the
    windup guard marks updates, and the largest difference is kept apart
    for marked and unmarked updates."""
    bench = Bench(dut, seed)
    rng = bench.rng
    await bench.start()
    compared = {False: 0, True: 0}
    worst = {False: 0.0, True: 0.0}
    written = {"hand-back": 0, "hold": 0, "after saturation": 0}
    ramps = set()
    failures = []
    for case in range(6):
        cfg = random_cfg(rng, "tame")
        cfg.imin, cfg.imax = -(1 << 17), (1 << 17) - 1
        cfg.umin, cfg.umax = 0, 65535
        cfg.dmin, cfg.dmax = 0, 65535
        cfg.integ_start = rng.randint(8000, 40000)
        cfg.vin_nom = 600
        cfg.ff_en = ff_en
        if guard:
            # output limits near the start value, so that the bursts saturate P + I
            cfg.umin = cfg.integ_start - 1500
            cfg.umax = cfg.integ_start + 1500
        bench.records.clear()
        stimulus = GuardStimulus(random.Random(seed * 1000 + case)) if guard else None
        err = 0
        for n in range(400):
            run = 0 if n % 100 == 0 else 1
            if stimulus is None:
                err = err_walk(rng, err, 6, 60)
                await bench.update(err, run, cfg, vin=rng.randint(vin_low, vin_high))
            else:
                err, reference, writers = stimulus.next(run, bench.model.pid.integ)
                await bench.update(err, run, cfg, vin=rng.randint(vin_low, vin_high), writers=writers,
                                   reference=reference)
        for _ in range(FRAME):
            await bench.clock()
        check_duties(bench)
        for n, u, after_saturation in float_windows(bench.records):
            record = bench.records[n]
            duty_float = u * record.expected.factor / FF_ONE
            error = abs(record.duty_seen - duty_float)
            marked = record.expected.marked
            worst[marked] = max(worst[marked], error)
            compared[marked] += 1
            if record.writers.handback is not None and record.run:
                written["hand-back"] += 1
            if record.writers.hold and record.run:
                written["hold"] += 1
            written["after saturation"] += after_saturation
            if marked:
                ramps.add("up" if record.writers.ramp_up else "down" if record.writers.ramp_down else "landed")
            if error > FLOAT_TOLERANCE:
                failures.append(f"case {case} update {n} ({'marked' if marked else 'unmarked'}, error {record.err}): "
                                f"duty {record.duty_seen}, float {duty_float:.3f}")
    dut._log.info("float check: %d unmarked and %d marked updates compared, largest difference %.3f LSB "
                  "unmarked and %.3f LSB marked, with %d hand-backs, %d held updates and %d windows that start "
                  "after a saturated update", compared[False], compared[True], worst[False], worst[True],
                  written["hand-back"], written["hold"], written["after saturation"])
    assert compared[False] + compared[True] >= 1000, f"only {sum(compared.values())} updates were free of clamps"
    if guard:
        assert compared[True] >= 300 and compared[False] >= 100, f"marked and unmarked updates compared: {compared}"
        assert written["hand-back"] >= 20 and written["hold"] >= 40 and written["after saturation"] >= 10, (
            f"too few writes and windows after saturation compared: {written}")
        assert ramps == {"up", "down", "landed"}, f"marked updates compared only in {ramps}"
    assert not failures, f"{len(failures)} duties off the float64 filter by more than 2 LSB: {failures[:5]}"


@cocotb.test()
async def test_float_ff_off(dut):
    """Duty within 2 LSB of a float64 lfilter of the difference equation,
    feed-forward off."""
    await run_float_check(dut, 6, 0, 1023, ff_en=0)


@cocotb.test()
async def test_float_ff_on(dut):
    """The same with feed-forward on and Vin within 10% of VIN_NOM."""
    await run_float_check(dut, 7, 540, 660, ff_en=1)


@cocotb.test()
async def test_float_guard_ff_off(dut):
    """The float check through DVID ramps, overrides and hand-backs, with the
    marks of the model's windup guard, feed-forward off."""
    await run_float_check(dut, 31, 0, 1023, ff_en=0, guard=True)


@cocotb.test()
async def test_float_guard_ff_on(dut):
    """The same with feed-forward on and Vin within 10% of VIN_NOM."""
    await run_float_check(dut, 37, 540, 660, ff_en=1, guard=True)


@cocotb.test()
async def test_float_after_saturation(dut):
    """The float check from the state after a saturated update, whose clamp
    error of P + I enters the next update as its anti-windup input. The
    eight-phase reset bank with IMIN and UMIN at 0, the integrator rolled back
    to 1 duty LSB with D at 2000 and e[n-1] at -3, and an update at -3 that
    clamps I at 0 and leaves s = 101; the update after it at e = 0 is out of
    saturation and takes Kaw x 101."""
    bench = Bench(dut, 41)
    rng = bench.rng
    await bench.start()
    cfg = PidSettings(kp=2162, ki=6683, kd=22954, alpha=125823, kaw=1638, imax=60000, imin=0, umax=65535, umin=0,
                      integ_start=0, vin_nom=600, ff_en=0, dmin=0, dmax=65535)
    await bench.update(0, 0, cfg)
    saturated = await bench.update(-3, 1, cfg, rollback=(1 << 16, 2000 << 16, -3, 0))
    assert saturated.expected.writer == "rollback" and "integ" in saturated.expected.clamps
    assert saturated.expected.saterr == 101, saturated.expected.saterr
    err = 0
    for _ in range(60):
        await bench.update(err, 1, cfg)
        err = abs(err_walk(rng, err, 2, 8))
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)

    start = bench.records.index(saturated)
    recovery = bench.records[start + 1]
    assert not recovery.expected.clamps and recovery.expected.saterr == 0
    state = model_state(saturated)
    with_input = float_commands([recovery], state)[0]
    without_input = float_commands([recovery], state[:3] + (0,))[0]
    dut._log.info("recovery update: duty %d, float %.3f, float without the anti-windup input %.3f",
                  recovery.duty_seen, with_input, without_input)
    assert abs(recovery.duty_seen - without_input) > 2 * FLOAT_TOLERANCE
    compared = {index: u for index, u, _ in float_windows(bench.records) if index > start}
    assert len(compared) >= 50 and start + 1 in compared, f"{len(compared)} updates compared: {sorted(compared)}"
    failures = [(index, bench.records[index].duty_seen, round(u, 3)) for index, u in compared.items()
                if abs(bench.records[index].duty_seen - u) > FLOAT_TOLERANCE]
    assert not failures, f"duties off the float64 filter by more than 2 LSB: {failures[:5]}"


BANK_FIELDS = ("kp", "ki", "kd", "alpha", "kaw", "imax", "imin", "umax", "umin")
RECOMPUTE_KINDS = ("inside", "above", "below", "crossed", "saturated")


def new_bank(rng, cfg):
    """Another bank for the same global settings."""
    other = random_cfg(rng, "tame")
    return dataclasses.replace(cfg, **{name: getattr(other, name) for name in BANK_FIELDS})


def free_recompute(model, err, vin, cfg, kp_next):
    """R of the next update with limits too wide to clamp it, from a copy of the model."""
    trial = copy.deepcopy(model)
    wide = NextBank(kp=kp_next, imax=COEF_MAX, imin=COEF_MIN)
    return trial.update(err, 1, vin, cfg, PidWriters(), wide)


@cocotb.test()
async def test_recompute_continuity(dut):
    """A bank switch or commit announced one update ahead: the next update
    starts its integrator from R, taken inside the new limits, above IMAX',
    below IMIN', with crossed limits and with P + I saturated. The
    announced values are valid only in their window and regs_recompute only
    in the strobe clock; both carry noise elsewhere."""
    bench = Bench(dut, 11)
    rng = bench.rng
    await bench.start()
    seen = {kind: 0 for kind in RECOMPUTE_KINDS}
    cfg = random_cfg(rng, "tame")
    await bench.update(0, 0, cfg)
    err = 0
    case = 0
    while min(seen.values()) < 6:
        case += 1
        kind = RECOMPUTE_KINDS[case % len(RECOMPUTE_KINDS)]
        for _ in range(rng.randint(2, 6)):
            err = err_walk(rng, err, 15, 100)
            await bench.update(err, 1, cfg)
        nxt = new_bank(rng, cfg)
        now = cfg
        if kind == "saturated":
            trial = free_recompute(bench.model, err, 600, cfg, nxt.kp)
            # P + I above the ceiling, so that the anti-windup saturates
            ceiling = ((trial.u - trial.dstate) >> 16) - rng.randint(50, 2000)
            if not 0 < ceiling <= 65535:
                continue
            now = dataclasses.replace(cfg, umax=ceiling, umin=min(cfg.umin, ceiling))
        free = free_recompute(bench.model, err, 600, now, nxt.kp).recompute
        free_int = free >> 16
        if kind == "above":
            nxt.imax = max(COEF_MIN, min(COEF_MAX, free_int - rng.randint(1, 3000)))
            nxt.imin = max(COEF_MIN, nxt.imax - rng.randint(0, 20000))
        elif kind == "below":
            nxt.imin = max(COEF_MIN, min(COEF_MAX, free_int + rng.randint(1, 3000)))
            nxt.imax = min(COEF_MAX, nxt.imin + rng.randint(0, 20000))
        elif kind == "crossed":
            nxt.imax = rng.randint(COEF_MIN, COEF_MAX - 1)
            nxt.imin = rng.randint(nxt.imax + 1, COEF_MAX)
        else:
            nxt.imax = min(COEF_MAX, free_int + rng.randint(1, 20000))
            nxt.imin = max(COEF_MIN, free_int - rng.randint(1, 20000))
        announce = NextBank(kp=nxt.kp & 0x3FFFF, imax=nxt.imax & 0x3FFFF, imin=nxt.imin & 0x3FFFF)
        before = await bench.update(err, 1, now, vin=600, next_bank=announce)
        after = await bench.update(err, 1, nxt, vin=600, writers=PidWriters(recompute=True))
        cfg = nxt
        assert after.expected.writer == "recompute"
        r = before.expected.recompute
        high, low = nxt.imax << 16, nxt.imin << 16
        if kind == "crossed":
            assert r == high, "crossed limits do not give IMAX'"
        elif kind == "above":
            assert r == high and free > high, "stimulus did not reach IMAX'"
        elif kind == "below":
            assert r == low and free < low, "stimulus did not reach IMIN'"
        else:
            assert r == free and low <= r <= high, "R not inside the new limits"
        if kind == "saturated":
            assert before.expected.saterr != 0, "stimulus did not saturate the command"
        if kind in ("inside", "saturated") and not (after.expected.clamps - {"dstate"}):
            # the sum moves from the clamp of P + I plus D only by the new
            # integral step and the change of D
            step = (nxt.signed("ki") * err) << 2
            change = after.expected.dstate - before.expected.dstate
            v = before.expected.u - before.expected.dstate
            vc = clamp(v, now.umin << 16, now.umax << 16)
            assert after.expected.u - (vc + before.expected.dstate) == step + change, "command not continuous"
            if before.expected.uc == before.expected.u:
                assert after.expected.u - before.expected.uc == step + change, "command not continuous"
        seen[kind] += 1
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)
    dut._log.info("recompute cases: %s", seen)


def writer_value(rng, cfg):
    """A rollback or preset value, mostly near the integrator limits and
    sometimes anywhere in 36 bits."""
    if rng.random() < 0.2:
        return rng.randint(-(1 << 35), (1 << 35) - 1)
    low, high = cfg.signed("imin"), cfg.signed("imax")
    return (rng.randint(min(low, high) - 500, max(low, high) + 500) << 16) + rng.getrandbits(16)


@cocotb.test()
async def test_writer_priority(dut):
    """Every combination of run state, rollback, hand-back, recompute and
    hold on one update, with rollback pulses anywhere in the previous frame,
    in the strobe clock and twice in one frame, and values outside the
    integrator limits."""
    bench = Bench(dut, 12)
    rng = bench.rng
    await bench.start()
    combos = set()
    writers_seen = set()
    cfg = random_cfg(rng, "tame")
    err = 0
    pulses = []
    n = 0
    while (len(combos) < 32 or n < 800) and n < 3000:
        n += 1
        if rng.random() < 0.05:
            cfg = random_cfg(rng, rng.choice(("any", "tame")))
        err = err_walk(rng, err, 20, 120)
        run = int(rng.random() < 0.8)
        rollback = writer_value(rng, cfg) if rng.random() < 0.25 else None
        writers = PidWriters(
            hold=rng.random() < 0.5,
            handback=writer_value(rng, cfg) if rng.random() < 0.5 else None,
            recompute=rng.random() < 0.5,
        )
        pending = bool(pulses) or rollback is not None
        gap = FRAME + rng.choice((0, 0, rng.randint(1, 6)))
        nxt = random_cfg(rng, "tame")
        pulses = []
        if rng.random() < 0.4:
            for _ in range(rng.choice((1, 1, 2))):
                pulses.append((rng.randint(0, gap - 2), writer_value(rng, cfg)))
            pulses.sort()
        record = await bench.update(
            err,
            run,
            cfg,
            gap=gap,
            writers=writers,
            rollback=rollback,
            next_bank=NextBank(nxt.kp, nxt.imax, nxt.imin),
            pulses=pulses,
        )
        combos.add((run, pending, writers.handback is not None, writers.recompute, writers.hold))
        writers_seen.add((record.expected.writer, writers.hold))
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)
    dut._log.info("writer combinations: %d in %d updates, writers %s", len(combos), n, sorted(writers_seen))
    assert len(combos) == 32, f"only {len(combos)} combinations reached"


@cocotb.test()
async def test_rollback_restores_state(dut):
    """An upset of the derivative state, and one of the previous error, each
    deposited between two updates and each followed one update later by a
    rollback that carries the integrator, derivative state and previous error
    of an upset-free copy of the model. The state check reports each upset
    once, with the command strobe of the next update. From the update that
    takes the rollback on, the outputs equal that copy's."""
    bench = Bench(dut, 15)
    rng = bench.rng
    await bench.start()
    cfg = random_cfg(rng, "tame")
    same = NextBank(cfg.kp, cfg.imax, cfg.imin)
    await bench.update(0, 0, cfg, next_bank=same)
    err = 0
    for target in ("dstate", "err_prev", "dstate", "err_prev"):
        for _ in range(10):
            err = err_walk(rng, err, 10, 60)
            await bench.update(err, 1, cfg, next_bank=same)
        clean = copy.deepcopy(bench.model)
        if target == "dstate":
            flipped = signed(bench.model.pid.dstate ^ (1 << 30), 34)
            dut.dstate.value = field(flipped, 34)
            bench.model.pid.dstate = flipped
            bench.expect_dstate = flipped
        else:
            flipped = signed(bench.model.pid.e_prev ^ (1 << 8), 9)
            dut.err_prev.value = field(flipped, 9)
            bench.model.pid.e_prev = flipped
        # the state check reports the upset with the strobe of the next update
        bench.expected_pulses.add(bench.edges + 1 + DUTY_EDGE)

        # the update that uses the upset, mirrored in the clean copy
        err = err_walk(rng, err, 10, 60)
        vin = rng.randint(500, 700)
        want = clean.update(err, 1, vin, cfg, PidWriters(), same)
        upset = await bench.update(err, 1, cfg, vin=vin, next_bank=same)
        assert upset.expected.dstate != want.dstate, f"the {target} upset did not reach the derivative state"

        state = (clean.pid.integ, clean.pid.dstate, clean.pid.e_prev, clean.guard.word)
        clean.request_rollback(*state)
        for step in range(6):
            err = err_walk(rng, err, 10, 60)
            vin = rng.randint(500, 700)
            want = clean.update(err, 1, vin, cfg, PidWriters(), same)
            record = await bench.update(err, 1, cfg, vin=vin, next_bank=same, rollback=state if step == 0 else None)
            got = record.expected
            assert (got.integ, got.dstate, got.duty) == (want.integ, want.dstate, want.duty), (
                f"{target} upset, update {step} after the rollback: integ {got.integ} dstate {got.dstate} duty "
                f"{got.duty}, upset-free {want.integ} {want.dstate} {want.duty}"
            )
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)


CARRY_KINDS = ("accumulate", "hold", "rollback", "held rollback", "hand-back", "held hand-back", "recompute", "start")


@cocotb.test()
async def test_carry_of_the_cut_step(dut):
    """The bit that the cut step drops: a marked accumulate with an odd
    Ki x e leaves a carry of 1, then an update of each writer, held or not,
    marked or not, and a marked accumulate that takes the carry left by it."""
    bench = Bench(dut, 43)
    await bench.start()
    cfg = PidSettings(kp=64, ki=6683, kd=0, alpha=0, kaw=0, imax=100000, imin=-100000, umax=65535, umin=0,
                      integ_start=20000, vin_nom=600, ff_en=0, dmin=0, dmax=65535)
    same = NextBank(cfg.kp, cfg.imax, cfg.imin)
    vid = 1500
    # a ramp flag marks every update; after it a ramp guard of the negative
    # sign leaves a positive error unmarked
    ramp = (1, (vid << 16) - 1, vid, 1)
    level = (1, vid << 16, vid, 1)
    stopped = (0, vid << 16, vid, 1)
    carries = set()
    for kind in CARRY_KINDS:
        for marked in (False, True):
            if kind == "start" and marked:
                continue
            await bench.update(0, 0, cfg, next_bank=same, reference=stopped)
            lead = await bench.update(-1, 1, cfg, next_bank=same, reference=ramp)
            assert lead.expected.marked and lead.expected.carry == 1, bench.recent()
            handback = "hand-back" in kind
            writers = PidWriters(hold="held" in kind or kind == "hold",
                                 handback=(20000 << 16) if handback else None, recompute=kind == "recompute")
            rollback = ((20000 << 16), 0, 3, 0) if "rollback" in kind else None
            # a hand-back marks any error but 0
            err = -3 if marked else (0 if handback else 3)
            reference = stopped if kind == "start" else ramp if marked else level
            first = await bench.update(err, 0 if kind == "start" else 1, cfg, next_bank=same, writers=writers,
                                       rollback=rollback, reference=reference)
            assert first.expected.marked == marked, bench.recent()
            carries.add((kind, marked, first.expected.carry))
            follow = await bench.update(-5, 1, cfg, next_bank=same, reference=ramp)
            assert follow.expected.writer == "accumulate" and follow.expected.marked, bench.recent()
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)
    dut._log.info(f"carry after each writer (kind, marked, carry): {sorted(carries)}")
    assert {carry for _, _, carry in carries} == {0, 1}


@cocotb.test()
async def test_transient_hold(dut):
    """Overrides of several updates: the integrator and the derivative state
    hold while the command follows P, the error history moves on, and the
    first update after the override accumulates again or takes a preset."""
    bench = Bench(dut, 13)
    rng = bench.rng
    await bench.start()
    cfg = random_cfg(rng, "tame")
    await bench.update(0, 0, cfg)
    err = 0
    for event in range(24):
        for _ in range(rng.randint(2, 5)):
            err = err_walk(rng, err, 15, 100)
            await bench.update(err, 1, cfg)
        held = []
        for _ in range(rng.randint(1, 6)):
            err = rng.randint(ERR_MIN, ERR_MAX)
            held.append(await bench.update(err, 1, cfg, writers=PidWriters(hold=True)))
        dstates = {record.expected.dstate for record in held}
        integs = {record.expected.integ for record in held}
        assert len(dstates) == 1 and len(integs) == 1, "state moved during the hold"
        preset = writer_value(rng, cfg) if event % 2 else None
        err = err_walk(rng, err, 15, 100)
        after = await bench.update(err, 1, cfg, writers=PidWriters(handback=preset))
        assert after.expected.writer == ("hand-back" if preset is not None else "accumulate")
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)


# every register of the state check, under evr_pid and its blocks
CHECKED_REGISTERS = (
    "run_s0", "u_ff.vin_s0", "u_ff.u_factor.recip_s0", "u_ff.u_factor.recip_ok_s0", "err_prev",
    "kp_e_s1", "ki_e_s1", "kd_e_s1", "kd_eprev_s1", "kaw_shi_s1", "kaw_slo_s1",
    "alpha_dhh_s1", "alpha_dhl_s1", "alpha_dlh_s1", "alpha_dll_s1", "iroom_hi_s1", "iroom_lo_s1",
    "u_ff.u_factor.ffprod_hi_s1", "u_ff.u_factor.ffprod_lo_s1", "u_crossed_s1", "d_crossed_s1",
    "u_ff.u_factor.recip_base_s1", "u_ff.u_factor.recip_step_s1", "u_ff.u_factor.recip_frac_s1",
    "u_ff.u_factor.factor_s2", "integ_inc_s2", "dpart_hi_s2", "dpart_lo_s2", "dfit_s2", "dfit_up_s2",
    "dfit_down_s2",
    "u_out.proom_hi_s2", "u_out.proom_lo_s2", "u_ff.u_factor.recip_base_s2", "u_ff.u_factor.recip_drop_s2",
    "integ", "u_ff.u_factor.recip_next", "u_ff.u_factor.recip_next_ok", "dstate",
    "u_out.u_s4", "u_out.v_s4", "u_out.u_above_s4", "u_out.u_under_s4", "u_out.vroom_hi_s4",
    "u_out.vroom_lo_s4", "u_out.v_under_s4",
    "u_out.duty_hh_s5", "u_out.duty_hl_s5", "u_out.duty_lh_s5", "u_out.duty_ll_s5", "u_out.duty_hh_res_s5",
    "u_out.duty_hl_res_s5", "u_out.duty_lh_res_s5", "u_out.duty_ll_res_s5", "u_out.saterr", "u_out.duty_s6_o",
    "u_check.parity",
    "u_writer.base_o", "u_writer.ki_on_o", "u_writer.kaw_on_o", "u_writer.rollback_pending",
    "u_writer.rollback_value", "u_writer.rollback_dstate", "u_writer.rollback_err", "u_writer.rollback_guard",
    "u_writer.diff_s5", "u_writer.kpe_s5", "u_writer.room_hi_s6", "u_writer.room_lo_s6",
    "u_writer.recompute_o", "u_writer.u_guard.regulate_s0", "u_writer.u_guard.ramp_up_s0",
    "u_writer.u_guard.ramp_down_s0", "u_writer.u_guard.handback_s0",
    "u_writer.u_guard.ramp_active", "u_writer.u_guard.ramp_neg", "u_writer.u_guard.ramp_seen",
    "u_writer.u_guard.ramp_wait", "u_writer.u_guard.back_active", "u_writer.u_guard.back_neg",
    "u_writer.u_guard.mark_s1", "u_writer.ki_carry", "u_writer.ki_round_s1", "u_writer.parity",
)


def handle_of(dut, path):
    handle = dut
    for name in path.split("."):
        handle = getattr(handle, name)
    return handle


def first_pulse_after(edge0s, deposit_edge):
    """Bench edge of the first command strobe clock after a deposit made in
    the clock after bench edge deposit_edge."""
    return min(edge0 + DUTY_EDGE for edge0 in edge0s if edge0 + DUTY_EDGE > deposit_edge)


async def random_writer_update(bench, rng, err, cfg, same):
    """One update with a writer drawn from all of them, so that the state
    check sees every kind of write."""
    kind = rng.choice(("accumulate", "accumulate", "start", "rollback", "late_rollback", "handback", "recompute",
                       "hold"))
    run = 0 if kind == "start" else 1
    writers = PidWriters()
    rollback = None
    pulses = ()
    if kind == "handback":
        writers = PidWriters(handback=writer_value(rng, cfg))
    elif kind == "recompute":
        writers = PidWriters(recompute=True)
    elif kind == "hold":
        writers = PidWriters(hold=True)
    elif kind == "rollback":
        rollback = writer_value(rng, cfg)
    elif kind == "late_rollback":
        pulses = ((rng.randint(0, FRAME - 2), writer_value(rng, cfg)),)
    record = await bench.update(err, run, cfg, next_bank=same, writers=writers, rollback=rollback, pulses=pulses)
    return kind, record


@cocotb.test()
async def test_state_check_quiet_on_every_writer(dut):
    """A fault-free run through every integrator writer (start value,
    rollback at edge 0 and later in the frame, hand-back preset, recompute,
    hold, accumulate) and through commits of new applied settings, with every
    output against the model: the state check never fires."""
    bench = Bench(dut, 29)
    rng = bench.rng
    await bench.start()
    cfg = random_cfg(rng, "tame")
    await bench.update(0, 0, cfg)
    err = 0
    kinds = {}
    for step in range(600):
        if step % 40 == 39:
            cfg = random_cfg(rng, "tame" if step % 80 else "any")
        err = err_walk(rng, err, 20, 200)
        same = NextBank(cfg.kp, cfg.imax, cfg.imin) if rng.getrandbits(1) else None
        kind, _ = await random_writer_update(bench, rng, err, cfg, same)
        kinds[kind] = kinds.get(kind, 0) + 1
    for _ in range(FRAME):
        await bench.clock()
    check_duties(bench)
    dut._log.info(f"state check quiet in {bench.quiet_clocks} clocks, writers {kinds}")
    assert all(kinds.get(kind, 0) >= 20 for kind in ("start", "rollback", "late_rollback", "handback",
                                                      "recompute", "hold", "accumulate")), kinds
    assert not bench.state_pulses

