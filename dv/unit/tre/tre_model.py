"""Clock model of evr_tre, written from the transient engine section of the
interface specification.

step() takes the inputs of the current clock, as they are sampled at the
rising edge that ends it, and moves the model past that edge.  The outputs
of a clock are read with outputs(inputs) before stepping, because
tre_handback follows adc_upd in the same clock.
"""

from dataclasses import dataclass

COUNT_MAX = 256
INTEG_BITS = 36
GAIN_SHIFT = 8


@dataclass
class Inputs:
    upd: bool = False
    err: int = 0
    regulate: bool = True
    itot: int = 0
    integ: int = 0
    apply_level: int = 40
    apply_slope: int = 24
    apply_lag: int = 0
    dvid_up: bool = False
    release_level: int = 40
    release_slope: int = 24
    exit_apply: int = 8
    exit_release: int = 8
    time_apply: int = 100
    time_release: int = 100
    blank: int = 64
    enable: bool = True
    gain: int = 5
    ocp_limit: int = 2800


def reciprocal(count):
    if count == 0:
        return 0
    return (2 * 65536 + count) // (2 * count)


def saturate(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def preset_value(integ, charge, count, gain):
    mean = (charge * reciprocal(count)) >> 16
    return saturate(integ + ((mean * gain) << GAIN_SHIFT), INTEG_BITS)


class TreModel:
    def __init__(self):
        self.events = {}
        self.reset()

    def reset(self):
        self.err_prev1 = 0
        self.err_prev2 = 0
        self.armed = {"on": True, "off": True}
        self.ramp = False
        self.kind = None
        self.high_clocks = 0
        self.limit = 1
        self.waiting = False
        self.first_clock = False
        self.upd_before = False
        self.active_at_upd = False
        self.update_index = 0
        self.handback_update = None
        self.blank = 0
        self.start_update = None
        self.itot_start = 0
        self.charge = 0
        self.count = 0
        self.last_preset = None

    def note(self, name):
        self.events[name] = self.events.get(name, 0) + 1

    def outputs(self, inp):
        handback = self.waiting and inp.upd
        return {
            "allon": self.kind == "on",
            "alloff": self.kind == "off",
            "active": self.kind is not None,
            "apply": self.first_clock and self.kind == "on",
            "warn": self.first_clock,
            "handback": handback,
        }

    def preset(self, inp):
        return preset_value(inp.integ, self.charge, self.count, inp.gain)

    def blanking(self):
        return self.handback_update is not None and self.update_index <= self.handback_update + self.blank

    def step(self, inp):
        edge_one = self.upd_before
        kind = self.kind
        first = False

        # hand-back in the adc_upd clock
        if inp.upd:
            self.update_index += 1
            if self.waiting:
                self.waiting = False
                self.handback_update = self.update_index
                self.blank = inp.blank
                self.last_preset = self.preset(inp)
                self.note("handback")

        ended = None
        if edge_one:
            err = inp.err
            lag = inp.apply_lag if inp.dvid_up or self.ramp else 0
            apply_level = err > inp.apply_level + lag
            if lag and kind is None and inp.apply_level < err <= inp.apply_level + lag:
                self.note("lag_allowed")
            apply_slope = err - self.err_prev2 > inp.apply_slope
            release_level = -err > inp.release_level
            release_slope = self.err_prev2 - err > inp.release_slope

            # the override samples of this update
            if self.active_at_upd and self.count < COUNT_MAX:
                self.charge += inp.itot - self.itot_start
                self.count += 1
                if self.count == COUNT_MAX:
                    self.note("count_full")

            inside = {"on": err <= inp.exit_apply, "off": -err <= inp.exit_release}
            if kind is not None and inside[kind]:
                ended = "exit"
            if kind == "on" and inp.itot > inp.ocp_limit - (inp.ocp_limit >> 2):
                ended = "ceiling"
            armed_level = {"on": apply_level and self.armed["on"], "off": release_level and self.armed["off"]}

            armed = (
                inp.regulate
                and inp.enable
                and kind is None
                and not self.waiting
                and not self.blanking()
            )
            if armed:
                if armed_level["on"] or (apply_slope and not release_level):
                    start = "on"
                elif armed_level["off"] or (release_slope and not apply_level):
                    start = "off"
                else:
                    start = None
                    if apply_level or release_level:
                        self.note("masked_disarmed")
                if start:
                    self.kind = start
                    self.high_clocks = 0
                    limit = inp.time_apply if start == "on" else inp.time_release
                    self.limit = max(limit, 1)
                    self.start_update = self.update_index
                    self.itot_start = inp.itot
                    self.charge = 0
                    self.count = 0
                    first = True
                    level = armed_level[start]
                    slope = apply_slope if start == "on" else release_slope
                    self.note(f"start_{start}_" + ("level" if level else "slope"))
                    if (apply_level or apply_slope) and (release_level or release_slope):
                        self.note("both_directions")
            elif kind is None and (apply_level or apply_slope or release_level or release_slope):
                if self.waiting:
                    self.note("masked_waiting")
                elif self.blanking():
                    self.note("masked_blank")
                else:
                    self.note("masked_state")
            for direction in ("on", "off"):
                if armed and start == direction:
                    self.armed[direction] = False
                elif inside[direction]:
                    self.armed[direction] = True
            self.ramp = inp.dvid_up or (self.ramp and not inside["on"])
            self.err_prev2 = self.err_prev1
            self.err_prev1 = err

        if kind is not None:
            self.high_clocks += 1
            if ended is None and self.high_clocks >= self.limit:
                ended = "timeout"
            if not inp.regulate or not inp.enable:
                ended = "abort"
            if ended:
                self.kind = None
                self.waiting = True
                self.note(f"end_{ended}")

        self.active_at_upd = inp.upd and kind is not None
        self.first_clock = first
        self.upd_before = inp.upd
