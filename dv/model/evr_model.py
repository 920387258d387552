import dataclasses
import sys
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))

import regmap  # noqa: E402
import rpr_model  # noqa: E402
import supervisor_model  # noqa: E402
from windup_guard import GuardFlags, WindupGuard, majority  # noqa: E402
from pwm_model import (  # noqa: E402,F401
    drop_share_raise,
    effective_period,
    pulse_on_time,
    raised_word,
)

MAP = regmap.RegMap()

RUN_OFF = MAP.const("RUN_OFF")
RUN_SOFT_START = MAP.const("RUN_SOFT_START")
RUN_REGULATE = MAP.const("RUN_REGULATE")
RUN_SOFT_STOP = MAP.const("RUN_SOFT_STOP")
RUN_HICCUP = MAP.const("RUN_HICCUP")
RUN_FAULT = MAP.const("RUN_FAULT")
RUNNING = (RUN_SOFT_START, RUN_REGULATE, RUN_SOFT_STOP)

ERR_MAX = MAP.const("ERR_MAX")
ERR_MIN = MAP.const("ERR_MIN")
FF_ONE = MAP.const("FF_ONE")
FRAME = MAP.const("FRAME_LEN")
# edge of the update pipeline at which pid_duty_s6 loads; its strobe is high
# in the clock after it, and the trimmed PWM command loads one edge later
COMMAND_EDGE = 6
DUTY_REGISTER_EDGE = COMMAND_EDGE + 1
TRIM_EDGE = COMMAND_EDGE + 1

FAULT_BITS = {item.name: item.lsb for item in MAP.by_name["FAULT"].fields}
WARN_BITS = {item.name: item.lsb for item in MAP.by_name["WARN"].fields}
CAUSE_BITS = {item.name: item.lsb for item in MAP.by_name["ADC_CAUSE"].fields}
SHUTDOWN_FAULTS = ("OVP", "UVP", "OCP", "PHASE_OCP", "OT", "ADC", "CFG", "RPR_STOP", "NO_PHASE", "RETRY")
SHUTDOWN_MASK = sum(1 << FAULT_BITS[name] for name in SHUTDOWN_FAULTS)
# faults that stop the rail; a phase OCP stops it only with fixed phases
KILL_FAULTS = ("OVP", "UVP", "OCP", "OT", "ADC", "CFG", "RPR_STOP", "NO_PHASE", "RETRY")
KILL_MASK = sum(1 << FAULT_BITS[name] for name in KILL_FAULTS)
HICCUP_MODE_BITS = {"OVP": 0, "UVP": 1, "OCP": 2, "OT": 4}


# integer helpers

def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return max(low, min(high, value))


def clamp(value, low, high):
    """min(max(value, low), high): gives high when the limits cross."""
    return min(max(value, low), high)


def toward(value, target, step):
    if value < target:
        return min(value + step, target)
    if value > target:
        return max(value - step, target)
    return value


def field(word, register, name):
    return MAP.get(register, name, word)


# feed-forward

RECIP_VMIN = MAP.const("RECIP_VMIN")
RECIP_ENTRIES = 61


def recip_entry(j):
    divisor = RECIP_VMIN + 16 * j
    return (2 * (1 << 24) + divisor) // (2 * divisor)


RECIP_TABLE = [recip_entry(j) for j in range(RECIP_ENTRIES)]


def reciprocal(vin_code):
    v = max(vin_code, RECIP_VMIN)
    j = (v - RECIP_VMIN) >> 4
    t = (v - RECIP_VMIN) & 15
    return RECIP_TABLE[j] - (((RECIP_TABLE[j] - RECIP_TABLE[j + 1]) * t) >> 4)


def ff_factor(vin_code, vin_nom, enabled):
    if not enabled:
        return FF_ONE
    return min((vin_nom * reciprocal(vin_code)) >> 10, 65535)


# error captures

ERROR_WIDTH = 9
ERROR_MASK = (1 << ERROR_WIDTH) - 1


def error_majority(main, lower, upper):
    """The bitwise majority of three captures of one error code, the sample
    that the transient engine detects on."""
    a, b, c = (code & ERROR_MASK for code in (main, lower, upper))
    return signed((a & b) | (a & c) | (b & c), ERROR_WIDTH)


# compensator output

def scaled_command(uc, factor):
    """The clamped sum with two fraction bits, times the feed-forward factor."""
    return ((uc >> 14) * factor) >> 16


def output_duty(u, umin, umax, factor, dmin, dmax):
    """duty[n] from u[n]: the output clamp, the feed-forward multiply and the
    duty clamp."""
    return clamp(scaled_command(clamp(u, umin << 16, umax << 16), factor), dmin, dmax)


# configuration views

class Coefficients:
    """One bank as the compensator sees it, fields decoded."""

    def __init__(self, words):
        self.kp = signed(words["KP"], 18)
        self.ki = signed(words["KI"], 18)
        self.kd = signed(words["KD"], 18)
        self.alpha = signed(words["ALPHA"], 18)
        self.kaw = signed(words["KAW"], 18)
        self.imax = signed(words["IMAX"], 18)
        self.imin = signed(words["IMIN"], 18)
        self.umax = field(words["UMAX"], "BANK0_UMAX", "UMAX")
        self.umin = field(words["UMIN"], "BANK0_UMIN", "UMIN")


BANK_WORDS = ("KP", "KI", "KD", "ALPHA", "KAW", "IMAX", "IMIN", "UMAX", "UMIN")


class Config:
    """Applied configuration: the global set and one bank, by field."""

    def __init__(self, words):
        self.words = dict(words)

    def word(self, name):
        return self.words[name]

    def get(self, register, name):
        return field(self.words[register], register, name)

    def bank(self):
        return Coefficients({name: self.words[name] for name in BANK_WORDS})

    @property
    def dmin(self):
        return self.get("DUTY_LIMIT", "DMIN")

    @property
    def dmax(self):
        return self.get("DUTY_LIMIT", "DMAX")

    @property
    def integ_start(self):
        return signed(self.words["INTEG_START"], 18)


# main compensator

class Compensator:
    """The main PID, bit exact to the specification's equations, with the
    integrator writers and the transient hold."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.integ = 0
        self.dstate = 0
        self.e_prev = 0
        self.s_prev = 0
        self.u = 0
        self.uc = 0
        self.ui = 0
        self.vc = 0
        self.duty = 0
        self.recompute = 0
        self.carry = 0
        self.clamps = set()

    def update(self, e, coeffs, f, dmin, dmax, running, integ_start, base=None, hold=False, marked=False):
        """One update. base is the integrator base of a writer (rollback,
        hand-back or recompute), which also zeroes the anti-windup input;
        None accumulates on the previous integrator. hold leaves out the Ki
        and Kaw terms and keeps the derivative state. marked cuts the Ki term
        to one eighth, as the windup guard decides, with the bit that the
        shift drops carried to the next marked update. clamps then names the
        limits that acted (start, integ, dstate, u, duty) and holds "hold"
        for a held update."""
        c = coeffs
        de = e - self.e_prev
        p = (c.kp * e) << 10
        clamps = set()

        # the carry enters only an accumulate that is not held, and a held
        # update takes no Ki term, so it leaves no carry either
        carry_in = self.carry if running and base is None and not hold else 0
        if running and hold:
            step = 0
            self.carry = 0
        elif marked:
            cut = c.ki * e + carry_in
            step = cut >> 1
            self.carry = cut & 1
        else:
            step = (c.ki * e) << 2
            self.carry = carry_in
        if not running:
            d = 0
            i = clamp(integ_start << 16, c.imin << 16, c.imax << 16)
            if i != integ_start << 16:
                clamps.add("start")
        else:
            start = self.integ if base is None else base
            anti_windup = self.s_prev if base is None else 0
            if hold:
                d = self.dstate
                wanted = start
                clamps.add("hold")
            else:
                wanted_d = ((c.alpha * self.dstate) >> 17) + ((c.kd * de) << 10)
                d = saturate(wanted_d, 34)
                if d != wanted_d:
                    clamps.add("dstate")
                wanted = start + step + ((c.kaw * anti_windup) << 2)
            i = clamp(wanted, c.imin << 16, c.imax << 16)
            if i != wanted:
                clamps.add("integ")
        u = p + i + d
        uc = clamp(u, c.umin << 16, c.umax << 16)
        if uc != u:
            clamps.add("u")
        # the anti-windup sees the clamp error of P + I only, so a derivative
        # kick into the clamp does not wind the integrator
        v = p + i
        vc = clamp(v, c.umin << 16, c.umax << 16)
        s = saturate((vc - v) >> 16, 18) if running else 0
        ui = uc >> 16
        duty = output_duty(u, c.umin, c.umax, f, dmin, dmax)
        if duty != scaled_command(uc, f):
            clamps.add("duty")
        self.clamps = clamps
        self.e_prev = e
        self.integ = i
        self.dstate = d
        self.s_prev = s
        self.vc = vc
        self.u = u
        self.uc = uc
        self.ui = ui
        self.duty = duty
        return duty

    def continuity(self, e, next_coeffs):
        """R[n] from this update's clamp of P + I, with the Kp and integrator
        limits that the next edge 0 loads. The derivative state is left out,
        as in the anti-windup."""
        c = next_coeffs
        value = self.vc - ((c.kp * e) << 10)
        self.recompute = clamp(value, c.imin << 16, c.imax << 16)
        return self.recompute


# evr_pid at its ports

@dataclass
class PidSettings:
    """Applied settings of one update as raw field values."""

    kp: int = 0
    ki: int = 0
    kd: int = 0
    alpha: int = 0
    kaw: int = 0
    imax: int = 0
    imin: int = 0
    umax: int = 0
    umin: int = 0
    integ_start: int = 0
    vin_nom: int = 0
    ff_en: int = 0
    dmin: int = 0
    dmax: int = 0

    def signed(self, name, width=18):
        return signed(getattr(self, name), width)

    def bank(self):
        words = {name: getattr(self, name.lower()) & 0x3FFFF for name in BANK_WORDS}
        words["UMAX"] = MAP.put("BANK0_UMAX", "UMAX", self.umax & 0xFFFF)
        words["UMIN"] = MAP.put("BANK0_UMIN", "UMIN", self.umin & 0xFFFF)
        return Coefficients(words)


@dataclass
class NextBank:
    """Kp', IMAX' and IMIN' as presented for the next edge 0, raw."""

    kp: int = 0
    imax: int = 0
    imin: int = 0

    def bank(self):
        return PidSettings(kp=self.kp, imax=self.imax, imin=self.imin).bank()


@dataclass
class PidWriters:
    """Writer inputs held in the clock of adc_upd. handback is the preset, or
    None while tre_handback is low. regulate, ramp_up and ramp_down are the
    windup guard's flags."""

    hold: bool = False
    handback: int = None
    recompute: bool = False
    regulate: bool = False
    ramp_up: bool = False
    ramp_down: bool = False


@dataclass
class PidResult:
    writer: str
    duty: int
    integ: int
    dstate: int
    u: int
    uc: int
    ui: int
    saterr: int
    factor: int
    recompute: int
    restored: int = None
    clamps: set = dataclasses.field(default_factory=set)
    marked: bool = False
    guard: int = 0
    carry: int = 0


def integrator_writer(running, rollback, handback, recompute):
    """The first row of the writer table that applies."""
    if not running:
        return "start"
    if rollback:
        return "rollback"
    if handback:
        return "hand-back"
    if recompute:
        return "recompute"
    return "accumulate"


class PidUnit:
    """The main compensator as evr_pid sees it: writer inputs, the rollback
    request of the frame, the reciprocal from the Vin code of the previous
    update and R for the next one."""

    def __init__(self):
        self.pid = Compensator()
        self.guard = WindupGuard()
        self.reset()

    def reset(self):
        self.pid.reset()
        self.guard.reset()
        self.rollback = None
        self.vin_before = None

    def request_rollback(self, integ, dstate=0, err=0, guard=0):
        """A pulse on rpr_rollback. A later pulse before the next edge 0
        replaces all four values."""
        self.rollback = (signed(integ, 36), signed(dstate, 34), signed(err, 9), guard & ((1 << 12) - 1))

    def update(self, e, run, vin_code, settings, writers=None, next_bank=None):
        """Update n from the error, run flag and Vin code held at its edge 0,
        under the settings applied for it. next_bank holds the cfg_next values
        of the frame, from which R[n] is formed."""
        writers = writers or PidWriters()
        next_bank = next_bank or NextBank()
        pid = self.pid
        rollback, self.rollback = self.rollback, None
        writer = integrator_writer(run, rollback is not None, writers.handback is not None, writers.recompute)
        base = None
        restored = None
        if writer == "rollback":
            base, pid.dstate, pid.e_prev, self.guard.word = rollback
            restored = pid.dstate
        elif writer == "hand-back":
            base = signed(writers.handback, 36)
        elif writer == "recompute":
            base = pid.recompute

        if self.vin_before is None:
            factor = FF_ONE
        else:
            factor = ff_factor(self.vin_before, settings.vin_nom, settings.ff_en)
        self.vin_before = vin_code

        flags = GuardFlags(writers.regulate, writers.ramp_up, writers.ramp_down, writers.handback is not None)
        marked = self.guard.step(e, flags)
        duty = pid.update(e, settings.bank(), factor, settings.dmin, settings.dmax, bool(run),
                          settings.signed("integ_start"), base, writers.hold, marked)
        pid.continuity(e, next_bank.bank())
        return PidResult(writer=writer, duty=duty, integ=pid.integ, dstate=pid.dstate, u=pid.u, uc=pid.uc,
                         ui=pid.ui, saterr=pid.s_prev, factor=factor, recompute=pid.recompute,
                         restored=restored, clamps=set(pid.clamps), marked=marked, guard=self.guard.word,
                         carry=pid.carry)


def float_response(errors, kp, ki, kd, alpha, integ0=0.0, e_prev=0, dstate0=0.0):
    """float64 evaluation of Kp + Ki/(1 - z^-1) + Kd(1 - z^-1)/(1 - alpha z^-1)
    in duty LSB, coefficients as real numbers."""
    from scipy.signal import lfilter, lfiltic
    import numpy as np

    e = np.asarray(errors, dtype=np.float64)
    proportional = kp * e
    integ_zi = lfiltic([ki], [1.0, -1.0], [integ0])
    integral, _ = lfilter([ki], [1.0, -1.0], e, zi=integ_zi)
    deriv_zi = lfiltic([kd, -kd], [1.0, -alpha], [dstate0], [float(e_prev)])
    derivative, _ = lfilter([kd, -kd], [1.0, -alpha], e, zi=deriv_zi)
    return proportional + integral + derivative


# reference

class Reference:
    def __init__(self):
        self.value = 0
        self.dac = 0

    def step(self, run, vid, dvid_slew, ss_slew, sd_slew):
        """A DVID slew of 0 holds R; soft-start and soft-stop slews of 0 act
        as 1 so that the ramps end."""
        target = vid << 16
        if run == RUN_SOFT_START:
            self.value = toward(self.value, target, max(ss_slew, 1))
        elif run == RUN_REGULATE:
            self.value = toward(self.value, target, dvid_slew)
        elif run == RUN_SOFT_STOP:
            self.value = toward(self.value, 0, max(sd_slew, 1))
        else:
            self.value = 0
        return self.value

    def load_dac(self, itot, loadline, run=RUN_REGULATE):
        """The droop from Itot and the DAC code; 0 in OFF, HICCUP and FAULT."""
        if run not in RUNNING:
            self.dac = 0
        else:
            self.dac = clamp((self.value >> 16) - ((itot * loadline) >> 12), 0, 4095)
        return self.dac

    def at_target(self, vid):
        return self.value == vid << 16


# phase manager at a fixed phase set

def offset_fraction(count):
    return -((-65536) // count)


def slot_offset(slot, count, period):
    """Period-start offset of a slot in a set of count phases."""
    return (slot * period * offset_fraction(count)) >> 16


def slot_offsets(mask, period, phases=8):
    """Period-start offset of every active phase, by phase index."""
    active = [k for k in range(phases) if mask >> k & 1]
    count = len(active)
    offsets = {}
    for slot, phase in enumerate(active):
        offsets[phase] = slot_offset(slot, count, period)
    return offsets


def phases_of(mask, phases=8):
    return [k for k in range(phases) if mask >> k & 1]


def mask_of(slots):
    mask = 0
    for phase in slots:
        mask |= 1 << phase
    return mask


def next_current_phase(last, mask, phases=8):
    """The phase of the current start after one for phase last: the next
    active phase in index order, wrapping to the lowest."""
    active = phases_of(mask, phases)
    above = [phase for phase in active if phase > last]
    return above[0] if above else active[0]

def rotation_wait(period):
    """Dwell count at which a rotation may swap: one counter cycle of the PWM
    after a present, so every channel kept by a drop has started its raised
    period."""
    return ((period + 15) >> 4) + 1


class PhaseInputs:
    """What the phase manager samples at an edge 0, as held before it."""

    def __init__(self, cfg, run, faulted, tre_active=False, ref_value=0, bank_hold=False):
        self.bank_hold = bank_hold
        self.installed = cfg.get("PHASE_CFG", "INSTALLED")
        self.manage = bool(cfg.get("PHASE_CFG", "MANAGE"))
        self.rotate = bool(cfg.get("PHASE_CFG", "ROTATE"))
        self.dwell = cfg.get("PH_TIMING", "DWELL")
        self.rotate_limit = cfg.get("PH_TIMING", "ROTATE")
        self.filter_shift = cfg.get("PH_FILTER", "PH_FILTER")
        self.period = cfg.word("PWM_PERIOD") & 0x1FF
        self.thresholds = [None] + [
            (signed(cfg.word(f"PH_THRESH{n}") & 0x1FFF, 13), signed(cfg.word(f"PH_THRESH{n}") >> 16 & 0x1FFF, 13))
            for n in range(1, 9)
        ]
        self.run = run
        self.faulted = faulted
        self.tre_active = tre_active
        self.dvid_up = (run == RUN_REGULATE and ref_value < cfg.get("VID", "VID") << 16
                        and cfg.word("DVID_SLEW") > cfg.word("DVID_FAST"))


class PhaseManager:
    """Active set, slots, bank select, dwell, rotation and the current filter,
    stepped at each edge 0 and at edges 1 and 2 of each update. A set built
    anew is staged and presented at the next edge 0; a replacement or a
    rotation changes the presented set in place at its own edge 0."""

    def __init__(self, phases=8):
        self.phases = phases
        self.slots = []
        self.staged = None
        self.staged_fault = False
        self.bank = 0
        self.dwell = 0
        self.rotate_timer = 0
        self.pointer = phases - 1
        self.state = 0
        self.request = False
        self.dvid_flag = False
        self.last_rule = None

    @property
    def mask(self):
        return mask_of(self.slots)

    @property
    def count(self):
        return len(self.slots)

    def healthy(self, inputs):
        return inputs.installed & ~inputs.faulted & ((1 << self.phases) - 1)

    def flags(self, inputs):
        count = self.count
        if count == 0 or count >= len(inputs.thresholds):
            return False, False
        add, drop = inputs.thresholds[count]
        level = self.state >> 15
        return level > add, level < drop

    def _swap(self, leaving, entering):
        """An in-place change of the presented set at this edge: the entering
        phase takes the slot of the leaving one and the count stays."""
        self.slots = [entering if phase == leaving else phase for phase in self.slots]

    def _stage(self, slots, rule, fault=False):
        self.staged = list(slots)
        self.staged_fault = fault
        self.bank = len(slots)
        self.last_rule = rule

    def edge0(self, inputs):
        """One edge 0. Returns the rule that acted, or None."""
        running = inputs.run == RUN_REGULATE
        add_flag, drop_flag = self.flags(inputs)
        healthy = self.healthy(inputs)
        active = self.mask
        idle = healthy & ~active
        dvid_start = inputs.dvid_up and not self.dvid_flag
        self.dvid_flag = inputs.dvid_up
        if dvid_start:
            self.request = True
        rotation_due = self.rotate_timer + 1 >= inputs.rotate_limit
        add_wanted = (add_flag or self.count == 0) and self.count < bin(healthy).count("1")
        drop_wanted = drop_flag and self.count > 1
        rule = None
        presented = False
        swapped = False
        faulted = active & ~healthy

        # a set that waits for its put-off bank switch
        if self.staged is not None and inputs.bank_hold:
            staged = mask_of(self.staged)
            if (staged & ~healthy
                    or not self.staged_fault and faulted
                    or not self.staged_fault and staged != healthy and (inputs.tre_active or self.request)):
                self.staged = None
                self.staged_fault = False
                self.bank = self.count
                rule = "withdraw"

        if self.staged is not None:
            if not inputs.bank_hold:
                self.slots = self.staged
                self.staged = None
                self.staged_fault = False
                self.bank = self.count
                presented = True
                rule = "present"
        elif not inputs.manage or not running:
            target = phases_of(healthy, self.phases)
            if target != self.slots:
                self._stage(target, "fixed", bool(faulted))
                rule = "fixed"
        elif faulted and idle:
            leaving = phases_of(faulted, self.phases)[0]
            entering = phases_of(idle, self.phases)[0]
            self._swap(leaving, entering)
            swapped = True
            rule = "replace"
        elif faulted:
            self._stage(phases_of(active & healthy, self.phases), "fault drop", True)
            rule = "fault drop"
        elif self.request:
            self.request = False
            if healthy != active:
                self._stage(phases_of(healthy, self.phases), "all-in")
            rule = "all-in"
        elif not inputs.tre_active and self.dwell >= inputs.dwell and add_wanted:
            entering = phases_of(idle, self.phases)[0]
            self._stage(phases_of(active | 1 << entering, self.phases), "add")
            rule = "add"
        elif not inputs.tre_active and self.dwell >= inputs.dwell and drop_wanted:
            leaving = self.slots[self.count - 1]
            self._stage(phases_of(active & ~(1 << leaving), self.phases), "drop")
            rule = "drop"
        elif (not inputs.tre_active and rotation_due and inputs.manage and inputs.rotate
              and self.dwell >= rotation_wait(inputs.period) and not add_wanted and not drop_wanted):
            rule = "rotate"
            if self.count >= 1 and idle:
                order = [(self.pointer + 1 + step) % self.phases for step in range(self.phases)]
                leaving = next(phase for phase in order if active >> phase & 1)
                after = [(leaving + 1 + step) % self.phases for step in range(self.phases)]
                entering = next(phase for phase in after if idle >> phase & 1)
                self._swap(leaving, entering)
                swapped = True
                self.pointer = leaving

        if not inputs.manage or not running:
            self.request = False
        if presented or swapped or not running:
            self.dwell = 0
        else:
            self.dwell = min(self.dwell + 1, 65535)
        if not inputs.manage or not inputs.rotate or not running or rule == "rotate":
            self.rotate_timer = 0
        else:
            self.rotate_timer = min(self.rotate_timer + 1, 65535)
        return rule

    def filter(self, itot, shift):
        """Edges 1 and 2 of an update, with Itot as loaded at its edge 0."""
        difference = (itot << 15) - self.state
        self.state = self.state + (difference >> shift)

    def all_in_request(self):
        self.request = True

    def offsets(self, period):
        period = effective_period(period)
        count = self.count
        if count == 0:
            return {}
        return {phase: (slot * period * offset_fraction(count)) >> 16 for slot, phase in enumerate(self.slots)}


# transient engine

TRE_SAMPLES_MAX = 256


def tre_reciprocal(count):
    if count == 0:
        return 0
    return (2 * 65536 + count) // (2 * count)


def tre_gain(cfg):
    """TRE_CFG.GAIN, preset gain in 1/256 duty LSB per total current code."""
    register = MAP.by_name["TRE_CFG"]
    if any(item.name == "GAIN" for item in register.fields):
        return cfg.get("TRE_CFG", "GAIN")
    return cfg.word("TRE_CFG") >> 24 & 0xFF


class TransientEngine:
    """Detection, override span, hand-back and preset, stepped once per
    update at its edge 1 with the edges of edge 0 known, so the override's
    clock span follows the specification's timing."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.e1 = 0
        self.e2 = 0
        self.armed = {"on": True, "off": True}
        self.ramp = False
        self.kind = None
        self.first_clock = None
        self.last_clock = None
        self.start_update = None
        self.itot_start = 0
        self.total = 0
        self.samples = 0
        self.handback_due = False
        self.blank = 0
        self.gain = 0
        self.events = []

    def abort(self, run_at, edge):
        """Ends the override at the first of its clocks before the given edge
        in which run_at(clock) is not REGULATE, so that it is low from the
        clock after. Without a per-clock run state the abort is seen only at
        the edge 1 of a held update."""
        if self.first_clock is None:
            return
        for clock in range(self.first_clock, min(self.last_clock, edge - 1) + 1):
            if run_at(clock) != RUN_REGULATE:
                self.last_clock = clock
                return

    def active_in(self, clock):
        """tre_active in the given clock, the one between edge clock and edge
        clock + 1."""
        if self.first_clock is None:
            return False
        return self.first_clock <= clock <= self.last_clock

    def sample_edge0(self, edge):
        """Sampled in the adc_upd clock before edge 0 of an update: the hold
        and the hand-back. Returns (hold, handback)."""
        hold = self.active_in(edge - 1)
        handback = self.handback_due and not hold
        return hold, handback

    def edge1(self, update, edge, e, itot, cfg, run, hold, handback, integ_before, up=False):
        """Edge 1 of update `update` whose edge 0 is `edge`, with hold and
        handback as sample_edge0 gave them and up the phase manager's DVID flag
        as loaded at that edge 0. Returns the integrator preset on the hand-back
        update, else None."""
        preset = None
        lag = cfg.get("TRE_APPLY", "LAG") if up or self.ramp else 0
        inside = {"on": e <= cfg.get("TRE_EXIT", "APPLY"), "off": -e <= cfg.get("TRE_EXIT", "RELEASE")}
        started = None
        if handback:
            count = min(self.samples, TRE_SAMPLES_MAX)
            average = (self.total * tre_reciprocal(count)) >> 16
            preset = saturate(integ_before + ((average * self.gain) << 8), 36)
            self.events.append(("handback", update, edge, self.kind, self.samples, self.total, preset))
            self.handback_due = False
            self.first_clock = None
            self.last_clock = None
            self.kind = None
            self.blank = cfg.get("TRE_CFG", "BLANK")
        elif hold:
            self.gain = tre_gain(cfg)
            if self.samples < TRE_SAMPLES_MAX:
                self.total += itot - self.itot_start
                self.samples += 1
            if self.last_clock > edge:
                if run != RUN_REGULATE or not cfg.get("TRE_CFG", "EN") or inside[self.kind]:
                    self.last_clock = edge
        elif self.blank:
            self.blank -= 1
        elif run == RUN_REGULATE and cfg.get("TRE_CFG", "EN"):
            kind = self._detect(e, cfg, lag)
            started = kind
            if kind is not None:
                self.kind = kind
                self.first_clock = edge + 1
                self.last_clock = edge + self.limit(cfg)
                self.start_update = update
                self.itot_start = itot
                self.total = 0
                self.samples = 0
                self.handback_due = True
                self.gain = tre_gain(cfg)
                self.events.append(("start", update, edge, kind))
        for direction in self.armed:
            if started == direction:
                self.armed[direction] = False
            elif inside[direction]:
                self.armed[direction] = True
        self.ramp = up or (self.ramp and not inside["on"])
        self.e2 = self.e1
        self.e1 = e
        return preset

    def limit(self, cfg):
        name = "APPLY" if self.kind == "on" else "RELEASE"
        return max(cfg.get("TRE_TIME", name), 1)

    def _detect(self, e, cfg, lag=0):
        apply_level = e > cfg.get("TRE_APPLY", "LEVEL") + lag
        release_level = -e > cfg.get("TRE_RELEASE", "LEVEL")
        apply_slope = e - self.e2 > cfg.get("TRE_APPLY", "SLOPE")
        release_slope = self.e2 - e > cfg.get("TRE_RELEASE", "SLOPE")
        if apply_level and self.armed["on"]:
            return "on"
        if release_level and self.armed["off"]:
            return "off"
        if apply_slope and not release_level:
            return "on"
        if release_slope and not apply_level:
            return "off"
        return None


# current balance

BAL_RECIPROCAL = [0] + [-(-65536 // n) for n in range(1, 9)]
BAL_LIMIT_MAX = 61


class Balance:
    """Per-phase trim from two first-order sections of the latest current
    samples, proportional plus integral, and the trimmed command of each
    phase."""

    def __init__(self, phases=8):
        self.phases = phases
        self.f1 = [0] * phases
        self.f2 = [0] * phases
        self.stored = [0] * phases
        self.integral = [0] * phases
        self.sampled = [False] * phases

    def limit(self, cfg):
        return min(cfg.get("BAL", "LIMIT"), BAL_LIMIT_MAX)

    def enabled(self, cfg):
        return bool(cfg.get("PHASE_CFG", "BALANCE"))

    def update(self, samples, mask, count, cfg):
        """Edges 1 to 7 of one update: filters, average and stored trims."""
        active = [bool(mask >> k & 1) for k in range(self.phases)]
        for k in range(self.phases):
            if not active[k]:
                self.f1[k] = 0
                self.f2[k] = 0
                self.sampled[k] = False
                continue
            x = samples[k] if self.sampled[k] else 0
            self.f1[k] = self.f1[k] + (x << 4) - (self.f1[k] >> 4)
            self.f2[k] = self.f2[k] + (self.f1[k] >> 4) - (self.f2[k] >> 4)
        reciprocal = BAL_RECIPROCAL[count] if 0 <= count < len(BAL_RECIPROCAL) else 0
        average = (sum(self.f2) * reciprocal) >> 16
        gain = cfg.get("BAL", "GAIN")
        integral_gain = cfg.get("BAL", "IGAIN")
        half = 1 << (gain - 1) if gain else 0
        limit = self.limit(cfg)
        for k in range(self.phases):
            if not (active[k] and self.enabled(cfg)):
                self.stored[k] = 0
                self.integral[k] = 0
                continue
            error = average + half - self.f2[k]
            total = (error >> gain) + (self.integral[k] >> 8)
            self.stored[k] = clamp(total, -limit, limit)
            if integral_gain == 0:
                self.integral[k] = 0
            elif not ((total >= limit and error > 0) or (total <= -limit and error < 0)):
                self.integral[k] = clamp(self.integral[k] + (error >> integral_gain), -256 * limit, 256 * limit)
        return list(self.stored)

    def sample(self, phase, mask):
        if mask >> phase & 1:
            self.sampled[phase] = True

    @staticmethod
    def end_flag(code, cfg):
        """Cycle-by-cycle end flag of a phase whose latest sample is code: above
        OCP_PHASE.CBC, both signed. Phase OCP uses OCP_PHASE.LIMIT instead."""
        return signed(code, 10) > signed(cfg.get("OCP_PHASE", "CBC"), 10)

    @staticmethod
    def off_flag(code, cfg):
        """Tri-state flag: below -OCP_NEG, or below DE with diode emulation on."""
        code = signed(code, 10)
        diode = bool(cfg.get("PHASE_CFG", "DIODE")) and code < signed(cfg.get("DE", "DE"), 10)
        return code < -cfg.get("OCP_NEG", "OCP_NEG") or diode

    def trimmed(self, command, mask, cfg):
        """The command of every phase as loaded at the edge after the command
        strobe, from the trims stored by the previous update."""
        limit = self.limit(cfg)
        duties = []
        for k in range(self.phases):
            trim = 0
            if mask >> k & 1 and self.enabled(cfg):
                trim = clamp(self.stored[k], -limit, limit)
            duties.append(min(65535, (command * (1024 + trim)) >> 10))
        return duties


# adc checks

ADC_NAMES = ("ERR", "VOUT", "VIN", "IPH", "TEMP")
RANGE_LIMITS = {"VOUT": (0, 4095), "VIN": (0, 1023), "TEMP": (0, 1023), "IPH": (-512, 511)}


def effective_count(value, minimum):
    return max(value, minimum)


class AdcChecks:
    """Timeouts, tags, cross-check, repetition, rail and range, from starts and
    valid strobes at clock edges."""

    def __init__(self):
        self.outstanding = {name: [] for name in ADC_NAMES}
        self.previous = {}
        self.repeats = {}
        self.tag_mismatches = 0
        self.xchk_fails = 0
        self.warn_events = 0
        self.tag_warnings = 0
        self.causes = 0
        # current-tag match: learnt latency, the two candidate ages, the
        # start edges of the charged starts, and the samples since reset
        self.latency = None
        self.candidate = None
        self.younger = None
        self.charged = set()
        self.held = False
        self.phase_mismatches = {}
        self.current_samples = 0
        self.first_answered = None
        self.last_rule = None
        self.last_answered = None
        self.last_mismatches = 0

    def timeout_limit(self, cfg):
        return max(cfg.get("ADC_CFG", "TIMEOUT"), 2)

    def start(self, adc, edge, phase=0):
        self.outstanding[adc].append((edge, phase))

    def expire(self, edge, cfg):
        """Causes raised at this edge by starts whose timeout completed at the
        edge before (TIMEOUT clocks after the start edge, with no strobe by
        then). The expired start is dropped, so a late code is ignored. A
        charged current start leaves with no cause."""
        limit = self.timeout_limit(cfg)
        causes = 0
        for adc in ADC_NAMES:
            queue = self.outstanding[adc]
            while queue and edge - queue[0][0] > limit:
                start, _ = queue.pop(0)
                if adc == "IPH" and start in self.charged:
                    self.charged.discard(start)
                    continue
                causes |= 1 << CAUSE_BITS[f"{adc}_TMO"]
        self.causes |= causes
        return causes

    def valid(self, adc, edge, code, cfg, tag=None):
        """A valid strobe sampled at this edge. Returns (accepted, warn bits, causes)."""
        queue = self.outstanding[adc]
        if not queue:
            return False, 0, 0
        if adc == "IPH":
            return self._current_valid(edge, code, cfg, tag)
        _, phase = queue.pop(0)
        return self._accepted(adc, phase, code, cfg, 0, 0)

    def _current_match(self, edge, tag):
        """The rule that matches a current sample: (rule, index of the start it
        answers or charges, age used for the learnt latency)."""
        queue = self.outstanding["IPH"]
        answerable = [index for index, (start, _) in enumerate(queue) if edge > start]
        repeat = (self.current_samples == 1 and self.first_answered is not None
                  and tag == self.first_answered[1])
        repeat_age = edge - self.first_answered[0] if repeat else None

        timed = None
        if self.latency is not None:
            timed = next((index for index in answerable if edge - queue[index][0] == self.latency), None)
        if timed is not None:
            if queue[timed][1] == tag:
                uncharged = [index for index in range(timed) if queue[index][0] not in self.charged]
                late = next((index for index in uncharged if queue[index][1] == tag), None)
                if late is not None and any(queue[index][1] != tag for index in uncharged):
                    return "older", late, edge - queue[late][0]
                if late is not None and not self.held:
                    return "held", late, edge - queue[late][0]
                return "timed", timed, self.latency
            older = next((index for index in range(timed) if queue[index][1] == tag), None)
            if older is not None:
                return "older", older, edge - queue[older][0]
            if repeat:
                return "repeat", None, repeat_age
            return "wrong", timed, None

        if self.current_samples == 0:
            for index in answerable[:2]:
                if queue[index][1] == tag:
                    return "first", index, edge - queue[index][0]
            return "miss", None, None

        candidates = [index for index in answerable if queue[index][1] == tag]
        match = next((index for index in candidates if queue[index][0] not in self.charged),
                     candidates[0] if candidates else None)
        if match is not None:
            return "untimed", match, edge - queue[match][0]
        if repeat:
            return "repeat", None, repeat_age
        return "miss", None, None

    def _current_valid(self, edge, code, cfg, tag):
        """Matches a current sample as in "Current-tag match": timed at the
        learnt latency, then the first sample after reset, then untimed by tag,
        with the repeat rule for the second sample after a first one that
        answered the second start. Returns (accepted, warn bits, causes)."""
        queue = self.outstanding["IPH"]
        limit = effective_count(cfg.get("ADC_CFG", "TAG_LIMIT"), 1)
        rule, index, age = self._current_match(edge, tag)
        self.last_rule = rule
        self.last_answered = None
        mismatches = 0
        by_phase = {}
        accepted = rule not in ("wrong", "miss")

        if index is not None and accepted:
            for start, phase in queue[:index]:
                if start in self.charged:
                    self.charged.discard(start)
                else:
                    mismatches += 1
                    by_phase[phase] = by_phase.get(phase, 0) + 1
            answered = queue[index][0]
            self.charged.discard(answered)
            self.last_answered = answered
            if self.current_samples == 0 and index == 1:
                self.first_answered = queue[index]
            del queue[:index + 1]
        elif rule == "wrong":
            self.charged.add(queue[index][0])
            mismatches = 1
            by_phase[queue[index][1]] = 1
        elif rule == "miss":
            uncharged = next(((start, phase) for start, phase in queue if start not in self.charged), None)
            if uncharged is not None:
                self.charged.add(uncharged[0])
                by_phase[uncharged[1]] = 1
            mismatches = 1
        self.held = rule == "held"

        # learnt latency and candidates
        if rule == "timed" or rule == "miss":
            self.candidate = None
            self.younger = None
        elif rule in ("older", "held", "repeat"):
            took = self.candidate == age
            if took:
                self.latency = age
            self.candidate = None if took or age == self.latency else age
            self.younger = None
        elif rule in ("first", "untimed"):
            self.latency = age
            self.candidate = None
            self.younger = None
        elif rule == "wrong":
            timed_start = queue[index][0]
            younger = next((edge - start for start, phase in queue
                            if timed_start < start < edge and phase == tag), None)
            took = younger is not None and self.younger == younger
            if took:
                self.latency = younger
            self.candidate = None
            self.younger = None if took else younger
        self.current_samples += 1
        self.last_mismatches = mismatches

        warn = 0
        causes = 0
        if mismatches:
            warn |= 1 << WARN_BITS["TAG"]
            self.tag_warnings += 1
            self.tag_mismatches += mismatches
            for phase, count in by_phase.items():
                self.phase_mismatches[phase] = self.phase_mismatches.get(phase, 0) + count
            if self.tag_mismatches >= limit or max(self.phase_mismatches.values(), default=0) >= limit:
                causes |= 1 << CAUSE_BITS["TAG"]
                self.tag_mismatches = 0
                self.phase_mismatches = {}
        self.warn_events |= warn
        self.causes |= causes
        if not accepted:
            return False, warn, causes
        self.tag_mismatches = 0
        self.phase_mismatches.pop(tag, None)
        return self._accepted("IPH", tag, code, cfg, warn, causes)

    def _accepted(self, adc, phase, code, cfg, warn, causes):
        key = (adc, phase) if adc == "IPH" else adc
        if self.previous.get(key) == code:
            self.repeats[key] = self.repeats.get(key, 0) + 1
        else:
            self.repeats[key] = 0
        self.previous[key] = code
        repeat_limit = cfg.get("ADC_REPEAT", "ADC_REPEAT")
        if repeat_limit and self.repeats[key] == repeat_limit:
            warn |= 1 << WARN_BITS[f"{adc}_REPEAT"]
        if adc == "ERR" and code in (ERR_MAX, ERR_MIN):
            warn |= 1 << WARN_BITS["ERR_RAIL"]
        if adc in RANGE_LIMITS and code in RANGE_LIMITS[adc]:
            warn |= 1 << WARN_BITS["RANGE"]
        self.warn_events |= warn
        return True, warn, causes

    def cross_check(self, e, vout, dac, cfg, regulate, timed_out=False):
        """One frame's check. Returns the cause bit when the fail count is
        reached. The count is cleared outside REGULATE; a frame with e at a
        rail or with a timed-out conversion is not checked."""
        if not regulate:
            self.xchk_fails = 0
            return 0
        if timed_out or e in (ERR_MAX, ERR_MIN):
            return 0
        tolerance = cfg.get("ADC_CFG", "XCHK_TOL")
        if abs(5 * e - 2 * (dac - vout)) > 5 * tolerance:
            self.xchk_fails += 1
            if self.xchk_fails >= effective_count(cfg.get("ADC_CFG", "XCHK_COUNT"), 1):
                self.causes |= 1 << CAUSE_BITS["XCHECK"]
                self.xchk_fails = 0
                return 1 << CAUSE_BITS["XCHECK"]
        else:
            self.xchk_fails = 0
        return 0

    def clear_causes(self):
        self.causes = 0


# protection and sequencing

class Protection:
    """Fault detection counts, latches, clear rules, UVLO, power good and the
    run-state sequencer, advanced one sample or event at a time."""

    def __init__(self, phases=8):
        self.phases = phases
        self.run = RUN_OFF
        self.faults = 0
        self.phase_faults = 0
        self.warn = 0
        self.uvlo = True
        self.pgood = False
        self.discharge = False
        self.discharge_off = 0
        self.ov_count = 0
        self.uv_count = 0
        self.ocp_count = 0
        self.phase_counts = [0] * phases
        self.ot_count = 0
        self.uvlo_count = 0
        self.pg_count = 0
        self.hiccup_count = 0
        self.latest_iph = [0] * phases
        # PHASE_CFG.MANAGE as applied
        self.managed = False

    def kill_mask(self):
        return KILL_MASK | (0 if self.managed else 1 << FAULT_BITS["PHASE_OCP"])

    @property
    def shutdown(self):
        return bool(self.faults & self.kill_mask())

    def _latch(self, name, cfg):
        self.faults |= 1 << FAULT_BITS[name]
        if (1 << FAULT_BITS[name]) & self.kill_mask():
            self.pgood = False
            self.pg_count = 0
            mode = cfg.word("FAULT_MODE")
            if name in HICCUP_MODE_BITS and mode >> HICCUP_MODE_BITS[name] & 1:
                self.run = RUN_HICCUP
            else:
                self.run = RUN_FAULT
            if name == "OVP":
                self.discharge = True
            else:
                self.discharge = False
        return name

    def on_vout(self, code, dac, cfg):
        """A Vout sample. Returns the name of a fault it latched, or None."""
        latched = None
        if self.run in RUNNING:
            if code > cfg.get("OV", "LIMIT"):
                self.ov_count += 1
                if self.ov_count >= effective_count(cfg.get("OV", "COUNT"), 1):
                    latched = self._latch("OVP", cfg)
            else:
                self.ov_count = 0
        else:
            self.ov_count = 0
        if self.run == RUN_REGULATE:
            if code < cfg.get("UV", "LIMIT"):
                self.uv_count += 1
                if self.uv_count >= effective_count(cfg.get("UV", "COUNT"), 2) and latched is None:
                    latched = self._latch("UVP", cfg)
            else:
                self.uv_count = 0
        else:
            self.uv_count = 0
        if self.discharge and code < cfg.get("OV_END", "OV_END"):
            self.discharge = False
        if latched == "OVP" and code < cfg.get("OV_END", "OV_END"):
            self.discharge = False
        if self.run == RUN_REGULATE and latched is None:
            if abs(code - dac) <= cfg.get("PGOOD", "WINDOW"):
                self.pg_count += 1
                if self.pg_count >= max(cfg.get("PGOOD", "DELAY"), 1):
                    self.pgood = True
            else:
                self.pg_count = 0
                self.pgood = False
        else:
            self.pg_count = 0
            self.pgood = False
        return latched

    def on_vin(self, code, cfg):
        count = effective_count(cfg.get("UVLO", "COUNT"), 2)
        if not self.uvlo:
            if code < cfg.get("UVLO", "OFF"):
                self.uvlo_count += 1
                if self.uvlo_count >= count:
                    self.uvlo = True
                    self.uvlo_count = 0
                    self.warn |= 1 << WARN_BITS["UVLO"]
                    if self.run in RUNNING:
                        self.run = RUN_OFF
                        self.pgood = False
            else:
                self.uvlo_count = 0
        else:
            if code > cfg.get("UVLO", "ON"):
                self.uvlo_count += 1
                if self.uvlo_count >= count:
                    self.uvlo = False
                    self.uvlo_count = 0
            else:
                self.uvlo_count = 0
        return self.uvlo

    def on_temp(self, code, cfg):
        if code > cfg.get("OT", "WARN"):
            self.warn |= 1 << WARN_BITS["OT"]
        if code > cfg.get("OT", "LIMIT"):
            self.ot_count += 1
            if self.ot_count >= effective_count(cfg.get("OT", "COUNT"), 2):
                return self._latch("OT", cfg)
        else:
            self.ot_count = 0
        return None

    def on_iph(self, phase, code, cfg):
        """A current sample of one phase; returns 'PHASE_OCP' when it removes the phase."""
        self.latest_iph[phase] = code
        # the negative-limit state follows every sample, also outside a discharge
        negative = cfg.get("OCP_NEG", "OCP_NEG")
        if code < -negative:
            self.discharge_off |= 1 << phase
        elif code > (-negative) // 2:
            self.discharge_off &= ~(1 << phase)
        if self.run in RUNNING and not self.phase_faults >> phase & 1:
            if code > cfg.get("OCP_PHASE", "LIMIT"):
                self.phase_counts[phase] += 1
                if self.phase_counts[phase] >= effective_count(cfg.get("OCP_PHASE", "COUNT"), 1):
                    self.phase_faults |= 1 << phase
                    self.phase_counts[phase] = 0
                    self.managed = bool(cfg.get("PHASE_CFG", "MANAGE"))
                    if not self.managed:
                        self._latch("PHASE_OCP", cfg)
                    return "PHASE_OCP"
            else:
                self.phase_counts[phase] = 0
        else:
            self.phase_counts[phase] = 0
        return None

    def on_update(self, itot, cfg, installed):
        """Per-update checks: total OCP and the no-phase shutdown."""
        latched = None
        if self.run in RUNNING:
            if itot > cfg.get("OCP", "LIMIT"):
                self.ocp_count += 1
                if self.ocp_count >= effective_count(cfg.get("OCP", "COUNT"), 1):
                    latched = self._latch("OCP", cfg)
            else:
                self.ocp_count = 0
            if installed & ~self.phase_faults & ((1 << self.phases) - 1) == 0 and latched is None:
                latched = self._latch("NO_PHASE", cfg)
        else:
            self.ocp_count = 0
        return latched

    def adc_fault(self, cfg):
        return self._latch("ADC", cfg)

    def clear(self, bits, phase_bits, enable):
        """A write of ones to FAULT and PHASE_FAULT."""
        allowed = bits if not enable else bits & ~SHUTDOWN_MASK
        self.faults &= ~allowed
        if not enable:
            self.phase_faults &= ~phase_bits
        if not self.faults >> FAULT_BITS["OVP"] & 1:
            self.discharge = False
        return allowed

    def sequence(self, enable, ref_at_target, ref_at_zero):
        """One evaluation of the run-state transitions that are not fault latches."""
        run = self.run
        if run == RUN_FAULT and not self.shutdown:
            run = RUN_OFF
        elif run == RUN_OFF and enable and not self.uvlo and not self.shutdown:
            run = RUN_SOFT_START
        elif run in (RUN_SOFT_START, RUN_REGULATE) and not enable:
            run = RUN_SOFT_STOP
        elif run == RUN_SOFT_START and ref_at_target:
            run = RUN_REGULATE
        elif run == RUN_SOFT_STOP and ref_at_zero:
            run = RUN_OFF
        if run != RUN_REGULATE:
            self.pgood = False
            self.pg_count = 0
        self.run = run
        return run

    def pwm_enable_mask(self, active_mask):
        """Phases whose stage stays enabled while the rail is killed."""
        if self.discharge:
            return active_mask & ~self.discharge_off
        return 0


# bits of prot_warn
PROT_WARN_OT = 0
PROT_WARN_UVLO = 1
PROT_WARN_RESTART = 2


class ProtectionEdges:
    """Protection and sequencing edge by edge, with the detection of
    Protection and the hiccup rules of supervisor_model.Hiccup on one set of
    FAULT bits. The moves that need the reference (soft start done, the stop
    on enable low and the end of soft stop) and the start from OFF are taken
    from the caller through follow(), which refuses those the rules forbid."""

    def __init__(self, cfg, phases=8):
        self.phases = phases
        self.prot = Protection(phases)
        self.hiccup = None
        self.set_config(cfg)
        self.previous_run = RUN_OFF
        self.temp_above_warn = False
        self.warn_pulse = 0

    def set_config(self, cfg):
        """A new applied set. Counts, bits and the hiccup wait carry over."""
        self.cfg = cfg
        old = self.hiccup
        hiccup = supervisor_model.Hiccup(cfg.word("FAULT_MODE"), cfg.get("HICCUP", "WAIT"),
                                         cfg.get("HICCUP", "RETRIES"), cfg.get("OV", "LIMIT"), cfg.get("OT", "LIMIT"))
        if old is None:
            hiccup.run = RUN_OFF
        else:
            for name in ("run", "faults", "count", "strobes", "vout_low", "temp_low", "restarts"):
                setattr(hiccup, name, getattr(old, name))
        self.hiccup = hiccup

    @property
    def run(self):
        return self.hiccup.run

    @property
    def faults(self):
        return self.hiccup.faults

    @property
    def phase_faults(self):
        return self.prot.phase_faults

    @property
    def count(self):
        return self.hiccup.count

    @property
    def fault_n(self):
        """fault_n_o, loaded at the same edge as FAULT."""
        return self.hiccup.faults == 0

    @property
    def shutdown(self):
        return bool(self.faults & self.prot.kill_mask())

    def may_start(self, enable):
        return self.run == RUN_OFF and enable and not self.prot.uvlo and not self.shutdown

    def edge(self, judged=None, registered=None, clears=(), enable=False, strobe=False, installed=0xFF):
        """One clock edge. judged holds the samples registered at the edge
        before, which a detection judges here: "vout" (code, DAC code), "vin",
        "temp", "currents" [(phase, code)], "itot" at edge 3 of an update and
        "adc" for an ADC fault. registered holds the Vout and temperature
        samples that this edge registers, which count for the hiccup wait
        from the next clock. clears holds (FAULT bits, PHASE_FAULT bits,
        enable in the clock of the write) for writes that act here. enable
        and strobe are as held in the clock before. Returns the FAULT and
        PHASE_FAULT bits that went from 0 to 1, and leaves the prot_warn
        pulses of the edge in warn_pulse."""
        judged = judged or {}
        registered = registered or {}
        cfg = self.cfg
        hiccup = self.hiccup
        prot = self.prot
        run_before = hiccup.run
        faults_before = hiccup.faults
        phases_before = prot.phase_faults

        # counts are held at zero in every clock in which their fault is not armed
        if run_before not in RUNNING:
            prot.ov_count = 0
            prot.ocp_count = 0
            prot.phase_counts = [0] * self.phases
        if run_before != RUN_REGULATE:
            prot.uv_count = 0

        restarts_before = hiccup.restarts

        # end of the hiccup wait, judged in the clock before
        hiccup.clock(strobe=strobe, vout=registered.get("vout"), temp=registered.get("temp"),
                     enable=enable, uvlo=prot.uvlo)

        # clears act before the latches, so a bit set again at its clear stays set
        for bits, phase_bits, clear_enable in clears:
            if clear_enable:
                hiccup.faults &= ~(bits & ~SHUTDOWN_MASK)
                hiccup._decide()
            else:
                hiccup.clear(bits, False)
                prot.phase_faults &= ~phase_bits

        # detection, armed by the run state before this edge
        latched = []
        prot.faults = hiccup.faults
        uvlo_before = prot.uvlo
        if "vout" in judged:
            prot.run = run_before
            code, dac = judged["vout"]
            latched.append(prot.on_vout(code, dac, cfg))
            # power good counts a sample only with REGULATE on both sides of its sampling edge
            if self.previous_run != RUN_REGULATE:
                prot.pg_count = 0
                prot.pgood = False
        if "vin" in judged:
            prot.run = run_before
            prot.on_vin(judged["vin"], cfg)
        if "temp" in judged:
            latched.append(prot.on_temp(judged["temp"], cfg))
        for phase, code in judged.get("currents", ()):
            prot.run = run_before
            latched.append(prot.on_iph(phase, code, cfg))
        if "itot" in judged:
            prot.run = run_before
            latched.append(prot.on_update(judged["itot"], cfg, installed))
        if judged.get("adc"):
            latched.append("ADC")
        for name in latched:
            if name is not None and (name != "PHASE_OCP" or not prot.managed):
                hiccup.trip(name)

        # UVLO stops a running rail at once
        if prot.uvlo and not uvlo_before and hiccup.run in RUNNING:
            hiccup.run = RUN_OFF

        # warning pulses: temperature crossing above OT.WARN, UVLO set, restart
        self.warn_pulse = 0
        if "temp" in judged:
            above = judged["temp"] > cfg.get("OT", "WARN")
            if above and not self.temp_above_warn:
                self.warn_pulse |= 1 << PROT_WARN_OT
            self.temp_above_warn = above
        if prot.uvlo and not uvlo_before:
            self.warn_pulse |= 1 << PROT_WARN_UVLO
        if hiccup.restarts > restarts_before:
            self.warn_pulse |= 1 << PROT_WARN_RESTART
        if not hiccup.faults >> FAULT_BITS["OVP"] & 1:
            prot.discharge = False
        if hiccup.run != RUN_REGULATE:
            prot.pgood = False
            prot.pg_count = 0
        prot.faults = hiccup.faults
        prot.run = hiccup.run
        self.previous_run = run_before
        return hiccup.faults & ~faults_before, prot.phase_faults & ~phases_before

    def follow(self, seen, enable):
        """Takes a move of the sequencer that the model leaves open. Returns
        False when the rules do not allow it."""
        run = self.run
        allowed = (run in RUNNING and seen in RUNNING) or (run == RUN_SOFT_STOP and seen == RUN_OFF) or \
            (seen == RUN_SOFT_START and self.may_start(enable))
        if allowed and seen != run:
            self.hiccup.run = seen
            self.prot.run = seen
            if seen != RUN_REGULATE:
                self.prot.pgood = False
                self.prot.pg_count = 0
        return allowed or seen == run

    def pwm_enable_mask(self, active_mask):
        return self.prot.pwm_enable_mask(active_mask)


# register file

class RegisterFile:
    """APB view: shadow, active and applied sets, commit, W1C and PSLVERR rules."""

    def __init__(self, phases=8, has_rpr=True, has_tre=True):
        self.phases = phases
        self.has_rpr = has_rpr
        self.has_tre = has_tre
        self.map = regmap.RegMap(phases, has_rpr, has_tre)
        self.registers = self.map.spec
        self.committed = {address: register for address, register in self.registers.items()
                          if register.group in ("committed", "bank")}
        self.names = {register.name: address for address, register in self.committed.items()}
        self.reset()

    def reset(self):
        self.shadow = {address: self._reset_value(register) for address, register in self.committed.items()}
        self.active = dict(self.shadow)
        self.applied_words = dict(self.shadow)
        self.pending = False
        self.go_request = False
        self.waiting = False
        self.ctrl = 0
        self.irq_fault_en = 0
        self.irq_warn_en = 0
        self.tlm_window = MAP.get("TLM_CTRL", "WINDOW", MAP.reset("TLM_CTRL"))
        self.shadow_coef = {}
        self._derive_shadow_coefficients()
        self.bank_select = 0
        self.applied_bank = {word: self.active[self.map.bank_addr(0, word)] for word in BANK_WORDS}
        self.applied = self._view(self.applied_words, self.bank_select)
        self.parity_error = False
        self.refused = []
        self.differing = []

    def _reset_value(self, register):
        """Registers of a unit that the build leaves out read 0."""
        if register.name.startswith("RPR_") and not self.has_rpr:
            return 0
        if register.name.startswith("TRE_") and not self.has_tre:
            return 0
        return register.reset

    def _derive_shadow_coefficients(self):
        for bank in range(regmap.BANK_SETS):
            for word in regmap.SHADOW_WORDS:
                main = self.active[self.map.bank_addr(bank, word)]
                self.shadow_coef[self.map.shadow_coef_addr(bank, word)] = regmap.shadow_word(main)

    def _view(self, words, bank):
        named = {}
        for address, register in self.committed.items():
            if register.group == "committed":
                named[register.name] = words[address]
        for word in BANK_WORDS:
            named[word] = words[self.map.bank_addr(bank, word)]
        return Config(named)

    def shadow_value(self, name):
        return self.shadow[self.names[name]]

    def active_config(self, bank):
        return self._view(self.active, bank)

    # the two reset domains
    def core_reset(self):
        self.reset()

    # the update boundary
    def edge0(self, bank, hold=False):
        """Applied registers load from the active set as it stood before this
        edge, the bank words from the set selected at edge 1 of the last
        update, then a pending commit lands. While a transient override is
        seen at this edge the commit waits, and a bank change does not.
        Returns True when a commit landed."""
        self.applied_words = dict(self.active)
        self.bank_select = bank
        self.applied_bank = {word: self.active[self.map.bank_addr(bank, word)] for word in BANK_WORDS}
        named = {register.name: self.active[address] for address, register in self.committed.items()
                 if register.group == "committed"}
        named.update(self.applied_bank)
        self.applied = Config(named)
        landed = False
        if commit_lands(self.pending, hold):
            self.pending = False
            self.waiting = False
            reason = self.refusal()
            if reason is not None:
                # refused: nothing loads, and the shadow set reads the active set again
                self.refused.append(reason)
                self.parity_error = False
                self.shadow = dict(self.active)
                return False
            self.active = dict(self.shadow)
            self._derive_shadow_coefficients()
            landed = True
        return landed

    def refusal(self):
        """Why the pending commit is refused at its landing edge, or None:
        minimum times that do not fit in the period, or a shadow word whose
        parity an upset has broken (parity_error, set by the test)."""
        if supervisor_model.min_times_exceed(self.shadow[self.names["PWM_PERIOD"]], self.shadow[self.names["PWM_MIN"]]):
            return "minimum times"
        if self.parity_error:
            return "parity"
        return None

    def set_differs(self, number, edge):
        """True when the copies of set number (1 + bank for a bank) differ at
        the given edge, from the (set, first edge, repair edge) entries in
        differing that a test gives for its copy upsets."""
        return any(entry == number and first <= edge < repair for entry, first, repair in self.differing)

    def end_differing(self, edge):
        """A commit landing at the given edge loads both copies of every set."""
        self.differing = [(number, first, min(repair, edge) if first <= edge else repair)
                          for number, first, repair in self.differing]

    def scrub_restart(self, number, edge):
        """An edge 2 that puts off the switch to a set restarts the scrub pass at
        its first word, so copies that differ at that edge are rewritten after
        the words of the set and three clocks, and the edge after the rewrite
        sees them agree. An upset that comes later is left to the given
        repair edge."""
        words = len(BANK_WORDS) + (len(regmap.SHADOW_WORDS) if self.has_rpr else 0)
        rewrite = edge + words + 3
        self.differing = [(entry, first, min(repair, rewrite + 1) if entry == number and first <= edge else repair)
                          for entry, first, repair in self.differing]

    def next_bank(self, bank):
        """The bank words that the next edge 0 loads from the selected set."""
        return Coefficients({word: self.active[self.map.bank_addr(bank, word)] for word in BANK_WORDS})

    def is_shadow(self, address):
        return address in self.committed

    def decode_error(self, address):
        return address & 3 != 0 or address not in self.registers

    def write_allowed(self, address):
        """False where a write of a mapped address answers with PSLVERR: any
        write in the committed range while a commit is pending. A commit that
        lands at the same edge is still pending here."""
        return not (self.pending and supervisor_model.in_config_space(address))

    def shadow_write(self, address, data):
        register = self.committed[address]
        if register.name.startswith(("RPR_",)) and not self.has_rpr:
            return
        if register.name.startswith(("TRE_",)) and not self.has_tre:
            return
        self.shadow[address] = data & register.mask
        self.waiting = True

    def go(self):
        """A commit request; it becomes pending after the edge of its write."""
        if not self.pending:
            self.go_request = True

    def end_edge(self):
        if self.go_request:
            self.pending = True
            self.go_request = False


def phases_to_bank(count):
    return max(count, 1) - 1


# the derated set that the lock selects
LOCK_SET = 8


def commit_lands(pending, hold):
    """A pending commit lands at edge 0 unless a transient override is seen there."""
    return bool(pending) and not hold


def next_selection(lock, bank, applied_set, landed):
    """The set that edge 1 selects for the next edge 0 (the derated set in
    lock, else the bank of the phase count) and whether the next update
    starts from the continuity recompute."""
    selected = LOCK_SET if lock else bank
    return selected, selected != applied_set or landed


# the controller

class Controller:
    """Transaction-level model of evr_top, advanced per update for the loop and
    per sample or APB transfer for everything else."""

    # run state per clock, run_at(clock), for the abort of a transient
    # override in any clock; None leaves the abort to the updates
    run_at = None

    # the compensator's text keeps the recompute as the writer during a
    # transient hold, and the transient engine's text ranks the hold above it.
    # They differ only when a bank change is announced during an override.
    hold_outranks_recompute = False

    def __init__(self, phases=8, has_rpr=True, has_tre=True, shadow=False):
        self.phases = phases
        self.shadow = rpr_model.ShadowModel() if shadow and has_rpr else None
        self.regs = RegisterFile(phases, has_rpr, has_tre)
        self.pid = Compensator()
        self.guard = WindupGuard()
        self.ref = Reference()
        self.phmgr = PhaseManager(phases)
        self.prot = Protection(phases)
        self.adc = AdcChecks()
        self.balance = Balance(phases)
        self.reset()

    def reset(self):
        self.regs.reset()
        self.pid.reset()
        self.guard.reset()
        self.guard_flags = GuardFlags()
        self.marked = False
        self.ref = Reference()
        self.phmgr = PhaseManager(self.phases)
        self.prot = Protection(self.phases)
        self.adc = AdcChecks()
        self.balance = Balance(self.phases)
        self.phase_duty = [0] * self.phases
        self.factor = FF_ONE
        self.vin_code = 0
        self.vin_at_edge0 = None
        self.itot = 0
        self.updates = 0
        self.latest = {"ERR": 0, "VOUT": 0, "VIN": 0, "TEMP": 0, "REF": 0, "IOUT": 0, "DAC": 0, "DUTY": 0}
        self.timeline = {}
        self.iph = [0] * self.phases
        self.duty = 0
        self.en_pin = False
        self.tre = TransientEngine()
        self.recompute_pending = False
        self.next_set = 0
        self.bank_hold = False
        self.held_set = None
        self.landed_since = False
        if self.shadow is not None:
            self.shadow.reset()
        self.vote = None
        self.voted = 0
        self.deposits = {}
        self.capture_flips = {}
        self.state_errors = set()
        self.main_rollback = False
        self.phase_fault_edges = {}
        self.phase_rule = None
        self.writer = None
        self.hold = False
        self.landed = False

    @property
    def enable(self):
        return bool(self.regs.ctrl & 1) and self.en_pin

    def sum_itot(self):
        total = sum(self.iph[k] for k in range(self.phases) if self.phmgr.mask >> k & 1)
        return saturate(total, 13)

    def phase_faults_at(self, edge):
        """PHASE_FAULT as held in the clock before the given edge."""
        if edge is None:
            return self.prot.phase_faults
        mask = 0
        for phase, latched in self.phase_fault_edges.items():
            if latched < edge and self.prot.phase_faults >> phase & 1:
                mask |= 1 << phase
        return mask

    def on_phase_current(self, phase, code, edge, run):
        """A current sample registered at the given edge, judged by the phase
        OCP at the next one."""
        self.prot.run = run
        if self.prot.on_iph(phase, code, self.regs.applied) == "PHASE_OCP":
            self.phase_fault_edges[phase] = edge + 1

    def update(self, e, run_before, run_compute=None, edge=None):
        """One update from its error code. run_before is the run state before
        edge 0 (it steps the reference), run_compute the one the integrator
        sees (both are sampled at edge 0). Itot loads at edge 0 from the samples
        held before it over the phases active before it. With the edge of edge
        0 given, the live registers follow the pipeline: ERR, REF and IOUT at
        edge 0, DAC at edge 2 and DUTY once the command strobe has been
        registered. Returns the duty word.

        The bank words load from the set selected at edge 1 of the previous
        update, and the integrator writer and the transient hold are decided
        from what was held before this edge 0."""
        if run_compute is None:
            run_compute = run_before
        if edge is None:
            edge = FRAME * (self.updates + 1)
            timed = False
        else:
            timed = True
        # an upset that the test has made in the main's error capture after
        # this edge 0, which the main compensator reads and the transient
        # engine outvotes with the two channel captures
        flip = self.capture_flips.pop(edge, 0) if timed else 0
        main_e = signed((e & ERROR_MASK) ^ flip, ERROR_WIDTH)
        tre_e = error_majority(main_e, e, e) if self.regs.has_rpr else main_e
        # an upset that the test has made in the model's state before this edge 0
        deposit = self.deposits.pop(edge, None)
        if deposit is not None:
            deposit(self)
        self.itot = self.sum_itot()
        hold, handback = (False, False)
        if self.regs.has_tre:
            if self.run_at is not None and timed:
                self.tre.abort(self.run_at, edge)
            hold, handback = self.tre.sample_edge0(edge)
        cfg_before = self.regs.applied
        selected = self.next_set
        inputs = PhaseInputs(cfg_before, run_before, self.phase_faults_at(edge), hold, self.ref.value,
                             self.bank_hold)
        self.phase_rule = self.phmgr.edge0(inputs)
        # windup guard flags from the reference before it moves
        self.guard_flags = GuardFlags.sampled(run_before == RUN_REGULATE, self.ref.value,
                                              cfg_before.get("VID", "VID"), cfg_before.word("DVID_SLEW"), handback)
        self.ref.step(run_before, cfg_before.get("VID", "VID"), cfg_before.word("DVID_SLEW"),
                      cfg_before.word("SS_SLEW"), cfg_before.word("SD_SLEW"))
        landed = self.regs.edge0(selected, hold)
        self.landed = landed
        cfg = self.regs.applied
        if self.vin_at_edge0 is not None:
            self.factor = ff_factor(self.vin_at_edge0, cfg.get("FF", "VIN_NOM"), cfg.get("FF", "EN"))
        self.vin_at_edge0 = self.vin_code
        self.ref.load_dac(self.itot, cfg.get("LOADLINE", "LOADLINE"), run_before)

        # integrator writer
        preset = None
        if self.regs.has_tre:
            events = len(self.tre.events)
            preset = self.tre.edge1(self.updates, edge, tre_e, self.itot, cfg, run_compute, hold, handback,
                                    self.pid.integ, self.phmgr.dvid_flag)
            started = self.tre.events[events:]
            if started and started[0][0] == "start" and started[0][3] == "on":
                self.phmgr.all_in_request()
        base = None
        self.writer = "accumulate"
        lock_before = self.shadow is not None and self.shadow.lock and not landed
        # an upset of the main's own rollback request takes the stored
        # rollback values, which every edge 0 clears, and the channels take
        # nothing
        main_rollback = self.main_rollback
        self.main_rollback = False
        if run_compute not in RUNNING:
            self.writer = "start"
        elif self.shadow is not None and self.shadow.rollback_pending:
            # the rollback replaces D[n-1] and e[n-1] with the integrator base
            base = self.shadow.rollback_integ
            self.pid.dstate = self.shadow.rollback_dstate
            self.pid.e_prev = self.shadow.rollback_err
            self.guard.word = self.shadow.rollback_guard
            self.writer = "rollback"
        elif main_rollback:
            base = 0
            self.pid.dstate = 0
            self.pid.e_prev = 0
            self.guard.word = 0
            self.writer = "rollback"
        elif preset is not None:
            base = preset
            self.writer = "hand-back"
        elif self.recompute_pending and not (hold and self.hold_outranks_recompute):
            base = self.pid.recompute
            self.writer = "recompute"
        self.hold = hold
        self.marked = self.guard.step(main_e, self.guard_flags)
        duty = self.pid.update(main_e, cfg.bank(), self.factor, cfg.dmin, cfg.dmax, run_compute in RUNNING,
                               cfg.integ_start, base, hold, self.marked)
        self.phmgr.filter(self.itot, cfg.get("PH_FILTER", "PH_FILTER"))

        # continuity recompute for the next edge 0. A set whose copies differ
        # at edge 2 is not switched to, and the next words stay the applied ones
        self.landed_since = self.landed_since or landed
        selected, recompute = next_selection(lock_before, phases_to_bank(self.phmgr.bank), self.regs.bank_select,
                                             self.landed_since)
        if landed:
            self.regs.end_differing(edge)
        held_set = self.held_set
        self.bank_hold = False
        self.held_set = None
        if self.regs.set_differs(1 + selected, edge + 2):
            self.bank_hold = selected != self.regs.bank_select
            if self.bank_hold:
                self.held_set = selected
            if self.bank_hold and held_set != selected:
                self.regs.scrub_restart(1 + selected, edge + 2)
            self.next_set = self.regs.bank_select
            self.recompute_pending = False
        else:
            self.next_set = selected
            self.recompute_pending = recompute
            self.landed_since = False
        next_words = self.regs.next_bank(self.next_set)
        self.pid.continuity(main_e, next_words)

        # the shadow of the same update and its vote
        self.voted = duty
        if self.shadow is not None:
            self.vote = self.shadow.update(e, rpr_model.ShadowConfig.from_applied(cfg), rpr_model.UpdateInputs(
                running=run_compute in RUNNING, vin=self.vin_at_edge0, hold=hold, handback=preset,
                regulate=self.guard_flags.regulate, ramp_up=self.guard_flags.ramp_up,
                ramp_down=self.guard_flags.ramp_down, main_guard=self.guard.word,
                recompute=self.recompute_pending, next_kp=rpr_model.shadow_pair(next_words.kp),
                next_imax=next_words.imax, next_imin=next_words.imin, commit=landed, main_duty=duty,
                main_integ=self.pid.integ, main_dstate=self.pid.dstate, state_err=edge in self.state_errors))
            self.voted = self.vote.duty

        self.updates += 1
        if not timed:
            self.latest["ERR"] = e
            self.latest["REF"] = self.ref.value
            self.latest["IOUT"] = self.itot
            self.latest["DAC"] = self.ref.dac
            self.latest["DUTY"] = duty
        else:
            self.set_live("ERR", e, edge)
            self.set_live("REF", self.ref.value, edge)
            self.set_live("TIMESTAMP", self.updates, edge)
            self.set_live("IOUT", self.itot, edge)
            self.set_live("DAC", self.ref.dac, edge + 2)
            self.set_live("DUTY", duty, edge + DUTY_REGISTER_EDGE)
        self.duty = duty
        self.phase_duty = self.balance.trimmed(self.voted, self.phmgr.mask, cfg)
        return duty

    def balance_update(self):
        """The balance stage of the last update, from the samples held at its
        edge 1; call before any sample registered after edge 0 is given."""
        cfg = self.regs.applied
        return self.balance.update(self.iph, self.phmgr.mask, self.phmgr.count, cfg)

    def set_live(self, key, value, edge):
        self.timeline.setdefault(key, []).append((edge, value))

    def live(self, key, edge=None):
        """Value of a live register as read by a transfer that completes at the
        given edge: the last change at an earlier edge."""
        if edge is None or key not in self.timeline:
            return self.latest.get(key, 0)
        value = 0
        for when, item in self.timeline[key]:
            if when >= edge:
                break
            value = item
        return value

    def live_ambiguous(self, key, edge):
        """True where the specification leaves the edge of a change open by one."""
        if key != "DUTY":
            return False
        return any(when == edge or when == edge + 1 for when, _ in self.timeline.get("DUTY", []))

    def vin_sample(self, code, edge=None):
        self.vin_code = code
        self.latest["VIN"] = code
        if edge is not None:
            self.set_live("VIN", code, edge)

    def sample(self, key, code, edge=None):
        """A captured Vout, temperature or phase-current code (key VOUT, TEMP
        or IPHk)."""
        if key.startswith("IPH"):
            self.iph[int(key[3:])] = code
            self.balance.sample(int(key[3:]), self.phmgr.mask)
        self.latest[key] = code
        if edge is not None:
            self.set_live(key, code, edge)

    # apb

    def status_word(self):
        m = MAP
        word = 0
        word = m.put("STATUS", "RUN", self.prot.run, word)
        word = m.put("STATUS", "PGOOD", int(self.prot.pgood), word)
        word = m.put("STATUS", "ENABLE", int(self.enable), word)
        word = m.put("STATUS", "UVLO", int(self.prot.uvlo), word)
        word = m.put("STATUS", "PENDING", int(self.regs.pending), word)
        word = m.put("STATUS", "DISCHARGE", int(self.prot.discharge), word)
        word = m.put("STATUS", "COUNT", self.phmgr.count, word)
        word = m.put("STATUS", "MASK", self.phmgr.mask, word)
        return word

    def warn_word(self):
        return self.prot.warn

    def read_value(self, address, edge=None):
        """Expected read data of a mapped, aligned address, or None where the
        model does not track the value."""
        regs = self.regs
        register = regs.registers[address]
        name = register.name
        if regs.is_shadow(address):
            return regs.shadow[address]
        if register.group == "shadow":
            return regs.shadow_coef[address] if regs.has_rpr else 0
        if name in ("ERR", "IOUT"):
            return self.live(name, edge) & 0xFFFFFFFF
        if name in ("VOUT", "VIN", "TEMP", "DAC", "DUTY", "REF", "TIMESTAMP"):
            return self.live(name, edge)
        if name.startswith("IPH"):
            return self.live(name, edge) & 0xFFFFFFFF
        fixed = {
            "ID": register.reset,
            "BUILD": register.reset,
            "CTRL": regs.ctrl,
            "COMMIT": int(regs.pending),
            "IRQ_FAULT_EN": regs.irq_fault_en,
            "IRQ_WARN_EN": regs.irq_warn_en,
            "FAULT": self.prot.faults,
            "PHASE_FAULT": self.prot.phase_faults,
            "ADC_CAUSE": self.adc.causes,
            "HICCUP_COUNT": self.prot.hiccup_count,
            "TLM_CTRL": self.regs.tlm_window,
        }
        if name == "STATUS":
            return self.status_word()
        if name == "WARN":
            return self.warn_word()
        return fixed.get(name)

    def apb(self, write, address, data=0, edge=None):
        """One transfer whose access phase ends at an edge with both resets
        released, evaluated before any edge-0 work of that edge. Returns
        (prdata or None, pslverr) and applies the write."""
        regs = self.regs
        if regs.decode_error(address):
            return 0, True
        if not write:
            return self.read_value(address, edge), False
        if not regs.write_allowed(address):
            return 0, True
        register = regs.registers[address]
        name = register.name
        if regs.is_shadow(address):
            regs.shadow_write(address, data)
        elif name == "CTRL":
            regs.ctrl = data & register.mask
        elif name == "COMMIT":
            if data & 1:
                regs.go()
        elif name == "IRQ_FAULT_EN":
            regs.irq_fault_en = data & register.mask
        elif name == "IRQ_WARN_EN":
            regs.irq_warn_en = data & register.mask
        elif name == "TLM_CTRL":
            regs.tlm_window = data & MAP.by_name["TLM_CTRL"].field("WINDOW").mask
        elif name == "FAULT":
            cleared = self.prot.clear(data & register.mask, 0, self.enable)
            if cleared >> FAULT_BITS["ADC"] & 1:
                self.adc.clear_causes()
        elif name == "PHASE_FAULT":
            self.prot.clear(0, data & register.mask, self.enable)
        elif name == "WARN":
            self.prot.warn &= ~(data & register.mask)
        return None, False

    def end_edge(self):
        self.regs.end_edge()

    def transfer(self, write, address, data=0):
        """A transfer at an edge with no other event."""
        result = self.apb(write, address, data)
        self.end_edge()
        return result

    def irq(self):
        return bool(self.prot.faults & self.regs.irq_fault_en) or bool(self.warn_word() & self.regs.irq_warn_en)
