"""Clock-level model of the phase manager, written from the Phase manager section of the
specification. step() applies one rising clock edge with the inputs sampled at that edge."""

INVERSE_ONE = 1 << 16
FILT_FRAC = 15
FILT_W = 28
TIMER_MAX = (1 << 16) - 1
LEVELS = 8
ITOT_W = 13


def inverse(count):
    """R[n] = ceil(65536 / n), 0 for no phase."""
    return 0 if count == 0 else -(-INVERSE_ONE // count)


def popcount(value):
    return bin(value).count("1")


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def index_slots(mask, phases):
    """k-th active phase counted from index 0 takes slot k; 0 outside the mask."""
    slots = [0] * phases
    slot = 0
    for k in range(phases):
        if mask >> k & 1:
            slots[k] = slot
            slot += 1
    return slots


def slot_offsets(mask, slots, count, period, phases):
    step = period * inverse(count)
    return [((slots[k] * step) >> 16) if mask >> k & 1 else 0 for k in range(phases)]


def lowest(mask):
    return (mask & -mask).bit_length() - 1 if mask else None


def first_after(mask, position, phases):
    """First set bit strictly after position in cyclic index order."""
    for i in list(range(position + 1, phases)) + list(range(0, position + 1)):
        if mask >> i & 1:
            return i
    return None


class PhmgrModel:
    def __init__(self, phases):
        self.phases = phases
        self.full = (1 << phases) - 1
        self.reset()

    def reset(self):
        n = self.phases
        self.mask = 0
        self.count = 0
        self.slots = [0] * n
        self.offsets = [0] * n
        self.bank = 0
        self.staged = None
        self.dwell = 0
        self.timer = 0
        self.pointer = n - 1
        self.request = 0
        self.dvid_up = 0
        self.no_phase = 0
        # filter
        self.strobe1 = 0
        self.strobe2 = 0
        self.diff = 0
        self.state = 0
        self.add_flag = 0
        self.drop_flag = 0
        # offset computation input, with the reset value counted as the first sample
        self.history = [(0, (0,) * n, 0, 0)]
        self.tmr_err = 0
        self.upset = False
        # observations for the tests
        self.events = []
        self.edge = 0

    def outputs(self):
        return {
            "mask": self.mask,
            "count": self.count,
            "offsets": list(self.offsets),
            "bank": self.bank,
            "no_phase": self.no_phase,
            "tmr_err": self.tmr_err,
        }

    def filtered(self):
        return self.state >> FILT_FRAC

    def _source(self, period):
        if self.staged is not None:
            mask = self.staged
            return (mask, tuple(index_slots(mask, self.phases)), self.bank, period)
        return (self.mask, tuple(self.slots), self.count, period)

    def step(self, x):
        n = self.phases
        upd = x["upd"]

        # offset computation: ready when its input was the same at the last three edges
        source = self._source(x["period"])
        self.history = (self.history + [source])[-3:]
        ready = len(self.history) == 3 and all(h == source for h in self.history)
        computed = slot_offsets(source[0], list(source[1]), source[2], source[3], n)

        # filter and flags from the state before this edge
        add_next, drop_next = 0, 0
        if 1 <= self.count <= LEVELS:
            y = self.filtered()
            add_next = int(y > signed(x["add"][self.count - 1], ITOT_W))
            drop_next = int(y < signed(x["drop"][self.count - 1], ITOT_W))
        state_next = self.state
        if self.strobe2:
            state_next = signed(self.state + (self.diff >> x["filter"]), FILT_W)
        diff_next = self.diff
        if self.strobe1:
            diff_next = (signed(x["itot"], ITOT_W) << FILT_FRAC) - self.state

        healthy = x["installed"] & ~x["fault"] & self.full
        self.no_phase_next = int(healthy == 0)
        regulate = x["regulate"]
        managed = x["manage"] and regulate
        up = int(regulate and x["ref"] < (x["vid"] << 16) and x["slew"] > x["fast"])
        request = self.request or x["tre_apply"] or (upd and up and not self.dvid_up)

        if upd:
            self._edge0(x, healthy, managed, request, ready, computed)
            self.dvid_up = up
        else:
            self.request = int(self.request or x["tre_apply"])

        self.strobe2, self.strobe1 = self.strobe1, upd
        self.diff, self.state = diff_next, state_next
        self.add_flag, self.drop_flag = add_next, drop_next
        self.no_phase = self.no_phase_next
        self.tmr_err = int(self.upset)
        self.upset = False
        self.edge += 1

    def _edge0(self, x, healthy, managed, request, ready, computed):
        n = self.phases
        mask = self.mask
        idle = healthy & ~mask
        unhealthy = mask & ~healthy
        base = computed if ready else list(self.offsets)
        present = False
        stage = None
        swap = None
        rotate_applies = False
        clear_request = False
        move_ok = not x["tre_active"] and self.dwell >= x["dwell"]
        rotate_on = x["manage"] and x["rotate"] and x["regulate"]
        add_wanted = (self.add_flag or self.count == 0) and self.count < popcount(healthy)
        drop_wanted = self.drop_flag and self.count > 1
        # a rotation also waits one PWM counter cycle after a present or swap
        cycle_passed = self.dwell >= ((x["period"] + 15) >> 4) + 1
        rotate_due = (rotate_on and not x["tre_active"] and self.timer + 1 >= x["rotate_time"]
                      and cycle_passed and not add_wanted and not drop_wanted)

        if self.staged is not None:
            present = ready
            rule = "present" if ready else "wait"
        elif not managed:
            rule = "fixed"
            if mask != healthy or self.slots != index_slots(healthy, n):
                stage = healthy
        elif unhealthy:
            if idle:
                rule = "replace"
                swap = (lowest(unhealthy), lowest(idle))
            else:
                rule = "fault_drop"
                stage = mask & healthy
        elif request:
            rule = "allin"
            clear_request = True
            if mask != healthy:
                stage = healthy
        elif move_ok and add_wanted:
            rule = "add"
            stage = mask | (1 << lowest(idle))
        elif move_ok and drop_wanted:
            rule = "drop"
            last = [k for k in range(n) if mask >> k & 1 and self.slots[k] == self.count - 1]
            assert len(last) == 1, (mask, self.slots, self.count)
            stage = mask & ~(1 << last[0])
        elif rotate_due:
            rule = "rotate"
            rotate_applies = True
            if mask and idle:
                leave = first_after(mask, self.pointer, n)
                swap = (leave, first_after(idle, leave, n))
                self.pointer = leave
        else:
            rule = None

        # timers from the state before this edge
        if present or swap is not None or not x["regulate"]:
            dwell = 0
        else:
            dwell = min(self.dwell + 1, TIMER_MAX)
        if not rotate_on or rotate_applies:
            timer = 0
        else:
            timer = min(self.timer + 1, TIMER_MAX)

        if present:
            self.mask = self.staged
            self.count = self.bank
            self.slots = index_slots(self.mask, n)
            self.offsets = computed
            self.staged = None
        elif self.staged is None:
            offsets = list(base)
            if swap is not None:
                leave, enter = swap
                offsets[enter] = offsets[leave]
                offsets[leave] = 0
                self.slots[enter] = self.slots[leave]
                self.slots[leave] = 0
                self.mask = (mask & ~(1 << leave)) | (1 << enter)
            self.offsets = offsets
        if stage is not None:
            self.staged = stage
            self.bank = popcount(stage)

        self.dwell = dwell
        self.timer = timer
        self.request = int(bool(managed and request and not clear_request))
        if rule is not None:
            self.events.append((self.edge, rule, swap, stage))
