"""Bit-exact model of the main compensator, one call per update."""

from dataclasses import dataclass, field

RECIP_VMIN = 64
RECIP_SPACING = 16
RECIP_KNOTS = 61
FF_ONE = 1 << 14
FF_MAX = (1 << 16) - 1


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return min(max(value, low), high)


def clamp(value, low, high):
    """min(max(value, low), high): gives high when low > high."""
    return min(max(value, low), high)


def recip_knot(j):
    divisor = RECIP_VMIN + RECIP_SPACING * j
    # floor(2^24 / divisor + 1/2)
    return (2 * (1 << 24) + divisor) // (2 * divisor)


RECIP_TABLE = [recip_knot(j) for j in range(RECIP_KNOTS)]


def recip(vin_code):
    v = max(vin_code, RECIP_VMIN)
    j = (v - RECIP_VMIN) >> 4
    t = (v - RECIP_VMIN) & 15
    return RECIP_TABLE[j] - (((RECIP_TABLE[j] - RECIP_TABLE[j + 1]) * t) >> 4)


def ff_factor(vin_code, vin_nom):
    return min((vin_nom * recip(vin_code)) >> 10, FF_MAX)


@dataclass
class PidConfig:
    """Applied settings of one update, as raw field values."""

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
        return to_signed(getattr(self, name), width)


@dataclass
class NextBank:
    """cfg_next_kp, cfg_next_imax and cfg_next_imin as held during a frame."""

    kp: int = 0
    imax: int = 0
    imin: int = 0


@dataclass
class Writers:
    """Writer inputs held in the clock of the update strobe."""

    hold: bool = False
    handback: int = None
    recompute: bool = False


@dataclass
class PidResult:
    duty: int
    integ: int
    dstate: int
    u: int
    uc: int
    ui: int
    saterr: int
    factor: int
    duty_raw: int
    writer: str = "accumulate"
    recompute: int = 0
    restored: int = None
    clamps: set = field(default_factory=set)


class PidModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.integ = 0
        self.dstate = 0
        self.saterr = 0
        self.err_prev = 0
        self.vin_prev = None
        self.rollback = None
        self.recompute = 0

    def request_rollback(self, value, dstate=0, err=0):
        """A pulse on rpr_rollback with its integrator, derivative state and
        previous error: the latest request before an edge 0 wins."""
        self.rollback = (to_signed(value, 36), to_signed(dstate, 34), to_signed(err, 9))

    def update(self, err, run, vin_code, cfg, writers=None, next_bank=None):
        """Run update n with error err, the run flag and the Vin code held at
        its edge 0, under the applied settings cfg of that update. writers
        holds the writer inputs of edge 0, next_bank the cfg_next values
        presented during the frame, from which R[n] is formed."""
        writers = writers or Writers()
        next_bank = next_bank or NextBank()
        kp = cfg.signed("kp")
        ki = cfg.signed("ki")
        kd = cfg.signed("kd")
        alpha = cfg.signed("alpha")
        kaw = cfg.signed("kaw")
        imax = cfg.signed("imax") << 16
        imin = cfg.signed("imin") << 16
        umax = cfg.umax << 16
        umin = cfg.umin << 16
        clamps = set()

        # the first writer that applies supplies the base; a rollback also
        # replaces D[n-1] and e[n-1]
        rollback, self.rollback = self.rollback, None
        restored = None
        if run and rollback is not None:
            _, self.dstate, self.err_prev = rollback
            restored = self.dstate

        de = err - self.err_prev
        self.err_prev = err

        p = (kp * err) << 10

        if not run:
            writer = "start"
        elif rollback is not None:
            writer, base = "rollback", rollback[0]
        elif writers.handback is not None:
            writer, base = "handback", to_signed(writers.handback, 36)
        elif writers.recompute:
            writer, base = "recompute", self.recompute
        else:
            writer, base = "accumulate", self.integ
        aw_input = self.saterr if writer == "accumulate" else 0

        if run and writers.hold:
            integ = clamp(base, imin, imax)
            if integ != base:
                clamps.add("integ")
            dstate = self.dstate
            clamps.add("hold")
        elif run:
            integ_sum = base + ((ki * err) << 2) + ((kaw * aw_input) << 2)
            integ = clamp(integ_sum, imin, imax)
            if integ != integ_sum:
                clamps.add("integ")
            d_sum = ((alpha * self.dstate) >> 17) + ((kd * de) << 10)
            dstate = sat(d_sum, 34)
            if dstate != d_sum:
                clamps.add("dstate")
        else:
            start = cfg.signed("integ_start") << 16
            integ = clamp(start, imin, imax)
            if integ != start:
                clamps.add("start")
            dstate = 0

        u = p + integ + dstate
        uc = clamp(u, umin, umax)
        if uc != u:
            clamps.add("u")
        # the anti-windup takes the clamp error of P + I, without D
        v = p + integ
        saterr = sat((clamp(v, umin, umax) - v) >> 16, 18) if run else 0
        # two fraction bits of the clamped sum reach the feed-forward multiply
        ui = uc >> 16
        ui_frac = uc >> 14

        # the factor of update n comes from the Vin code of update n-1
        if cfg.ff_en and self.vin_prev is not None:
            factor = ff_factor(self.vin_prev, cfg.vin_nom)
        else:
            factor = FF_ONE
        self.vin_prev = vin_code

        duty_raw = (ui_frac * factor) >> 16
        duty = clamp(duty_raw, cfg.dmin, cfg.dmax)
        if duty != duty_raw:
            clamps.add("duty")

        # continuity recompute with the values that the next edge 0 loads
        next_kp = to_signed(next_bank.kp, 18)
        next_imax = to_signed(next_bank.imax, 18) << 16
        next_imin = to_signed(next_bank.imin, 18) << 16
        self.recompute = clamp(clamp(v, umin, umax) - ((next_kp * err) << 10), next_imin, next_imax)

        self.integ = integ
        self.dstate = dstate
        self.saterr = saterr
        return PidResult(
            writer=writer,
            recompute=self.recompute,
            restored=restored,
            duty=duty,
            integ=integ,
            dstate=dstate,
            u=u,
            uc=uc,
            ui=ui,
            saterr=saterr,
            factor=factor,
            duty_raw=duty_raw,
            clamps=clamps,
        )
