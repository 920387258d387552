"""Reduced-precision shadow: the lower and upper channels, the bounds, the
voter with its counts, rollback and lock, one call per update."""

from dataclasses import dataclass, field, replace

from windup_guard import GuardFlags, WindupGuard, majority

COEF_W = 10
INTEG_W = 20
DSTATE_LIMIT = 1 << 17
SATERR_W = 18
BOUND_W = 18
MAIN_FRACTION = 16
MAIN_DSTATE_W = 34
REJECT_RUN_MAX = 511
ROLLBACK_COUNT_MAX = 2
VIOLATION_LIMIT = 3
FF_ONE = 1 << 14
FF_MAX = (1 << 16) - 1
RECIP_VMIN = 64
RECIP_ENTRIES = 61
KI_SHIFT = 6
KI_SHIFT_MARKED = 9
COEFFICIENTS = ("kp", "ki", "kd", "alpha", "kaw")


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, width):
    return min(max(value, -(1 << (width - 1))), (1 << (width - 1)) - 1)


def clamp(value, low, high):
    """min(max(value, low), high): crossed limits give the upper one."""
    return min(max(value, low), high)


def floor_shift(value, bits):
    return value >> bits


def ceil_shift(value, bits):
    return -((-value) >> bits)


def shadow_pair(value):
    """floor(K / 256) and ceil(K / 256) of a signed 18-bit coefficient, the
    upper one held at 511."""
    lower = value >> 8
    upper = min(-((-value) >> 8), (1 << (COEF_W - 1)) - 1)
    return lower, upper


def _recip_entry(j):
    divisor = RECIP_VMIN + 16 * j
    return (2 * (1 << 24) + divisor) // (2 * divisor)


RECIP_TABLE = [_recip_entry(j) for j in range(RECIP_ENTRIES)]


def reciprocal(vin_code):
    v = max(vin_code, RECIP_VMIN)
    j = (v - RECIP_VMIN) >> 4
    t = (v - RECIP_VMIN) & 15
    return RECIP_TABLE[j] - (((RECIP_TABLE[j] - RECIP_TABLE[j + 1]) * t) >> 4)


@dataclass
class ShadowConfig:
    """Applied settings of one update as the shadow sees them. Coefficient
    pairs are (lower, upper) words, limits are signed integers."""

    kp: tuple = (0, 0)
    ki: tuple = (0, 0)
    kd: tuple = (0, 0)
    alpha: tuple = (0, 0)
    kaw: tuple = (0, 0)
    imax: int = 0
    imin: int = 0
    integ_start: int = 0
    umax: int = 0
    umin: int = 0
    dmax: int = 0
    dmin: int = 0
    vin_nom: int = 0
    ff_en: int = 0
    guard: int = 0
    width: int = 0
    fine: int = 0
    reject: int = 0
    relock: int = 0
    enable: int = 1

    @classmethod
    def from_applied(cls, config):
        """Shadow settings from the applied configuration of the top-level
        model (its bank view and its global fields)."""
        bank = config.bank()
        pairs = {name: shadow_pair(getattr(bank, name)) for name in COEFFICIENTS}
        return cls(
            **pairs,
            imax=bank.imax,
            imin=bank.imin,
            integ_start=config.integ_start,
            umax=bank.umax,
            umin=bank.umin,
            dmax=config.dmax,
            dmin=config.dmin,
            vin_nom=config.get("FF", "VIN_NOM"),
            ff_en=config.get("FF", "EN"),
            guard=config.get("RPR_GUARD", "GUARD"),
            width=config.get("RPR_GUARD", "WIDTH"),
            fine=config.get("RPR_CFG", "FINE"),
            reject=config.get("RPR_CFG", "REJECT"),
            relock=config.get("RPR_CFG", "RELOCK"),
            enable=config.get("RPR_CFG", "EN"),
        )

    @classmethod
    def from_main(cls, main, **rpr):
        """Shadow settings from main coefficients K (18-bit signed), as the
        commit derives them, with the limits as they are."""
        pairs = {name: shadow_pair(getattr(main, name)) for name in COEFFICIENTS}
        limits = {name: getattr(main, name) for name in ("imax", "imin", "integ_start", "umax", "umin", "dmax", "dmin")}
        return cls(**pairs, **limits, **rpr)


@dataclass
class UpdateInputs:
    """Inputs of one update besides the error and the settings."""

    running: bool = True
    vin: int = 0
    hold: bool = False
    handback: int = None
    recompute: bool = False
    next_kp: tuple = (0, 0)
    next_imax: int = 0
    next_imin: int = 0
    commit: bool = False
    main_duty: int = 0
    main_integ: int = 0
    main_dstate: int = 0
    state_err: bool = False
    regulate: bool = False
    ramp_up: bool = False
    ramp_down: bool = False
    main_guard: int = 0


@dataclass
class Channel:
    integ: int = 0
    dstate: int = 0
    saterr: int = 0
    err_prev: int = 0


@dataclass
class ChannelResult:
    p: int
    integ: int
    dstate: int
    u: int
    uc: int
    duty: int
    recompute: int
    held: bool = False


@dataclass
class VoteResult:
    duty: int
    lower: ChannelResult
    upper: ChannelResult
    bound_lo: int
    bound_up: int
    mid: int
    inverted: bool
    wide: bool
    case: str
    violation: bool = False
    reject: bool = False
    rollback: bool = False
    rollback_evt: bool = False
    lock_evt: bool = False
    stop: bool = False
    lock: bool = False
    rollback_integ: int = 0
    rollback_dstate: int = 0
    rollback_err: int = 0
    rollback_guard: int = 0
    held: bool = False
    state_ok: bool = True
    agree: bool = True
    repair: bool = False
    factor: int = FF_ONE
    event: str = "accumulate"
    hold: bool = False
    reanchor: str = None
    counts: dict = field(default_factory=dict)


class ShadowModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.channels = {"lo": Channel(), "up": Channel()}
        self.guards = {"lo": WindupGuard(), "up": WindupGuard()}
        self.marks = {"lo": False, "up": False}
        self.recompute_value = {"lo": 0, "up": 0}
        self.recompute_pending = False
        self.rollback_pending = False
        self.rollback_integ = 0
        self.rollback_dstate = 0
        self.rollback_dmid = 0
        self.rollback_err = 0
        self.rollback_guard = 0
        self.exit_owed = False
        self.repair_pending = False
        self.vin_prev = None
        self.duty = 0
        self.lock = False
        self.violation_run = 0
        self.reject_run = 0
        self.rollback_count = 0
        self.relock_window = 0

    # arithmetic of one channel

    @staticmethod
    def pick(pair, channel, operand):
        lower, upper = pair
        if channel == "lo":
            return lower if operand >= 0 else upper
        return upper if operand >= 0 else lower

    @staticmethod
    def rnd(channel, value, bits):
        return floor_shift(value, bits) if channel == "lo" else ceil_shift(value, bits)

    def factor(self, cfg, vin):
        """f of this update from the Vin code of the previous one."""
        if cfg.ff_en and self.vin_prev is not None:
            value = min((cfg.vin_nom * reciprocal(self.vin_prev)) >> 10, FF_MAX)
        else:
            value = FF_ONE
        self.vin_prev = vin
        return value

    def _channel(self, name, err, cfg, base, windup, event, factor, hold, ki_shift=KI_SHIFT):
        state = self.channels[name]
        pick = self.pick
        rnd = self.rnd
        p = 4 * pick(cfg.kp, name, err) * err
        de = err - state.err_prev
        if event == "start":
            integ = clamp(cfg.integ_start, cfg.imin, cfg.imax)
            dstate = 0
        elif hold:
            integ = clamp(base, cfg.imin, cfg.imax)
            dstate = state.dstate
        else:
            alpha = pick(cfg.alpha, name, state.dstate)
            dstate = clamp(rnd(name, alpha * state.dstate, 9) + 4 * pick(cfg.kd, name, de) * de,
                           -DSTATE_LIMIT, DSTATE_LIMIT)
            integ = clamp(base + rnd(name, pick(cfg.ki, name, err) * err, ki_shift)
                          + rnd(name, pick(cfg.kaw, name, windup) * windup, 6), cfg.imin, cfg.imax)
        u = p + integ + dstate
        uc = clamp(u, cfg.umin, cfg.umax)
        raw = rnd(name, uc * factor, 14)
        duty = clamp(raw, cfg.dmin, cfg.dmax)
        # crossed limits count as held, whatever the value
        held = (u > cfg.umax or u < cfg.umin or cfg.umin > cfg.umax
                or raw > cfg.dmax or raw < cfg.dmin or cfg.dmin > cfg.dmax)
        return ChannelResult(p=p, integ=integ, dstate=dstate, u=u, uc=uc, duty=duty, recompute=0, held=held)

    def _event(self, inputs):
        if not inputs.running:
            return "start"
        if self.rollback_pending:
            return "rollback"
        if inputs.handback is not None:
            return "handback"
        if self.recompute_pending:
            return "recompute"
        return "accumulate"

    def _base(self, name, event, inputs):
        """Integrator base and anti-windup input. Like the main, a written
        base takes no saturation error, because that error belongs to a
        command formed from another integrator."""
        state = self.channels[name]
        if event == "rollback":
            return self.rollback_integ >> MAIN_FRACTION, 0
        if event == "handback":
            if name == "lo":
                return floor_shift(inputs.handback, MAIN_FRACTION), 0
            return min(ceil_shift(inputs.handback, MAIN_FRACTION), (1 << (INTEG_W - 1)) - 1), 0
        if event == "recompute":
            return self.recompute_value[name], 0
        return state.integ, state.saterr

    # one update

    def update(self, err, cfg, inputs):
        """Update n from edge 0 to edge 8, with the settings applied at its
        edge 0 and the main's command and state of the same update."""
        event = self._event(inputs)
        factor = self.factor(cfg, inputs.vin)
        self.rollback_pending = False
        if event == "rollback":
            # the derivative midpoint replaces both channels' state at edge 0
            for name in ("lo", "up"):
                self.channels[name].dstate = self.rollback_dmid
                self.guards[name].word = self.rollback_guard
        flags = GuardFlags(inputs.regulate, inputs.ramp_up, inputs.ramp_down, inputs.handback is not None)
        for name in ("lo", "up"):
            self.marks[name] = self.guards[name].step(err, flags)
        results = {}
        for name in ("lo", "up"):
            base, windup = self._base(name, event, inputs)
            shift = KI_SHIFT_MARKED if self.marks[name] else KI_SHIFT
            results[name] = self._channel(name, err, cfg, base, windup, event, factor, inputs.hold, shift)
        lower, upper = results["lo"], results["up"]

        # state written at edges 1 to 4
        for name, result in results.items():
            state = self.channels[name]
            state.err_prev = err
            state.integ = result.integ
            state.dstate = result.dstate
        # anti-windup from each channel's own integrator with the other
        # channel's P, because the main's takes the clamp error of P + I
        mixed = {"lo": upper.p + lower.integ, "up": lower.p + upper.integ}
        for name in ("lo", "up"):
            saterr = 0 if event == "start" else sat(clamp(mixed[name], cfg.umin, cfg.umax) - mixed[name], SATERR_W)
            self.channels[name].saterr = saterr

        # recompute for the next update, subtracted terms from the other channel
        self.recompute_pending = inputs.recompute
        p_next = {name: 4 * self.pick(inputs.next_kp, name, err) * err for name in ("lo", "up")}
        sums = {name: clamp(results[name].p + results[name].integ, cfg.umin, cfg.umax) for name in ("lo", "up")}
        self.recompute_value["lo"] = clamp(sums["lo"] - p_next["up"], inputs.next_imin, inputs.next_imax)
        self.recompute_value["up"] = clamp(sums["up"] - p_next["lo"], inputs.next_imin, inputs.next_imax)
        lower.recompute = self.recompute_value["lo"]
        upper.recompute = self.recompute_value["up"]

        # bounds at edge 6
        bound_lo = lower.duty - cfg.guard
        bound_up = upper.duty + cfg.guard
        mid = (lower.duty + upper.duty) >> 1
        inverted = bound_lo > bound_up
        # the width limit is given at the nominal Vin and grows with f below it
        limit = (cfg.width * max(factor, FF_ONE)) >> 14
        wide = bound_up - bound_lo > limit
        # a rollback outranks the recompute of the next update, so on an
        # announcing update it starts from the recompute midpoint instead
        if inputs.recompute:
            midpoint_integ = ((lower.recompute + upper.recompute) >> 1) << MAIN_FRACTION
        else:
            midpoint_integ = ((lower.integ + upper.integ) >> 1) << MAIN_FRACTION
        midpoint_dstate = (lower.dstate + upper.dstate) >> 1
        midpoint_err = self.channels["lo"].err_prev

        # while a command is held the main integrator and derivative state
        # are checked against the channel pairs, widened by the guard
        held = lower.held or upper.held
        state_ok = not held or self._state_within(lower, upper, inputs, cfg.guard)
        # agreement within the fine band: the command pair and the state
        # pairs of this update, before any re-anchor, widened by FINE
        agree = (lower.duty - cfg.fine <= inputs.main_duty <= upper.duty + cfg.fine
                 and self._state_within(lower, upper, inputs, cfg.fine))

        # lock exit at edge 1
        exiting = inputs.commit and self.lock
        if exiting:
            self.lock = False
            self.violation_run = 0
            self.reject_run = 0
            self.rollback_count = 0
            self.relock_window = 0

        result = VoteResult(duty=0, lower=lower, upper=upper, bound_lo=bound_lo, bound_up=bound_up, mid=mid,
                            inverted=inverted, wide=wide, case="", factor=factor, event=event,
                            hold=inputs.hold and event != "start", held=held, state_ok=state_ok, agree=agree)
        self._vote(result, cfg, inputs, (midpoint_integ, midpoint_dstate, midpoint_err), exiting)
        result.lock = self.lock
        result.rollback_integ = self.rollback_integ
        result.rollback_dstate = self.rollback_dstate
        result.rollback_err = self.rollback_err
        result.rollback_guard = self.rollback_guard
        result.counts = {
            "violation_run": self.violation_run,
            "reject_run": self.reject_run,
            "rollback_count": self.rollback_count,
            "relock_window": self.relock_window,
        }
        self._reanchor(result, cfg, inputs, err)
        return result

    @staticmethod
    def _state_within(lower, upper, inputs, margin):
        """Main I and D inside the channel state pairs widened by margin."""
        return ((lower.integ - margin) << MAIN_FRACTION <= inputs.main_integ <= (upper.integ + margin) << MAIN_FRACTION
                and (lower.dstate - margin) << MAIN_FRACTION <= inputs.main_dstate
                <= (upper.dstate + margin) << MAIN_FRACTION)

    def _vote(self, result, cfg, inputs, midpoint, exiting):
        m = inputs.main_duty
        # a state-error pulse of this update, or a repair left pending by a
        # rejected pair, is taken by this vote
        repair = inputs.state_err or self.repair_pending
        self.repair_pending = False
        if not cfg.enable:
            result.case = "disabled"
            result.duty = m
            self.lock = False
            self.violation_run = 0
            self.reject_run = 0
            self.rollback_count = 0
            self.relock_window = 0
            self.exit_owed = False
            self.duty = m
            result.reanchor = "both"
            return
        rejected = result.inverted or result.wide

        if self.lock:
            if rejected:
                result.case = "lock_reject"
                result.duty = self.duty
                result.reject = True
                farther = "up" if abs(result.upper.duty - self.duty) > abs(result.lower.duty - self.duty) else "lo"
                result.reanchor = farther
            else:
                result.case = "lock"
                result.duty = result.mid
            self._count_reject(result, cfg, rejected, locked=True)
            self.duty = result.duty
            return

        window_open = self.relock_window > 0
        inside = result.bound_lo <= m <= result.bound_up and result.state_ok
        if rejected:
            result.case = "reject"
            result.duty = m
            result.reject = True
            result.reanchor = "both"
            self.violation_run = 0
            self._step_window()
        elif inside:
            result.case = "inside"
            result.duty = m
            if result.agree:
                result.case = "close"
                result.reanchor = "both"
            self.violation_run = 0
            self._step_window()
        elif self.rollback_count == ROLLBACK_COUNT_MAX and window_open:
            result.case = "lock_entry"
            result.duty = result.mid
            result.violation = True
            result.lock_evt = True
            # the lock exit rolls the main back, so a repair is dropped
            repair = False
            self.lock = True
            self.violation_run = 0
            self.rollback_count = 0
            self.relock_window = 0
        else:
            result.case = "violation"
            result.duty = result.mid
            result.violation = True
            self.violation_run += 1
            if self.violation_run == VIOLATION_LIMIT:
                result.rollback = True
                result.rollback_evt = True
                self.violation_run = 0
                self.rollback_count = min(self.rollback_count + 1, ROLLBACK_COUNT_MAX)
                self.relock_window = cfg.relock
            else:
                self._step_window()
        self._count_reject(result, cfg, rejected, locked=False)
        # the exit rollback waits while the pair is rejected, because a
        # re-anchor on the same vote would part the main from the channels
        if exiting or self.exit_owed:
            if rejected:
                self.exit_owed = True
            else:
                self.exit_owed = False
                result.rollback = True
                result.reanchor = None
        # the repair joins a rollback of this vote or requests its own, with
        # one WARN.ROLLBACK, and waits past a rejected pair
        if repair:
            if rejected:
                self.repair_pending = True
            else:
                result.repair = True
                result.rollback = True
                result.rollback_evt = True
                result.reanchor = None
        if result.rollback:
            midpoint_integ, midpoint_dstate, midpoint_err = midpoint
            self.rollback_pending = True
            self.rollback_integ = midpoint_integ
            self.rollback_dmid = midpoint_dstate
            self.rollback_dstate = sat(midpoint_dstate << MAIN_FRACTION, MAIN_DSTATE_W)
            self.rollback_err = midpoint_err
            self.rollback_guard = majority(self.guards["lo"].word, self.guards["up"].word, inputs.main_guard)
        self.duty = result.duty

    def _step_window(self):
        if self.relock_window > 0:
            self.relock_window -= 1
        if self.relock_window == 0:
            self.rollback_count = 0

    def _count_reject(self, result, cfg, rejected, locked):
        if not rejected:
            self.reject_run = 0
            return
        self.reject_run = min(self.reject_run + 1, REJECT_RUN_MAX)
        if self.reject_run == cfg.reject + 1:
            if locked:
                result.stop = True
            else:
                result.lock_evt = True

    def _reanchor(self, result, cfg, inputs, err):
        """Edge 8: from the main state sampled at edge 4, where the main
        formed its sum, or in lock one channel from the other. Outside lock
        both channels take the main's guard word whatever the vote."""
        if not self.lock:
            for name in ("lo", "up"):
                self.guards[name].word = inputs.main_guard
        if result.reanchor is None:
            return
        lower = self.channels["lo"]
        upper = self.channels["up"]
        if result.reanchor == "both":
            lower.integ = clamp(floor_shift(inputs.main_integ, MAIN_FRACTION), cfg.imin, cfg.imax)
            upper.integ = clamp(ceil_shift(inputs.main_integ, MAIN_FRACTION), cfg.imin, cfg.imax)
            lower.dstate = floor_shift(inputs.main_dstate, MAIN_FRACTION)
            upper.dstate = ceil_shift(inputs.main_dstate, MAIN_FRACTION)
            # anti-windup from the anchored integrators with this update's P
            mixed = {"lo": result.upper.p + lower.integ, "up": result.lower.p + upper.integ}
            for name, state in (("lo", lower), ("up", upper)):
                if result.event == "start":
                    state.saterr = 0
                else:
                    state.saterr = sat(clamp(mixed[name], cfg.umin, cfg.umax) - mixed[name], SATERR_W)
            lower.err_prev = err
            upper.err_prev = err
            # the recompute value is formed again from the anchored integrators
            p_next = {name: 4 * self.pick(inputs.next_kp, name, err) * err for name in ("lo", "up")}
            sums = {"lo": clamp(result.lower.p + lower.integ, cfg.umin, cfg.umax),
                    "up": clamp(result.upper.p + upper.integ, cfg.umin, cfg.umax)}
            self.recompute_value["lo"] = clamp(sums["lo"] - p_next["up"], inputs.next_imin, inputs.next_imax)
            self.recompute_value["up"] = clamp(sums["up"] - p_next["lo"], inputs.next_imin, inputs.next_imax)
            return
        source = "lo" if result.reanchor == "up" else "up"
        self.channels[result.reanchor] = replace(self.channels[source])
        self.recompute_value[result.reanchor] = self.recompute_value[source]
        self.guards[result.reanchor].word = self.guards[source].word
