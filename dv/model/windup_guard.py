"""Windup guard of the main compensator and of each shadow channel: the
guarded sign G, the seen flag S and the mark of one update."""

from dataclasses import dataclass

NONE = 0
NEGATIVE = -1
POSITIVE = 1

# an unmatched error past this many codes clears the guard
GUARD_BAND = 32


def sign(value):
    return (value > 0) - (value < 0)


@dataclass
class GuardFlags:
    """The three flags loaded at edge 0."""

    ramp_up: bool = False
    ramp_down: bool = False
    handback: bool = False

    @classmethod
    def sampled(cls, regulate, ref_value, vid, handback):
        """From the run state, ref_value before it moves at edge 0 and the
        applied VID."""
        target = vid << 16
        return cls(ramp_up=bool(regulate) and ref_value < target,
                   ramp_down=bool(regulate) and ref_value > target,
                   handback=bool(handback))

    @property
    def ramp(self):
        return self.ramp_up or self.ramp_down


@dataclass
class WindupGuard:
    guarded: int = NONE
    seen: bool = False

    def reset(self):
        self.guarded = NONE
        self.seen = False

    def step(self, e, running, flags):
        """Edge 1 of an update with error e. Returns whether it is marked."""
        if not running:
            candidate, candidate_seen = NONE, False
        elif flags.handback:
            candidate, candidate_seen = sign(e), True
        elif flags.ramp and self.guarded == NONE:
            candidate, candidate_seen = (NEGATIVE if flags.ramp_up else POSITIVE), False
        else:
            candidate, candidate_seen = self.guarded, self.seen

        matches = candidate != NONE and candidate == sign(e)
        marked = matches or (flags.ramp and bool(running))

        if matches:
            self.guarded, self.seen = candidate, True
        elif candidate_seen or abs(e) > GUARD_BAND:
            self.guarded, self.seen = NONE, False
        else:
            self.guarded, self.seen = candidate, candidate_seen
        return marked
