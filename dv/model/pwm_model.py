from dataclasses import dataclass

DUTY_BITS = 16
FINE_BITS = 5
DITHER_BITS = 2
COARSE_BITS = 9
FINE_STEPS = 1 << FINE_BITS
DITHER_STEPS = 1 << DITHER_BITS
UNITS_PER_CLOCK = FINE_STEPS * DITHER_STEPS
PERIOD_MIN = 32
RESET_PERIOD = 416
MIN_TIME_RESET = 1
DMAX_RESET = 51968
IND_RESET = 100


def effective_period(value):
    return max(value, PERIOD_MIN)


def pulse_on_time(duty, period, min_on, min_off):
    """On-time in duty LSB (3.0 ns / 128) of a period of the given length in
    clocks, 0 for no pulse."""
    if duty < min_on * UNITS_PER_CLOCK or period < min_on + min_off:
        return 0
    return max(min(duty, (period - min_off) * UNITS_PER_CLOCK), min_on * UNITS_PER_CLOCK)


def on_time_fine(duty, carry, allowed, min_on):
    """The on-time rule in fine steps for a duty word with its dither carry,
    where allowed is the period length less MIN_OFF in clocks."""
    wanted = (duty >> DITHER_BITS) + carry
    return max(min(wanted, allowed * FINE_STEPS), min_on * FINE_STEPS)


# drop share

SHARE_RECIPROCAL = [0] + [(8192 + k) // (2 * k) for k in range(1, 9)]
SHARE_VIN_NUMERATOR = 1092267
SHARE_VIN_FLOOR = 64
SHARE_VIN_CLOCKS = 16
SHARE_BASE_SHIFT = 14
SHARE_BASE_MAX = (1 << 16) - 1
SHARE_FRAC = 8
PERIOD_RECIP_FRAC = 16
PERIOD_RECIP_CLOCKS = 13


def share_gain(before, after):
    """G[n][m] = T[m] - T[n]."""
    return SHARE_RECIPROCAL[after] - SHARE_RECIPROCAL[before]


def share_vin_factor(vin_code):
    """V = floor(1092267 / max(v, 64))."""
    return SHARE_VIN_NUMERATOR // max(vin_code, SHARE_VIN_FLOOR)


def share_base(inductance, vin_factor, itot):
    """B, the on-time in fine steps that raises a phase current by the total current."""
    return min((inductance * vin_factor * max(itot, 0)) >> SHARE_BASE_SHIFT, SHARE_BASE_MAX)


def stretch_fraction(moved, period_recip):
    """Z from the offset move and Q."""
    return (moved * period_recip) >> SHARE_FRAC


def drop_share_raise(before, after, itot, vin_code, inductance, duty2, offset_old, offset_new, period,
                     stretch=True):
    """Raise R in fine steps of a channel kept by a drop from before to after
    phases: the on-time that lifts its current by I (n - m) / (n m) through
    IND at the Vin code, plus the stretch of the duty word for a period that
    the offset change lengthens or shortens (none while Q is being formed)."""
    base = share_base(inductance, share_vin_factor(vin_code), itot)
    raise_share = (base * share_gain(before, after)) >> 12
    period = effective_period(period)
    if not stretch:
        return raise_share
    moved = min(offset_new, period - 1) - min(offset_old, period - 1)
    scale = stretch_fraction(moved, (1 << PERIOD_RECIP_FRAC) // period)
    return raise_share + (((duty2 >> DITHER_BITS) * scale) >> SHARE_FRAC)


def raised_word(duty, raise_fine, dmax):
    """W = min(max(D + 4R, 0), max(D, DMAX)), the word of a raised period in
    place of the duty word."""
    return min(max(duty + (raise_fine << DITHER_BITS), 0), max(duty, dmax))


# channels

@dataclass
class DpwmInputs:
    duty: list
    load: bool
    period: int
    min_on: int
    min_off: int
    installed: list
    mask: list
    offset: list
    switch: bool
    kill: bool
    lowside: list
    fault: list
    kill_next: bool
    fault_next: list
    installed_next: list
    bal_end: list
    bal_off: list
    allon: bool = False
    alloff: bool = False
    dmax: int = DMAX_RESET
    ind: int = IND_RESET
    itot: int = 0
    vin: int = 600


@dataclass
class DpwmChannel:
    index: int
    offset: int = 0
    active: bool = False
    waiting: bool = False
    high: bool = False
    last: bool = False
    stopping: str = None
    enable: bool = False
    fine: int = 0
    acc: int = 0
    carry: int = 0
    rise_time: int = 0
    fall_time: int = None
    rise_duty: int = 0
    held_off: bool = False
    fired_pulse: bool = False
    began: bool = False
    share_wait: bool = False
    share: bool = False
    share_start: int = None
    shift: int = 0
    fraction: int = 0
    stage: tuple = (False, False)
    raise_steps: int = 0
    raised: int = 0


class DpwmUnit:
    """evr_dpwm clock by clock: the period counter and one channel per phase.

    step() takes the inputs as they stand during the present clock, which the
    coming rising edge samples, and moves to the next clock, whose outputs
    pwm(), enable() and fine() then give. time counts clocks from the one in
    which rst_n is released. The mask, the offsets, PWM_PERIOD and the minimum
    times reach the channels one clock after they are driven. The kill, phase
    fault and installed values of the next clock (kill_next and so on) must
    be those that the next step() gets. events counts the named cases that the
    channels have met, for the coverage of a test."""

    def __init__(self, phases):
        self.phases = phases
        self.events = {}
        self.reset()

    def reset(self):
        self.time = 0
        self.counting = False
        self.count = 0
        self.period = RESET_PERIOD
        self.registered_period = RESET_PERIOD
        self.duty = [0] * self.phases
        self.load = False
        self.mask = [False] * self.phases
        self.mask_before = [False] * self.phases
        self.offset_in = [0] * self.phases
        self.min_on = MIN_TIME_RESET
        self.min_off = MIN_TIME_RESET
        self.recip_period = 0
        self.recip_wait = 0
        self.inverse = 0
        self.vin_divisor = SHARE_VIN_FLOOR
        self.vin_inv = 0
        self.scale = 0
        self.itot_pos = 0
        self.product = 0
        self.base = 0
        self.base_drop = 0
        self.gain = 0
        self.share = 0
        self.channels = [DpwmChannel(k) for k in range(self.phases)]

    def note(self, name):
        self.events[name] = self.events.get(name, 0) + 1

    # outputs during the current clock
    def pwm(self, k):
        return int(self.channels[k].high)

    def enable(self, k):
        return int(self.channels[k].enable)

    def fine(self, k):
        return self.channels[k].fine

    def last_high(self, k):
        return self.channels[k].high and self.channels[k].last

    def period_inverse(self):
        """floor(2^16 / P) for the held P, or 0 from the clock in which P changes for
        PERIOD_RECIP_CLOCKS clocks."""
        if self.period != self.recip_period:
            self.recip_period = self.period
            self.recip_wait = PERIOD_RECIP_CLOCKS - 1
            return 0
        if self.recip_wait:
            self.recip_wait -= 1
            return 0
        return (1 << PERIOD_RECIP_FRAC) // self.period

    def step(self, inputs):
        min_on = self.min_on
        min_off = self.min_off

        # a drop or a rise in the number of active phases, as the channels see the mask
        before = sum(self.mask_before)
        after = sum(self.mask)
        # Q of the clock before, which the stretch of a drop in that clock uses
        inverse = self.period_inverse()
        self.drop = 0 < after < before
        self.rise = after > before
        if self.drop:
            self.note("drop_share")
        if self.rise:
            self.note("share_cancel")
        for channel in self.channels:
            self.step_channel(channel, inputs, min_on, min_off)
        self.inverse = inverse

        # share of the drop: B and G taken in the clock of the drop, A two clocks later
        self.share = (self.base_drop * self.gain) >> 12
        if self.drop:
            self.base_drop = self.base
            self.gain = share_gain(before, after)
        self.base = min(self.product >> SHARE_BASE_SHIFT, SHARE_BASE_MAX)
        self.product = self.scale * self.itot_pos
        self.scale = inputs.ind * self.vin_inv
        self.itot_pos = max(inputs.itot, 0)
        phase = self.time % SHARE_VIN_CLOCKS
        if phase == 0:
            self.vin_divisor = max(inputs.vin, SHARE_VIN_FLOOR)
        if phase == SHARE_VIN_CLOCKS - 1:
            self.vin_inv = share_vin_factor(self.vin_divisor)

        # registered mask, offsets and minimum times
        self.mask_before = self.mask
        self.mask = [bool(m) for m in inputs.mask]
        self.offset_in = list(inputs.offset)
        self.min_on = max(inputs.min_on, 1)
        self.min_off = max(inputs.min_off, 1)

        # duty registers and their strobe
        if inputs.load:
            self.duty = list(inputs.duty)
        self.load = inputs.load

        # period counter, which takes the registered P at its wrap; the first clock after reset
        # release loads the applied P of that clock
        if not self.counting:
            self.counting = True
            self.period = effective_period(inputs.period)
        elif self.count == self.period - 1:
            self.count = 0
            self.period = self.registered_period
        else:
            self.count += 1
        self.registered_period = effective_period(inputs.period)
        self.time += 1

    def live_offset(self, offset):
        return self.period - 1 if offset >= self.period else offset

    def on_target(self, duty, carry, allowed, min_on, cut):
        """Target on-time of a pulse in fine steps."""
        if cut:
            return min_on * FINE_STEPS
        return on_time_fine(duty, carry, allowed, min_on)

    def share_step(self, ch, inputs, start, held):
        """Drop-share state of one channel for the next clock; returns the raised word in
        steps that applies in this clock, or None."""
        k = ch.index
        t = self.time
        raised = None
        if ch.share and not start and not self.rise and t >= ch.share_start + 4:
            raised = ch.raised

        # the raised word of the next clock, from its duty word and the raise and DMAX of this one
        duty_next = inputs.duty[k] if inputs.load else self.duty[k]
        ch.raised = raised_word(duty_next, ch.raise_steps, inputs.dmax) >> DITHER_BITS

        # offset change in the clock of the drop, stretch fraction in the next, raise in the one after
        if ch.stage[1]:
            ch.raise_steps = self.share + (((self.duty[k] >> DITHER_BITS) * ch.fraction) >> SHARE_FRAC)
        if ch.stage[0]:
            ch.fraction = stretch_fraction(ch.shift, self.inverse)
        kept = self.drop and self.mask[k] and self.mask_before[k]
        if kept:
            ch.shift = self.live_offset(self.offset_in[k]) - held
            if ch.shift:
                self.note("drop_share_stretch")
        ch.stage = (kept, ch.stage[0])
        wait = (kept or ch.share_wait) and not self.rise
        if start:
            ch.share = wait
            ch.share_start = t
            ch.share_wait = False
        else:
            ch.share = ch.share and not self.rise
            ch.share_wait = wait
        return raised

    def plan_end(self, ch, duty, carry, clocks_next, distance, min_on, min_off, cut):
        """Decide whether the clock after this one is the pulse's last high clock.

        clocks_next counts the high clocks up to and including the next clock.
        The pulse may stay high up to the clock min_off before the next period
        start, which is distance clocks after this one.  cut names the override
        (switch-off, balance tri-state, current limit) that ends the pulse as
        soon as its minimum on-time allows, or is None.
        """
        latest_last = self.time + distance - min_off
        allowed = latest_last - ch.rise_time + 1
        target = self.on_target(duty, carry, allowed, min_on, cut)
        target_clocks = target // FINE_STEPS
        if clocks_next < target_clocks:
            return
        ch.last = True
        ch.fine = target % FINE_STEPS if clocks_next == target_clocks else 0
        if (duty >> DITHER_BITS) > (ch.rise_duty >> DITHER_BITS):
            self.note("moved_later")
        elif (duty >> DITHER_BITS) < (ch.rise_duty >> DITHER_BITS):
            self.note("moved_earlier")
        if cut:
            self.note(cut)
        elif target < (duty >> DITHER_BITS) + carry:
            self.note("limit_end")
        elif clocks_next > target_clocks:
            self.note("late_end")
        elif target == min_on * FINE_STEPS and (duty >> DITHER_BITS) + carry < target:
            self.note("min_on_end")
        else:
            self.note("duty_end")

    def step_channel(self, ch, inputs, min_on, min_off):
        k = ch.index
        t = self.time
        duty = self.duty[k]
        held = self.live_offset(ch.offset)
        hard = inputs.kill or inputs.fault[k] or not inputs.installed[k]
        hard_next = inputs.kill_next or inputs.fault_next[k] or not inputs.installed_next[k]
        enable_before = ch.enable
        stopped = False
        go = inputs.switch and not inputs.bal_off[k] and not inputs.alloff
        run = go and self.mask[k] and not hard
        # a switch-off or tri-state seen during a pulse holds for the rest of it,
        # the current limit counts only while it is high
        if not inputs.switch:
            stopping = "stop_end"
        elif inputs.bal_off[k]:
            stopping = "off_end"
        elif inputs.alloff:
            stopping = "alloff_end"
        else:
            stopping = ch.stopping
        cut = stopping or ("limit_cut_end" if inputs.bal_end[k] else None)

        # with the enable low the channel follows the offset input
        if not ch.enable:
            if ch.offset != self.offset_in[k]:
                self.note("idle_offset")
            ch.offset = self.offset_in[k]
        # a running channel starts one period per counter cycle, so an offset taken at its
        # start is reached in the next cycle even when it lies ahead
        began = ch.began and self.count != 0
        start = self.counting and self.count == self.live_offset(ch.offset) and not began
        ch.began = (start and (ch.enable or run)) or began
        raised = self.share_step(ch, inputs, start, held)
        word = duty
        if raised is not None:
            if raised != duty >> DITHER_BITS:
                self.note("share_pulse")
            duty = (raised << DITHER_BITS) | (duty & (DITHER_STEPS - 1))
        if start and ch.enable and self.live_offset(self.offset_in[k]) > self.count:
            self.note("offset_later")
        if began and self.count == self.live_offset(ch.offset):
            self.note("start_held")

        # next period start, counted in clocks from this one; in the next counter cycle the
        # offset is taken against the registered P, which the counter takes at the wrap
        offset = self.offset_in[k] if start else ch.offset
        target = self.live_offset(offset)
        if start or began or target <= self.count:
            distance = min(offset, self.registered_period - 1) - self.count + self.period
        else:
            distance = target - self.count

        # all-on fires a channel that has not been stopped since its last period start
        ch.held_off = not go or hard or (ch.held_off and not start)
        fired = inputs.allon and not ch.held_off and not ch.stopping
        if fired and not self.mask[k]:
            self.note("shed_fired")

        carry = ch.carry
        if start:
            total = ch.acc + (duty & (DITHER_STEPS - 1))
            carry = total >> DITHER_BITS
            ch.acc = total & (DITHER_STEPS - 1)
            ch.carry = carry
            ch.offset = self.offset_in[k]

        was_high = ch.high
        if hard:
            if ch.high:
                ch.fall_time = t + 1
                self.note("kill_end" if inputs.kill else "fault_end")
            ch.high = False
            ch.last = False
            ch.stopping = None
            ch.waiting = False
            ch.active = False
            # a pulse that the kill ends keeps the stage enabled for one clock so the
            # delay-cell extension is driven, as after any falling edge
            ch.enable = bool(inputs.kill and (inputs.lowside[k] or was_high))
            ch.fired_pulse = False
            return

        request = run if start else (ch.waiting and go)
        ch.active = run if start else (ch.active and go)

        if ch.high:
            if ch.last:
                ch.high = False
                ch.last = False
                ch.stopping = None
                ch.fall_time = t + 1
            else:
                clocks_next = t + 1 - ch.rise_time + 1
                if fired:
                    if inputs.bal_end[k]:
                        self.plan_end(ch, duty, carry, clocks_next, distance, min_on, min_off, "allon_limit_end")
                elif ch.fired_pulse:
                    self.plan_end(ch, duty, carry, clocks_next, distance, min_on, min_off, cut or "allon_end")
                else:
                    self.plan_end(ch, duty, carry, clocks_next, distance, min_on, min_off, cut)
                ch.stopping = stopping
            # the rise of a period that starts during the pulse waits for the minimum off-time,
            # and a period start under all-on requests none
            ch.waiting = request and distance - min_off >= min_on and not fired
            if start and request:
                self.note("start_while_fired" if fired else "start_while_high")
        else:
            low_clocks = None if ch.fall_time is None else t - ch.fall_time + 1
            # a stretched falling edge takes part of the first low clock, so the rise waits one more
            low_ok = low_clocks is None or low_clocks >= min_off + (1 if ch.fine else 0)
            window = distance - min_off
            ch.waiting = False
            if fired:
                # a fired channel rises once MIN_OFF has passed and its end flag is low
                if low_ok and not inputs.bal_end[k]:
                    if hard_next:
                        stopped = True
                        self.note("stop_at_fired_rise")
                    else:
                        ch.high = True
                        ch.last = False
                        ch.rise_time = t + 1
                        ch.rise_duty = duty
                        self.note("allon_rise")
                elif low_ok:
                    self.note("allon_limit_waits")
                else:
                    self.note("allon_waits")
            elif request and window >= min_on:
                if not low_ok:
                    ch.waiting = True
                    self.note("rise_waits")
                elif word < min_on * UNITS_PER_CLOCK:
                    self.note("skip_duty")
                elif hard_next:
                    stopped = True
                    self.note("stop_at_start" if start else "stop_at_waiting_rise")
                else:
                    ch.high = True
                    ch.last = False
                    ch.rise_time = t + 1
                    ch.rise_duty = duty
                    if not start:
                        self.note("late_rise")
                    if cut:
                        self.note("rise_under_limit")
                    self.plan_end(ch, duty, carry, 1, distance, min_on, min_off, cut)
            elif request:
                self.note("skip_window")

        # a kill, phase fault or removal that latches at the next edge makes the next clock the
        # last high one, and the delay cell must not stretch the pulse past that stop
        if ch.high and hard_next:
            if ch.last and ch.fine:
                self.note("hard_at_duty_end")
            ch.last = True
            ch.fine = 0
            self.note("hard_last")

        ch.fired_pulse = ch.high and (fired or ch.fired_pulse)
        ch.enable = ch.active or ch.high or was_high or fired

        # the enable never rises at an edge at which such a stop latches, also at a period start
        # that makes the channel active without a pulse, and an enable that was high stays high
        # for one clock
        if hard_next and start and ch.enable and not enable_before and not stopped:
            self.note("stop_at_start_without_pulse")
        if hard_next:
            ch.enable = ch.enable and enable_before
