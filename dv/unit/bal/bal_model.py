"""Cycle model of evr_bal: per-phase current filters, the balance trims, the
trimmed duty words and the cycle-by-cycle flags.

step() takes the inputs as they are during the current clock (sampled at the
coming rising edge) and moves the state to the next clock.  The outputs and
the applied trims are read between steps.  Edge j of an update is the j-th
rising edge after the one that samples upd high (edge 0).
"""

from dataclasses import dataclass, field

IPH_BITS = 10
DUTY_BITS = 16
DUTY_MAX = (1 << DUTY_BITS) - 1

# filtered current: current code with 8 fraction bits, two sections of shift 4
FILTER_FRACTION = 8
FILTER_SHIFT = 4
FILTER_BITS = IPH_BITS + FILTER_FRACTION

# 1/n table, 16 fraction bits
INVERSE_FRACTION = 16

TRIM_MAX = 61
SCALE_ONE = 1024
SCALE_SHIFT = 10

# update pipeline: the edge at which each step is loaded
EDGE_FILTER1 = 1
EDGE_FILTER2 = 2
EDGE_GROUP = 3
EDGE_SUM = 4
EDGE_PARTIAL = 5
EDGE_AVERAGE = 6
EDGE_ERROR = 7
EDGE_TRIM = 8


def inverse(count):
    """R[n] = ceil(65536 / n) for n = 1..8, and 0 otherwise."""
    if 1 <= count <= 8:
        return -(-(1 << INVERSE_FRACTION) // count)
    return 0


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def wrap(value, bits):
    """Two's complement wrap to a signed width, as a register of that width holds it."""
    return signed(value, bits)


def effective_limit(limit):
    return min(limit, TRIM_MAX)


def clamp(value, low, high):
    return max(low, min(high, value))


def trimmed_duty(duty, trim):
    """duty + ((duty x trim) >>> 10), clamped to the duty word."""
    return clamp(duty + ((duty * trim) >> SCALE_SHIFT), 0, DUTY_MAX)


def filter_step(state, sample):
    """One section: state + (sample << (8 - 4)) - (state >>> 4), sample in code units."""
    return state + (sample << (FILTER_FRACTION - FILTER_SHIFT)) - (state >> FILTER_SHIFT)


def filter_chain_step(state, previous):
    """Second section, fed by the first section's state."""
    return state + (previous >> FILTER_SHIFT) - (state >> FILTER_SHIFT)


def rounding(gain):
    return (1 << (gain - 1)) if gain > 0 else 0


@dataclass
class Inputs:
    upd: bool = False
    cmd_duty: int = 0
    cmd_vld: bool = False
    iph: list = field(default_factory=list)
    iph_vld: bool = False
    iph_tag: int = 0
    mask: list = field(default_factory=list)
    count: int = 0
    balance: bool = False
    diode: bool = False
    bal_limit: int = 41
    bal_gain: int = 8
    cbc_limit: int = 360
    ocp_neg: int = 200
    de: int = 0

    @classmethod
    def idle(cls, phases):
        return cls(iph=[0] * phases, mask=[True] * phases, count=phases)


class BalModel:
    def __init__(self, phases):
        self.phases = phases
        self.groups = (phases + 3) // 4
        self.reset()

    def reset(self):
        n = self.phases
        self.strobe = [False] * EDGE_TRIM
        self.fresh = [False] * n
        self.end = [False] * n
        self.off = [False] * n
        self.filter1 = [0] * n
        self.filter2 = [0] * n
        self.group = [0] * self.groups
        self.total = 0
        self.inverse = 0
        self.product = 0
        self.average = 0
        self.error = [0] * n
        self.stored = [0] * n
        self.duty = [0] * n
        self.applied_q = [0] * n
        self.vld = False

    def applied_trim(self, inp, k):
        """The trim that the duty multiply uses in the present clock."""
        if not (inp.balance and inp.mask[k]):
            return 0
        limit = effective_limit(inp.bal_limit)
        return clamp(self.stored[k], -limit, limit)

    def trims(self, inp):
        return [self.applied_trim(inp, k) for k in range(self.phases)]

    def step(self, inp):
        n = self.phases
        fired = self.strobe
        seen_now = [
            inp.mask[k] and (self.fresh[k] or (inp.iph_vld and inp.iph_tag == k)) for k in range(n)
        ]

        # duty multiply, with the trims in effect registered one clock earlier
        if inp.cmd_vld:
            self.duty = [trimmed_duty(inp.cmd_duty, self.applied_q[k]) for k in range(n)]
        self.applied_q = [self.applied_trim(inp, k) for k in range(n)]
        self.vld = bool(inp.cmd_vld)

        # update pipeline, every step from the values before this edge
        filter1 = list(self.filter1)
        filter2 = list(self.filter2)
        group = list(self.group)
        total, inv, average = self.total, self.inverse, self.average
        product = self.product
        error = list(self.error)
        stored = list(self.stored)

        if fired[EDGE_FILTER1 - 1]:
            for k in range(n):
                sample = inp.iph[k] if seen_now[k] else 0
                filter1[k] = wrap(filter_step(self.filter1[k], sample), FILTER_BITS) if inp.mask[k] else 0
        if fired[EDGE_FILTER2 - 1]:
            for k in range(n):
                step = filter_chain_step(self.filter2[k], self.filter1[k])
                filter2[k] = wrap(step, FILTER_BITS) if inp.mask[k] else 0
        if fired[EDGE_GROUP - 1]:
            group = [sum(self.filter2[4 * g : 4 * g + 4]) for g in range(self.groups)]
        if fired[EDGE_SUM - 1]:
            total = sum(self.group)
            inv = inverse(inp.count)
        # the multiply is taken one edge before the average is loaded
        if fired[EDGE_PARTIAL - 1]:
            product = self.total * self.inverse
        if fired[EDGE_AVERAGE - 1]:
            average = self.product >> INVERSE_FRACTION
        if fired[EDGE_ERROR - 1]:
            bias = self.average + rounding(inp.bal_gain)
            error = [bias - self.filter2[k] for k in range(n)]
        if fired[EDGE_TRIM - 1]:
            limit = effective_limit(inp.bal_limit)
            for k in range(n):
                if inp.balance and inp.mask[k]:
                    stored[k] = clamp(self.error[k] >> inp.bal_gain, -limit, limit)
                else:
                    stored[k] = 0

        self.filter1, self.filter2, self.group = filter1, filter2, group
        self.total, self.inverse, self.average = total, inv, average
        self.product = product
        self.error, self.stored = error, stored
        self.strobe = [bool(inp.upd)] + self.strobe[:-1]

        # cycle-by-cycle flags from the latest samples
        limit = signed(inp.cbc_limit, IPH_BITS)
        level = signed(inp.de, IPH_BITS)
        for k in range(n):
            sample = inp.iph[k]
            self.end[k] = seen_now[k] and sample > limit
            self.off[k] = seen_now[k] and (sample < -inp.ocp_neg or (inp.diode and sample < level))
        self.fresh = seen_now
