import random
from dataclasses import dataclass, replace

import pytest

import evr_model
from rpr_model import FF_ONE, ShadowConfig, ShadowModel, UpdateInputs, ceil_shift, clamp, reciprocal, shadow_pair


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

    def coefficients(self):
        words = {name.upper(): getattr(self, name) & 0x3FFFF
                 for name in ("kp", "ki", "kd", "alpha", "kaw", "imax", "imin", "umax", "umin")}
        return evr_model.Coefficients(words)


@dataclass
class MainInputs:
    running: bool = True
    rollback: int = None
    rollback_dstate: int = 0
    rollback_err: int = 0
    factor: int = FF_ONE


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
    """The main compensator of the top-level model with the rollback writer
    as the shadow drives it."""

    def __init__(self):
        self.pid = evr_model.Compensator()

    integ = property(lambda self: self.pid.integ, lambda self, value: setattr(self.pid, "integ", value))
    dstate = property(lambda self: self.pid.dstate, lambda self, value: setattr(self.pid, "dstate", value))
    err_prev = property(lambda self: self.pid.e_prev, lambda self, value: setattr(self.pid, "e_prev", value))

    def update(self, err, cfg, inputs):
        base = None
        writer = "accumulate" if inputs.running else "start"
        if inputs.running and inputs.rollback is not None:
            # a rollback replaces D[n-1] and e[n-1] along with the base
            self.pid.dstate = inputs.rollback_dstate
            self.pid.e_prev = inputs.rollback_err
            base = inputs.rollback
            writer = "rollback"
        pid = self.pid
        duty = pid.update(err, cfg.coefficients(), inputs.factor, cfg.dmin, cfg.dmax, inputs.running,
                          cfg.integ_start, base)
        return MainResult(duty=duty, integ=pid.integ, dstate=pid.dstate, saterr=pid.s_prev, u=pid.u, uc=pid.uc,
                          writer=writer)


RPR_RESET = {"guard": 64, "width": 3072, "fine": 16, "reject": 4, "relock": 1024, "enable": 1,
             "vin_nom": 600, "ff_en": 1}


class Loop:
    """The main compensator and the shadow side by side, fault free unless
    the caller upsets the main."""

    def __init__(self, main_cfg=None, **settings):
        self.main = MainCompensator()
        self.shadow = ShadowModel()
        self.main_cfg = main_cfg or MainConfig()
        self.cfg = ShadowConfig.from_main(self.main_cfg, **{**RPR_RESET, **settings})
        self.results = []

    def factor(self, vin):
        previous = self.shadow.vin_prev
        if self.cfg.ff_en and previous is not None:
            return min((self.cfg.vin_nom * reciprocal(previous)) >> 10, 65535)
        return FF_ONE

    def step(self, err, running=True, vin=600, **inputs):
        rollback = self.shadow.rollback_integ if self.shadow.rollback_pending else None
        main = self.main.update(err, self.main_cfg, MainInputs(
            running=running, rollback=rollback, rollback_dstate=self.shadow.rollback_dstate,
            rollback_err=self.shadow.rollback_err, factor=self.factor(vin)))
        vote = self.shadow.update(err, self.cfg, UpdateInputs(
            running=running, vin=vin, main_duty=main.duty, main_integ=main.integ,
            main_dstate=main.dstate, **inputs))
        self.results.append((err, main, vote))
        return main, vote


def test_shadow_pair():
    assert shadow_pair(2162) == (8, 9)
    assert shadow_pair(2048) == (8, 8)
    assert shadow_pair(-2162) == (-9, -8)
    assert shadow_pair((1 << 17) - 1) == (511, 511)
    assert shadow_pair(-(1 << 17)) == (-512, -512)
    assert ceil_shift(-5, 1) == -2


@pytest.mark.parametrize("seed", range(6))
def test_main_inside_channels(seed):
    """With positive coefficients and Kaw up to 1.0, every fault-free main
    command lies between the two channel commands, in and out of
    saturation, so the guard is margin only."""
    rng = random.Random(seed)
    cfg = MainConfig(kp=rng.randint(500, 6000), ki=rng.randint(500, 16000), kd=rng.randint(0, 30000),
                     alpha=rng.randint(0, 127000), kaw=rng.randint(0, 16384), imax=rng.randint(5000, 40000),
                     imin=rng.randint(-5000, 4000), umax=rng.randint(15000, 50000), umin=rng.randint(0, 3000),
                     dmax=65535)
    loop = Loop(cfg)
    err = 0
    target = 0
    loop.step(0, running=False)
    outside = []
    for n in range(3000):
        # the error walks to a new level, often a rail, at most 8 codes per update
        if rng.random() < 0.01:
            target = rng.choice((255, -256, rng.randint(-256, 255)))
        err = max(err - 8, min(err + 8, target)) + rng.randint(-2, 2)
        err = max(-256, min(255, err))
        main, vote = loop.step(err, vin=rng.randint(450, 750))
        if not vote.lower.duty <= main.duty <= vote.upper.duty:
            outside.append((n, err, vote.lower.duty, main.duty, vote.upper.duty, vote.case))
        if vote.violation:
            outside.append((n, err, vote.lower.integ, main.integ >> 16, vote.upper.integ, vote.case))
    assert not outside, outside[:5]
    assert any(main.saterr for _, main, _ in loop.results), "no saturation reached"


def test_rollback_then_lock():
    """Three violations roll back, a violation within RELOCK updates of the
    second rollback locks, and lock passes the midpoint."""
    loop = Loop()
    loop.step(0, running=False)
    for _ in range(20):
        loop.step(3)
    for number in range(2):
        loop.main.integ ^= 1 << 28
        cases = [loop.step(0)[1] for _ in range(3)]
        assert [vote.case for vote in cases] == ["violation"] * 3
        assert cases[-1].rollback and cases[-1].rollback_evt
        assert cases[-1].rollback_integ == ((cases[-1].lower.integ + cases[-1].upper.integ) >> 1) << 16
        main, vote = loop.step(0)
        assert vote.case in ("inside", "close")
        for _ in range(10):
            loop.step(1)
    loop.main.integ ^= 1 << 28
    main, vote = loop.step(0)
    assert vote.case == "lock_entry" and vote.lock and vote.lock_evt and vote.violation
    main, vote = loop.step(0)
    assert vote.case == "lock" and vote.duty == vote.mid


def test_relock_window_expires():
    """A second rollback after the window has run out starts the count again."""
    loop = Loop(relock=5)
    loop.step(0, running=False)
    for _ in range(10):
        loop.step(2)
    for _ in range(3):
        loop.main.integ ^= 1 << 28
        for _ in range(3):
            loop.step(0)
        for _ in range(10):
            loop.step(1)
    assert not loop.shadow.lock
    assert loop.shadow.rollback_count == 0


def test_rejection_run():
    """A pair wider than WIDTH is rejected, the main passes, and the run
    raises FAULT.RPR once at REJECT + 1."""
    loop = Loop(width=0, reject=3)
    loop.step(0, running=False)
    votes = [loop.step(1)[1] for _ in range(8)]
    assert all(vote.case == "reject" for vote in votes)
    assert [vote.lock_evt for vote in votes] == [False, False, True, False, False, False, False, False]


def test_settings_from_the_top_model():
    """The reset configuration of the top-level model gives the reset
    shadow settings and the derived coefficient pairs of the register map."""
    import evr_model

    config = evr_model.RegisterFile().applied
    cfg = ShadowConfig.from_applied(config)
    assert cfg.kp == shadow_pair(evr_model.MAP.reset("BANK0_KP"))
    assert cfg.alpha == shadow_pair(evr_model.MAP.reset("BANK0_ALPHA"))
    assert (cfg.guard, cfg.fine, cfg.reject, cfg.relock, cfg.enable) == (64, 16, 4, 1024, 1)
    assert cfg.width == config.get("RPR_GUARD", "WIDTH")
    assert (cfg.umax, cfg.imax, cfg.dmax) == (26000, 16000, 0xCB00)


@pytest.mark.parametrize("upset", ("dstate", "err_prev"))
def test_state_upset_one_rollback(upset):
    """An upset of the main derivative state or previous error is replaced
    at the rollback together with the integrator, so one rollback ends it
    and the main is inside the bounds from the next update on."""
    loop = Loop()
    loop.step(0, running=False)
    for _ in range(30):
        loop.step(3)
    if upset == "dstate":
        loop.main.dstate ^= 1 << 30
    else:
        loop.main.err_prev ^= -256
    votes = [loop.step(2)[1] for _ in range(3)]
    assert [vote.case for vote in votes] == ["violation"] * 3
    last = votes[-1]
    assert last.rollback_dstate == ((last.lower.dstate + last.upper.dstate) >> 1) << 16
    assert last.rollback_err == 2
    main, vote = loop.step(2)
    assert vote.event == "rollback" and main.writer == "rollback" and not vote.violation
    for _ in range(30):
        main, vote = loop.step(2)
        assert not vote.violation, vote.case


def test_held_integrator_check():
    """With the command in the output clamp an upset of the main integrator
    leaves the command unchanged, and the state check flags it."""
    loop = Loop(MainConfig(umax=18000))
    loop.step(0, running=False)
    for _ in range(200):
        main, vote = loop.step(255)
    assert main.uc != main.u and not vote.violation
    loop.main.integ ^= 1 << 25
    main, vote = loop.step(255)
    assert vote.lower.held or vote.upper.held
    assert not vote.state_ok and vote.violation and vote.duty == vote.mid


def test_top_model_rolls_back_an_integrator_upset():
    """The top-level model with its shadow: an upset of the main integrator
    gives three violations, each passing the shadow's midpoint, and a
    rollback that the main takes as its writer on the next update."""
    import evr_model

    model = evr_model.Controller(shadow=True)
    edge = 0
    for k in range(60):
        edge += 16
        model.update(0 if k < 5 else 6, evr_model.RUN_OFF if k < 5 else evr_model.RUN_REGULATE, edge=edge)
    assert model.vote.case in ("inside", "close") and model.voted == model.duty

    def upset(model):
        model.pid.integ ^= 1 << 28
    model.deposits[edge + 16] = upset
    cases = []
    for _ in range(5):
        edge += 16
        model.update(6, evr_model.RUN_REGULATE, edge=edge)
        cases.append((model.writer, model.vote.case, model.voted == model.vote.mid))
    assert cases[:3] == [("accumulate", "violation", True)] * 3, cases
    assert model.vote.case in ("inside", "close") and cases[3][0] == "rollback", cases


AGREEMENT_RUNS = 40


class MidpointBandShadow(ShadowModel):
    """The shadow with the re-anchor band taken around the midpoint of the
    two channel commands instead of the channel pairs, for comparison."""

    def _vote(self, result, cfg, inputs, midpoint, exiting):
        result.agree = abs(inputs.main_duty - result.mid) <= cfg.fine
        return super()._vote(result, cfg, inputs, midpoint, exiting)


def agreement_run(seed, shadow=None, updates=2000):
    """A fault-free run on a random bank with large errors of alternating
    sign, each held for 200 to 600 updates, mostly below saturation."""
    rng = random.Random(7000 + seed)
    cfg = MainConfig(kp=rng.randint(500, 6000), ki=rng.randint(500, 16000), kd=rng.randint(0, 30000),
                     alpha=rng.randint(0, 127000), kaw=rng.randint(0, 16384), imax=(1 << 17) - 1,
                     imin=-(1 << 17), umax=65535, umin=0, dmax=65535)
    loop = Loop(cfg)
    if shadow is not None:
        loop.shadow = shadow
    loop.step(0, running=False)
    err = 0
    level = 0
    hold = 0
    for _ in range(updates):
        if hold == 0:
            level = rng.randint(60, 200) if level <= 0 else -rng.randint(60, 200)
            hold = rng.randint(200, 600)
        hold -= 1
        err = max(err - 8, min(err + 8, level)) + rng.randint(-1, 1)
        loop.step(max(-256, min(255, err)), vin=rng.randint(560, 640))
    return loop


def test_reanchor_by_agreement_keeps_pairs_narrow():
    """The requirement's re-anchor rule (only while the main agrees with the
    shadow within the fine band) over 40 random fault-free runs with large
    errors held below saturation: no rejection and no violation, and every
    vote re-anchors. The fine band is the channel pairs widened by FINE. The
    same runs with the band taken around the midpoint of the two commands,
    where the main sits off by more than FINE on most of these updates, let
    the pairs grow until some are rejected."""
    found = []
    votes = 0
    off_midpoint = 0
    for seed in range(AGREEMENT_RUNS):
        loop = agreement_run(seed)
        for n, (err, main, vote) in enumerate(loop.results[1:], start=1):
            votes += 1
            off_midpoint += abs(main.duty - vote.mid) > loop.cfg.fine
            if vote.reject or vote.violation or vote.case != "close":
                found.append((seed, n, err, vote.case, vote.bound_lo, main.duty, vote.bound_up))
    assert not found, f"{len(found)} votes without agreement, first {found[:5]}"
    assert off_midpoint > votes // 2, f"only {off_midpoint} of {votes} votes off the midpoint by more than FINE"

    rejecting = [seed for seed in range(AGREEMENT_RUNS)
                 if any(vote.reject for _, _, vote in agreement_run(seed, MidpointBandShadow()).results)]
    assert rejecting, "no run rejects with the band around the midpoint, so these runs show nothing"


def test_state_error_repair():
    """A state-error pulse is answered by a rollback with WARN.ROLLBACK that
    leaves the voter's counts alone and re-anchors no channel; past a
    rejected pair it waits for the next vote; in lock it is dropped."""
    loop = Loop()
    loop.step(0, running=False)
    for _ in range(20):
        loop.step(3)
    shadow = loop.shadow
    counts = (shadow.violation_run, shadow.rollback_count, shadow.relock_window)

    def step(err, state_err=False, **changes):
        main = loop.main.update(err, loop.main_cfg, MainInputs(
            rollback=shadow.rollback_integ if shadow.rollback_pending else None,
            rollback_dstate=shadow.rollback_dstate, rollback_err=shadow.rollback_err, factor=loop.factor(600)))
        cfg = replace(loop.cfg, **changes)
        return main, shadow.update(err, cfg, UpdateInputs(vin=600, main_duty=main.duty, main_integ=main.integ,
                                                          main_dstate=main.dstate, state_err=state_err))

    main, vote = step(3, state_err=True)
    assert vote.case == "close" and vote.repair and vote.rollback and vote.rollback_evt and vote.reanchor is None
    assert (shadow.violation_run, shadow.rollback_count, shadow.relock_window) == counts
    main, vote = step(3)
    assert main.writer == "rollback" and not vote.repair and vote.case == "close"

    main, vote = step(3, state_err=True, width=0)
    assert vote.case == "reject" and not vote.rollback and vote.reanchor == "both" and shadow.repair_pending
    main, vote = step(3)
    assert vote.repair and vote.rollback and vote.rollback_evt and not shadow.repair_pending

    step(3)
    shadow.lock = True
    main, vote = step(3, state_err=True)
    assert vote.case == "lock" and not vote.rollback and not shadow.repair_pending


def settled(**settings):
    loop = Loop(**settings)
    loop.step(0, running=False)
    for _ in range(40):
        loop.step(-2)
    return loop


@pytest.mark.parametrize("channel, offset", (("up", -40), ("lo", 40), ("up", -60)))
def test_stale_pair_is_reanchored(channel, offset):
    """A channel integrator moved toward the main by less than GUARD after
    a re-anchor: the first vote is inside and not close, the second is a
    stale rejection that re-anchors both channels, and the next is close."""
    loop = settled()
    assert loop.results[-1][2].case == "close"
    loop.shadow.channels[channel].integ += offset
    votes = [loop.step(-2)[1] for _ in range(4)]
    assert [vote.case for vote in votes] == ["inside", "reject", "close", "close"], [v.case for v in votes]
    assert votes[1].stale and votes[1].reject and votes[1].reanchor == "both" and votes[1].duty == loop.results[-3][1].duty
    assert not votes[0].stale and not votes[0].reject and votes[0].reanchor is None
    assert votes[1].counts["reject_run"] == 1 and votes[2].counts["reject_run"] == 0
    assert not any(vote.violation or vote.rollback or vote.lock_evt for vote in votes)


@pytest.mark.parametrize("between", ("close", "repair", "disabled", "lock"))
def test_stale_flag_cleared(between):
    """The flag set by one vote inside and not close is cleared by any other
    vote, by a vote with a repair, with EN clear and in lock, so the next
    vote inside and not close only sets it again."""
    loop = settled()
    shadow = loop.shadow
    shadow.channels["up"].integ -= 40
    assert loop.step(-2)[1].case == "inside" and shadow.stale
    if between == "close":
        shadow.channels["up"].integ += 40
        assert loop.step(-2)[1].case == "close"
    elif between == "repair":
        vote = loop.step(-2, state_err=True)[1]
        assert vote.case == "inside" and vote.repair and not vote.stale and vote.rollback
        loop.step(-2)
    elif between == "disabled":
        loop.cfg = replace(loop.cfg, enable=0)
        assert loop.step(-2)[1].case == "disabled"
        loop.cfg = replace(loop.cfg, enable=1)
    else:
        shadow.lock = True
        assert loop.step(-2)[1].case == "lock"
        shadow.lock = False
    assert not shadow.stale
    shadow.channels["up"].integ = loop.shadow.channels["up"].integ - 40
    vote = loop.step(-2)[1]
    assert vote.case == "inside" and not vote.stale and shadow.stale


def test_stale_rejections_outside_the_coefficient_range():
    """At KD = 131071 both SKD words are 511, so with no filter pole and an
    error rising 5 codes per update the main's D lies 20 duty LSB above
    D_up: every second vote is a stale rejection that passes m, and the
    rejection run never reaches REJECT + 1."""
    loop = Loop(MainConfig(kd=131071, alpha=0))
    loop.step(0, running=False)
    for _ in range(30):
        loop.step(0)
    votes = []
    for step in range(1, 41):
        main, vote = loop.step(5 * step)
        votes.append(vote)
        assert vote.duty == main.duty and not vote.violation and not vote.lock_evt and not vote.held
        assert 19 <= (main.dstate >> 16) - vote.upper.dstate <= 20
    assert [vote.case for vote in votes] == ["inside", "reject"] * 20
    assert all(vote.stale == (vote.case == "reject") for vote in votes)
    assert max(vote.counts["reject_run"] for vote in votes) == 1


COPY_UPSETS = {"err8": ("err", -2 ^ -256), "err7": ("err", -2 ^ 128), "err_kd": ("err_kd", -2 ^ -256),
               "running": ("running", False), "hold": ("hold", True)}


@pytest.mark.parametrize("channel", ("lo", "up"))
@pytest.mark.parametrize("upset", tuple(COPY_UPSETS))
def test_copy_check_rejects_the_pair(channel, upset):
    """One channel's copy of the error code, of the run or of the hold flag
    set apart for one update: the pair of that update is rejected whatever
    its bounds, passes m, re-anchors both channels from the main and the
    majority error, and the channels then hold exactly what an upset-free
    twin holds."""
    loop = settled()
    twin = settled()
    copy, value = COPY_UPSETS[upset]
    loop.shadow.upset(channel, copy, value)
    main, vote = loop.step(-2)
    twin_main, twin_vote = twin.step(-2)
    assert vote.copy_reject and vote.case == "reject" and vote.reject and vote.duty == main.duty == twin_main.duty
    assert vote.reanchor == "both" and not vote.violation and not vote.rollback
    assert twin_vote.case == "close" and not twin_vote.copy_reject
    assert loop.shadow.channels == twin.shadow.channels
    assert loop.shadow.recompute_value == twin.shadow.recompute_value
    main, vote = loop.step(-2)
    assert vote.case == "close" and vote.counts["reject_run"] == 0


@pytest.mark.parametrize("channel", ("lo", "up"))
def test_vin_copy_rejects_the_next_pair(channel):
    """A channel's Vin copy read at edge 1 forms the factor of the next
    update, so the copy check rejects the pair of the next update, and the
    update after it agrees again."""
    loop = settled()
    loop.shadow.upset(channel, "vin", 600 ^ 512)
    votes = [loop.step(-2)[1] for _ in range(3)]
    assert [vote.case for vote in votes] == ["close", "reject", "close"]
    assert votes[1].copy_reject and votes[1].factor > FF_ONE


@pytest.mark.parametrize("channel, rail", (("lo", -256), ("up", 255)))
def test_guard_mark_copy_rejects_the_pair(channel, rail):
    """The hand-back flag copy of one channel's windup guard set with the
    error at a rail: that channel alone marks the update, and the marks
    differ, so the pair is rejected."""
    loop = settled()
    for _ in range(2):
        loop.step(rail, regulate=True)
    loop.shadow.upset(channel, "handback", True)
    main, vote = loop.step(rail, regulate=True)
    other = "up" if channel == "lo" else "lo"
    assert loop.shadow.marks == {channel: True, other: False}
    assert vote.copy_reject and vote.case == "reject" and vote.duty == main.duty and not vote.violation


def test_copy_check_in_lock():
    """In lock a copy-rejected pair holds the previous voted command and
    re-anchors the channel farther from it from the other channel."""
    loop = settled()
    loop.shadow.lock = True
    held = loop.step(-2)[1].duty
    loop.shadow.upset("up", "err", -2 ^ -256)
    vote = loop.step(-2)[1]
    assert vote.case == "lock_reject" and vote.duty == held and vote.reanchor == "up"
    assert loop.shadow.channels["up"] == loop.shadow.channels["lo"]


@pytest.mark.parametrize("channel", ("lo", "up"))
def test_majority_error_per_channel(channel):
    """A channel's majority error ev_x set apart on a close update moves the
    recompute and re-anchor values of that channel only, each from the
    proportional terms of its own ev_x."""
    loop = settled()
    twin = settled()
    kp = loop.cfg.kp
    ev = -2 ^ -256
    loop.shadow.upset(channel, "err_vote", ev)
    _, vote = loop.step(-2, recompute=True, next_kp=kp, next_imax=16000, next_imin=0)
    twin.step(-2, recompute=True, next_kp=kp, next_imax=16000, next_imin=0)
    other = "up" if channel == "lo" else "lo"
    assert vote.case == "close" and vote.ev == {channel: ev, other: -2}
    assert loop.shadow.channels[other] == twin.shadow.channels[other]
    assert loop.shadow.recompute_value[other] == twin.shadow.recompute_value[other]

    state = loop.shadow.channels[channel]
    pick_own = ShadowModel.pick(kp, channel, ev)
    pick_other = ShadowModel.pick(kp, other, ev)
    crossed = 4 * pick_other * ev + state.integ
    assert state.saterr == clamp(crossed, 0, 26000) - crossed
    assert loop.shadow.recompute_value[channel] == clamp(
        clamp(4 * pick_own * ev + state.integ, 0, 26000) - 4 * pick_other * ev, 0, 16000)
    assert state.err_prev == -2 and state.integ == twin.shadow.channels[channel].integ


def test_rollback_error_is_the_majority():
    """An error capture of one channel upset on the vote that requests a
    rollback: the rollback error is the majority of the two channels' ep
    and the main's capture, so it is the code that the main read."""
    loop = settled()
    loop.main.integ ^= 1 << 28
    loop.step(-2)
    loop.step(-2)
    loop.shadow.upset("lo", "err", -2 ^ -256)
    vote = loop.step(-2)[1]
    assert vote.case == "reject" and loop.shadow.channels["lo"].err_prev == -2


def test_top_model_rejects_a_channel_copy_upset():
    """The top-level model with a deposit into the lower channel's error
    capture: the vote of that update is a rejection that passes the main
    command, and the next vote is close."""
    model = evr_model.Controller(shadow=True)
    edge = 0
    for k in range(60):
        edge += 16
        model.update(0 if k < 5 else -2, evr_model.RUN_OFF if k < 5 else evr_model.RUN_REGULATE, edge=edge)
    assert model.vote.case == "close"
    model.deposits[edge + 16] = lambda model: model.shadow.upset("lo", "err", -2 ^ -256)
    cases = []
    for _ in range(2):
        edge += 16
        model.update(-2, evr_model.RUN_REGULATE, edge=edge)
        cases.append((model.vote.case, model.vote.copy_reject, model.voted == model.duty))
    assert cases == [("reject", True, True), ("close", False, True)], cases
