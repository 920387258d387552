import copy
import dataclasses
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from scipy.signal import lfilter

from evr_model import FF_ONE, NextBank, PidSettings, PidUnit, PidWriters, clamp, output_duty, signed

CLOCK_NS = 3
FRAME = 16
COEF_W = 18
COEF_MIN = -(1 << (COEF_W - 1))
COEF_MAX = (1 << (COEF_W - 1)) - 1
ERR_MIN = -256
ERR_MAX = 255

# edges after edge 0 at which each output moves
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
        neither ramp flag is set whatever the run state."""
        dut = self.dut
        vid = self.guard_rng.getrandbits(12)
        dut.regulate_i.value = self.guard_rng.getrandbits(1)
        dut.cfg_vid_i.value = vid
        dut.ref_value_i.value = vid << 16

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
        dut.rpr_rollback_i.value = 0
        dut.rpr_rollback_integ_i.value = self.rng.getrandbits(36)
        dut.rpr_rollback_dstate_i.value = self.state_rng.getrandbits(34)
        dut.rpr_rollback_err_i.value = self.state_rng.getrandbits(9)
        self.drive_next(NextBank(*(self.rng.getrandbits(18) for _ in range(3))))

    def rollback_pulse(self, value, dstate=None, err=None):
        """A rollback request in this clock, taken at the next edge 0. The
        derivative state and error are drawn unless given: near the present
        state, at the limits or anywhere."""
        rng = self.state_rng
        if dstate is None:
            dstate = rng.choice((self.model.pid.dstate + rng.randint(-(1 << 22), 1 << 22), -(1 << 33), (1 << 33) - 1,
                                 rng.randint(-(1 << 33), (1 << 33) - 1)))
        if err is None:
            err = rng.randint(-256, 255)
        self.dut.rpr_rollback_i.value = 1
        self.dut.rpr_rollback_integ_i.value = field(value, 36)
        self.dut.rpr_rollback_dstate_i.value = field(dstate, 34)
        self.dut.rpr_rollback_err_i.value = field(err, 9)
        self.model.request_rollback(value, dstate, err)

    def check_reset_outputs(self):
        assert read(self.dut.pid_duty_s6_o) == 0, "duty not zero in reset"
        assert read(self.dut.pid_vld_s6_o) == 0, "strobe high in reset"
        assert read(self.dut.pid_integ_o) == 0, "integrator not zero in reset"
        assert read(self.dut.pid_dstate_o) == 0, "derivative state not zero in reset"
        assert read(self.dut.pid_saterr_o) == 0, "saturation error not zero in reset"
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
        assert integ == self.expect_integ, f"integrator {integ} != {self.expect_integ} {when}"
        dstate = signed(read(dut.pid_dstate_o), 34)
        assert dstate == self.expect_dstate, f"derivative state {dstate} != {self.expect_dstate} {when}"
        saterr = signed(read(dut.pid_saterr_o), 18)
        assert saterr == self.expect_saterr, f"saturation error {saterr} != {self.expect_saterr} {when}"
        record = self.pending_duty.pop(self.edges, None)
        if record is not None:
            record.duty_seen = duty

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
        self, err, run, cfg, gap=FRAME, vin=None, writers=None, next_bank=None, rollback=None, pulses=()
    ):
        """One update: upd_i in this clock, then gap - 1 more clocks.

        writers are the writer inputs held with upd_i, rollback a rollback
        pulse in that same clock, next_bank the cfg_next values presented in
        the frame and pulses a list of (clock after edge 0, value) rollback
        pulses for the next update."""
        assert gap >= FRAME
        dut = self.dut
        vin = self.rng.getrandbits(10) if vin is None else vin
        writers = writers or PidWriters()
        next_bank = next_bank or NextBank(*(self.rng.getrandbits(18) for _ in range(3)))
        dut.upd_i.value = 1
        dut.run_i.value = run
        dut.vin_i.value = vin
        self.drive_level_reference()
        self.drive_writers(writers)
        if isinstance(rollback, tuple):
            self.rollback_pulse(*rollback)
        elif rollback is not None:
            self.rollback_pulse(rollback)
        edge0 = self.edges + 1
        expected = self.model.update(err, run, vin, cfg, writers, next_bank)
        record = Record(err, run, vin, cfg, expected)
        record.writers = writers
        self.records.append(record)
        self.pending_duty[edge0 + DUTY_EDGE] = record
        pulse_at = dict(pulses)
        assert all(0 <= k <= gap - 2 for k in pulse_at), "a pulse outside the frame"

        def load_restored():
            self.expect_dstate = expected.restored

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
        bench.drive_level_reference()
        bench.drive_writers(PidWriters())
        edge0 = bench.edges + 1
        expected = bench.model.update(err, 1, 512, cfg)
        dut.vin_i.value = 512
        await bench.clock()
        dut.upd_s0_i.value = 1
        dut.err_s0_i.value = field(err, 9)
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


def float_windows(records):
    """Yield (index, float64 u) for every update whose whole history window
    is free of clamps.

    The window of update n runs from the latest update m0 <= n with the run
    flag low (the integrator is set to the start value, D and s to zero) to
    n. Update n is compared only if no clamp acted at any update of the
    window (integrator clamp, start-value clamp, derivative saturation,
    output clamp, duty clamp) and the applied settings stayed the same over
    it. Over such a window the difference equation is linear, and scipy's
    lfilter evaluates it in float64 with P = Kp/64 e, the integrator branch
    Ki/2^14 / (1 - z^-1) started at the start value, and the derivative
    branch Kd/64 (1 - z^-1) / (1 - alpha/2^17 z^-1) started from zero with
    e[m0] as its previous input."""
    start = None
    for n, record in enumerate(records):
        if not record.run:
            start = n
        if start is None:
            continue
        window = records[start : n + 1]
        if any(r.expected.clamps for r in window) or any(r.cfg is not record.cfg for r in window):
            continue
        cfg = record.cfg
        kp = cfg.signed("kp") / 64.0
        ki = cfg.signed("ki") / 2.0**14
        kd = cfg.signed("kd") / 64.0
        alpha = cfg.signed("alpha") / 2.0**17
        integ0 = float(cfg.signed("integ_start"))
        errs = np.array([r.err for r in records[start + 1 : n + 1]], dtype=np.float64)
        u = kp * record.err + integ0
        if len(errs):
            integ_branch, _ = lfilter([ki], [1.0, -1.0], errs, zi=[integ0])
            deriv_branch, _ = lfilter([kd, -kd], [1.0, -alpha], errs, zi=[-kd * records[start].err])
            u = kp * record.err + integ_branch[-1] + deriv_branch[-1]
        yield n, u


async def run_float_check(dut, seed, vin_low, vin_high, ff_en):
    bench = Bench(dut, seed)
    rng = bench.rng
    await bench.start()
    compared = 0
    worst = 0.0
    failures = []
    for case in range(6):
        cfg = random_cfg(rng, "tame")
        cfg.imin, cfg.imax = -(1 << 17), (1 << 17) - 1
        cfg.umin, cfg.umax = 0, 65535
        cfg.dmin, cfg.dmax = 0, 65535
        cfg.integ_start = rng.randint(8000, 40000)
        cfg.vin_nom = 600
        cfg.ff_en = ff_en
        bench.records.clear()
        err = 0
        for n in range(400):
            run = 0 if n % 100 == 0 else 1
            err = err_walk(rng, err, 6, 60)
            await bench.update(err, run, cfg, vin=rng.randint(vin_low, vin_high))
        for _ in range(FRAME):
            await bench.clock()
        check_duties(bench)
        for n, u in float_windows(bench.records):
            record = bench.records[n]
            duty_float = u * record.expected.factor / FF_ONE
            error = abs(record.duty_seen - duty_float)
            worst = max(worst, error)
            compared += 1
            if error > FLOAT_TOLERANCE:
                failures.append(f"case {case} update {n}: duty {record.duty_seen}, float {duty_float:.3f}")
    dut._log.info("float check: %d updates compared, largest difference %.3f LSB", compared, worst)
    assert compared >= 1000, f"only {compared} updates were free of clamps"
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

        state = (clean.pid.integ, clean.pid.dstate, clean.pid.e_prev)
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
    "u_writer.rollback_value", "u_writer.rollback_dstate", "u_writer.rollback_err",
    "u_writer.diff_s5", "u_writer.kpe_s5", "u_writer.room_hi_s6", "u_writer.room_lo_s6",
    "u_writer.recompute_o", "u_writer.ramp_up_s0", "u_writer.ramp_down_s0", "u_writer.handback_s0",
    "u_writer.guard_neg", "u_writer.guard_pos", "u_writer.guard_seen", "u_writer.ki_slow_o", "u_writer.parity",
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

