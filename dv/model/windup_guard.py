"""Windup guard of the main compensator and of each shadow channel: the ramp
guard and the hand-back guard in one state word, and the mark of one update."""

from dataclasses import dataclass

# an unmatched error past this many codes ends a ramp guard
GUARD_BAND = 32

# a ramp guard that has seen no error of its sign ends on this many updates after the ramp
WAIT_LIMIT = 127

WORD_W = 12

# (bit, width) of each field of the state word
FIELDS = {
    "ramp_active": (11, 1),
    "ramp_neg": (10, 1),
    "ramp_seen": (9, 1),
    "ramp_wait": (2, 7),
    "back_active": (1, 1),
    "back_neg": (0, 1),
}


def majority(a, b, c):
    """Bitwise majority of three words."""
    return (a & b) | (a & c) | (b & c)


@dataclass
class GuardFlags:
    """The four flags loaded at edge 0."""

    regulate: bool = False
    ramp_up: bool = False
    ramp_down: bool = False
    handback: bool = False

    @classmethod
    def sampled(cls, regulate, ref_value, vid, dvid_slew, handback):
        """From the run state, ref_value before it moves at edge 0 and the
        applied VID and DVID_SLEW."""
        target = vid << 16
        moving = bool(regulate) and dvid_slew != 0
        return cls(regulate=bool(regulate),
                   ramp_up=moving and ref_value < target,
                   ramp_down=moving and ref_value > target,
                   handback=bool(handback))

    @property
    def ramp(self):
        return self.ramp_up or self.ramp_down


@dataclass
class WindupGuard:
    ramp_active: bool = False
    ramp_neg: bool = False
    ramp_seen: bool = False
    ramp_wait: int = 0
    back_active: bool = False
    back_neg: bool = False

    def reset(self):
        self.word = 0

    @property
    def word(self):
        value = 0
        for name, (bit, width) in FIELDS.items():
            value |= (int(getattr(self, name)) & ((1 << width) - 1)) << bit
        return value

    @word.setter
    def word(self, value):
        for name, (bit, width) in FIELDS.items():
            field = (value >> bit) & ((1 << width) - 1)
            setattr(self, name, field if width > 1 else bool(field))

    def _clear_ramp(self):
        self.ramp_active = self.ramp_neg = self.ramp_seen = False
        self.ramp_wait = 0

    @staticmethod
    def _matches(active, negative, e):
        return active and (e < 0 if negative else e > 0)

    def step(self, e, flags):
        """Edge 1 of an update with error e. Returns whether it is marked."""
        ramp_match = self._matches(self.ramp_active, self.ramp_neg, e)
        # two codes or more on the other side of a ramp guard
        crossed = self.ramp_active and (e >= 2 if self.ramp_neg else e <= -2)
        back_match = self._matches(self.back_active, self.back_neg, e)
        marked = flags.regulate and (flags.ramp or ramp_match or back_match or (flags.handback and e != 0))

        # ramp guard
        if not flags.regulate:
            self._clear_ramp()
        elif flags.ramp:
            self.ramp_active, self.ramp_neg, self.ramp_seen, self.ramp_wait = True, flags.ramp_up, False, 0
        elif ramp_match:
            self.ramp_seen, self.ramp_wait = True, 0
        elif not self.ramp_active or abs(e) > GUARD_BAND:
            self._clear_ramp()
        elif self.ramp_seen:
            # a seen guard survives one update off its side by less than two codes
            if crossed or self.ramp_wait != 0:
                self._clear_ramp()
            else:
                self.ramp_wait = 1
        elif self.ramp_wait >= WAIT_LIMIT:
            self._clear_ramp()
        else:
            self.ramp_wait += 1

        # hand-back guard
        if not flags.regulate:
            self.back_active = self.back_neg = False
        elif flags.handback:
            self.back_active, self.back_neg = e != 0, e < 0
        elif not back_match:
            self.back_active = self.back_neg = False
        return marked
