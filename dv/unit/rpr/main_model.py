"""The main compensator with its integrator writers, as the shadow bench drives it."""

from dataclasses import dataclass

from windup_guard import GuardFlags, WindupGuard

INTEG_W = 36
DSTATE_W = 34
SATERR_W = 18
COEF_W = 18
FF_ONE = 1 << 14


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, width):
    return min(max(value, -(1 << (width - 1))), (1 << (width - 1)) - 1)


def clamp(value, low, high):
    return min(max(value, low), high)


@dataclass
class MainConfig:
    """Applied main settings of one update, signed where the field is signed."""

    kp: int = 2162
    ki: int = 6683
    kd: int = 22954
    alpha: int = 125823
    kaw: int = 1638
    imax: int = 16000
    imin: int = 0
    umax: int = 26000
    umin: int = 0
    integ_start: int = 0
    dmin: int = 0
    dmax: int = 0xCB00


@dataclass
class MainInputs:
    """What evr_pid samples at edge 0 besides the error."""

    running: bool = True
    rollback: int = None
    rollback_dstate: int = 0
    rollback_err: int = 0
    handback: int = None
    recompute: bool = False
    hold: bool = False
    factor: int = FF_ONE
    ramp_up: bool = False
    ramp_down: bool = False


@dataclass
class MainResult:
    duty: int
    integ: int
    dstate: int
    saterr: int
    u: int
    uc: int
    writer: str


class MainCompensator:
    def __init__(self):
        self.reset()

    def reset(self):
        self.guard = WindupGuard()
        self.integ = 0
        self.dstate = 0
        self.saterr = 0
        self.err_prev = 0
        self.recompute_value = 0

    def update(self, err, cfg, inputs, next_kp=None, next_imax=None, next_imin=None):
        """Update n. next_* are the values that regs_recompute presents in
        this update's frame; R[n] is formed from them for update n + 1."""
        imax = cfg.imax << 16
        imin = cfg.imin << 16
        if inputs.running and inputs.rollback is not None:
            # a rollback replaces D[n-1] and e[n-1] along with the base
            self.dstate = inputs.rollback_dstate
            self.err_prev = inputs.rollback_err
        de = err - self.err_prev
        self.err_prev = err
        p = (cfg.kp * err) << 10
        flags = GuardFlags(inputs.ramp_up, inputs.ramp_down, inputs.handback is not None)
        marked = self.guard.step(err, inputs.running, flags)
        ki_step = (cfg.ki * err) >> 1 if marked else (cfg.ki * err) << 2

        if not inputs.running:
            writer = "start"
            integ = clamp(cfg.integ_start << 16, imin, imax)
            dstate = 0
        else:
            if inputs.rollback is not None:
                writer, base, windup = "rollback", inputs.rollback, 0
            elif inputs.handback is not None:
                writer, base, windup = "handback", inputs.handback, 0
            elif inputs.recompute:
                writer, base, windup = "recompute", self.recompute_value, 0
            else:
                writer, base, windup = "accumulate", self.integ, self.saterr
            if inputs.hold:
                integ = clamp(base, imin, imax)
                dstate = self.dstate
            else:
                integ = clamp(base + ki_step + ((cfg.kaw * windup) << 2), imin, imax)
                dstate = sat(((cfg.alpha * self.dstate) >> 17) + ((cfg.kd * de) << 10), DSTATE_W)

        u = p + integ + dstate
        uc = clamp(u, cfg.umin << 16, cfg.umax << 16)
        # the anti-windup takes the clamp error of P + I only
        v = p + integ
        saterr = sat((clamp(v, cfg.umin << 16, cfg.umax << 16) - v) >> 16, SATERR_W) if inputs.running else 0
        duty = clamp(((uc >> 14) * inputs.factor) >> 16, cfg.dmin, cfg.dmax)

        # the recompute leaves D out and takes the clamp of P + I
        vc = clamp(v, cfg.umin << 16, cfg.umax << 16)
        if next_kp is not None:
            self.recompute_value = clamp(vc - ((next_kp * err) << 10), next_imin << 16, next_imax << 16)
        else:
            self.recompute_value = clamp(vc - ((cfg.kp * err) << 10), imin, imax)

        self.integ = integ
        self.dstate = dstate
        self.saterr = saterr
        return MainResult(duty=duty, integ=integ, dstate=dstate, saterr=saterr, u=u, uc=uc, writer=writer)
