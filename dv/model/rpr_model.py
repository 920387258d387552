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
CHANNELS = ("lo", "up")
# a channel's own copies of its inputs, which a test can set apart from the
# other channel's for one update
COPIES = ("err", "err_kd", "vin", "running", "hold", "regulate", "ramp_up", "ramp_down", "handback", "err_vote")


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
    main_err: int = None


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
    copy_reject: bool = False
    stale: bool = False
    events: dict = field(default_factory=dict)
    ev: dict = field(default_factory=dict)
    ep: int = 0
    counts: dict = field(default_factory=dict)


class ShadowModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.channels = {"lo": Channel(), "up": Channel()}
        self.guards = {"lo": WindupGuard(), "up": WindupGuard()}
        self.marks = {"lo": False, "up": False}
        self.vins = {"lo": None, "up": None}
        self.vin_differs = False
        self.upsets = {"lo": {}, "up": {}}
        self.stale = False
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

    @property
    def vin_prev(self):
        return self.vins["lo"]

    def upset(self, channel, copy, value):
        """Set one copy of a channel ("err", "err_kd", "vin", "running",
        "hold", a guard flag or "err_vote") for the next update only, as a
        deposit between its edge 0 and the edge that reads it."""
        assert copy in COPIES, copy
        self.upsets[channel][copy] = value

    @staticmethod
    def factor_of(cfg, vin):
        """f of an update from the Vin code captured on the update before."""
        if cfg.ff_en and vin is not None:
            return min((cfg.vin_nom * reciprocal(vin)) >> 10, FF_MAX)
        return FF_ONE

    def _copies(self, err, inputs):
        common = {"err": err, "err_kd": err, "vin": inputs.vin, "running": inputs.running, "hold": inputs.hold,
                  "regulate": inputs.regulate, "ramp_up": inputs.ramp_up, "ramp_down": inputs.ramp_down,
                  "handback": inputs.handback is not None, "err_vote": None}
        copies = {name: {**common, **self.upsets[name]} for name in CHANNELS}
        self.upsets = {"lo": {}, "up": {}}
        return copies

    def _channel(self, name, err, cfg, base, windup, event, factor, hold, ki_shift=KI_SHIFT, err_kd=None):
        state = self.channels[name]
        pick = self.pick
        rnd = self.rnd
        p = 4 * pick(cfg.kp, name, err) * err
        de = (err if err_kd is None else err_kd) - state.err_prev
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

    def _event(self, inputs, running):
        if not running:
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
        copies = self._copies(err, inputs)
        main_err = err if inputs.main_err is None else inputs.main_err
        events = {name: self._event(inputs, copies[name]["running"]) for name in CHANNELS}
        event = events["lo"]
        factors = {name: self.factor_of(cfg, self.vins[name]) for name in CHANNELS}
        factor = min(factors.values())
        # the Vin copies read at edge 1 decide the pair of the next update
        vin_differs = self.vin_differs
        self.vin_differs = copies["lo"]["vin"] != copies["up"]["vin"]
        for name in CHANNELS:
            self.vins[name] = copies[name]["vin"]
        self.rollback_pending = False
        if "rollback" in events.values():
            # the derivative midpoint replaces both channels' state at edge 0
            for name in CHANNELS:
                self.channels[name].dstate = self.rollback_dmid
                self.guards[name].word = self.rollback_guard
        for name in CHANNELS:
            copy = copies[name]
            flags = GuardFlags(copy["regulate"], copy["ramp_up"], copy["ramp_down"], copy["handback"])
            self.marks[name] = self.guards[name].step(copy["err"], flags)
        results = {}
        for name in CHANNELS:
            copy = copies[name]
            base, windup = self._base(name, events[name], inputs)
            shift = KI_SHIFT_MARKED if self.marks[name] else KI_SHIFT
            results[name] = self._channel(name, copy["err"], cfg, base, windup, events[name], factors[name],
                                          copy["hold"], shift, copy["err_kd"])
        lower, upper = results["lo"], results["up"]

        # copy check: any two copies apart reject the pair
        lo_copy, up_copy = copies["lo"], copies["up"]
        copy_reject = (vin_differs or self.marks["lo"] != self.marks["up"]
                       or any(lo_copy[name] != up_copy[name] for name in ("err", "err_kd", "running", "hold")))

        # state written at edges 1 to 4
        for name, result in results.items():
            state = self.channels[name]
            state.err_prev = copies[name]["err"]
            state.integ = result.integ
            state.dstate = result.dstate
        # anti-windup from each channel's own integrator with the other
        # channel's P, because the main's takes the clamp error of P + I
        mixed = {"lo": upper.p + lower.integ, "up": lower.p + upper.integ}
        for name in CHANNELS:
            start = events[name] == "start"
            saterr = 0 if start else sat(clamp(mixed[name], cfg.umin, cfg.umax) - mixed[name], SATERR_W)
            self.channels[name].saterr = saterr

        # majority errors at edge 2, one per channel, and the ep majority
        ep = majority(self.channels["lo"].err_prev, self.channels["up"].err_prev, main_err)
        ev = {}
        for name in CHANNELS:
            deposited = copies[name]["err_vote"]
            ev[name] = ep if deposited is None else deposited

        # recompute for the next update, subtracted terms from the other
        # channel's pick of each channel's own majority error
        self.recompute_pending = inputs.recompute
        sums = {name: clamp(results[name].p + results[name].integ, cfg.umin, cfg.umax) for name in CHANNELS}
        self._set_recompute(sums, ev, inputs)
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
        midpoint_err = ep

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
                            hold=inputs.hold and event != "start", held=held, state_ok=state_ok, agree=agree,
                            copy_reject=copy_reject, events=events, ev=ev, ep=ep)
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
        self._reanchor(result, cfg, inputs)
        return result

    def _set_recompute(self, sums, ev, inputs):
        other = {"lo": "up", "up": "lo"}
        for name in CHANNELS:
            term = 4 * self.pick(inputs.next_kp, other[name], ev[name]) * ev[name]
            self.recompute_value[name] = clamp(sums[name] - term, inputs.next_imin, inputs.next_imax)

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
            self.stale = False
            self.duty = m
            result.reanchor = "both"
            return
        rejected = result.inverted or result.wide or result.copy_reject

        if self.lock:
            self.stale = False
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
        # two votes in a row inside and not close make a stale pair
        apart = (inside and not result.agree and not rejected and not repair
                 and not (exiting or self.exit_owed))
        if apart and self.stale:
            result.stale = True
            rejected = True
        self.stale = apart and not self.stale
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

    def _reanchor(self, result, cfg, inputs):
        """Edge 8: from the main state sampled at edge 4, where the main
        formed its sum, or in lock one channel from the other. Outside lock
        both channels take the main's guard word whatever the vote."""
        if not self.lock:
            for name in CHANNELS:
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
            # every proportional term formed again from the channel's own
            # majority error, its own pick (Q) and the other channel's (Q')
            other = {"lo": "up", "up": "lo"}
            ev = result.ev
            own = {name: 4 * self.pick(cfg.kp, name, ev[name]) * ev[name] for name in CHANNELS}
            crossed = {name: 4 * self.pick(cfg.kp, other[name], ev[name]) * ev[name] for name in CHANNELS}
            for name in CHANNELS:
                state = self.channels[name]
                mixed = crossed[name] + state.integ
                # the unit's run input rather than the channel's run copy, so
                # that an upset copy does not reach the anchored values
                if not inputs.running:
                    state.saterr = 0
                else:
                    state.saterr = sat(clamp(mixed, cfg.umin, cfg.umax) - mixed, SATERR_W)
                state.err_prev = result.ep
            # the recompute value is formed again from the anchored integrators
            sums = {name: clamp(own[name] + self.channels[name].integ, cfg.umin, cfg.umax) for name in CHANNELS}
            self._set_recompute(sums, ev, inputs)
            return
        source = "lo" if result.reanchor == "up" else "up"
        self.channels[result.reanchor] = replace(self.channels[source])
        self.recompute_value[result.reanchor] = self.recompute_value[source]
        self.guards[result.reanchor].word = self.guards[source].word
