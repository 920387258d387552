import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))

import regmap  # noqa: E402

MAP = regmap.RegMap()

MISR_SEED = 0xFFFFFFFF
MISR_POLY = 0x04C11DB7
WORD_MASK = 0xFFFFFFFF

GLOBAL_FIRST = 0x100
GLOBAL_LAST = 0x1AC
BANK_WORDS = ("KP", "KI", "KD", "ALPHA", "KAW", "IMAX", "IMIN", "UMAX", "UMIN")
DERIVED_WORDS = ("KP", "KI", "KD", "ALPHA", "KAW")
BANK_SETS = 9
COEF_WIDTH = 18
SHADOW_DROP = 8
SHADOW_MAX = 511

# run states as STATUS.RUN encodes them
RUN_OFF = MAP.const("RUN_OFF")
RUN_SOFT_START = MAP.const("RUN_SOFT_START")
RUN_REGULATE = MAP.const("RUN_REGULATE")
RUN_HICCUP = MAP.const("RUN_HICCUP")
RUN_FAULT = MAP.const("RUN_FAULT")

FAULT_BITS = {item.name: item.lsb for item in MAP.by_name["FAULT"].fields}
HICCUP_MODE_BITS = {"OVP": 0, "UVP": 1, "OCP": 2, "OT": 4}
COUNT_CLEARS = ("OVP", "UVP", "OCP", "OT", "RETRY")
SHUTDOWN = ("OVP", "UVP", "OCP", "PHASE_OCP", "OT", "ADC", "CFG", "RPR_STOP", "NO_PHASE", "RETRY")
COUNT_MAX = 15


def misr_step(state, word):
    feedback = MISR_POLY if state >> 31 & 1 else 0
    return ((state << 1) & WORD_MASK) ^ feedback ^ (word & WORD_MASK)


def signature(words):
    state = MISR_SEED
    for word in words:
        state = misr_step(state, word)
    return state


def derived_pair(coefficient):
    """Shadow-channel pair of an 18-bit coefficient as read at 0x700: lower
    channel in [9:0], upper in [25:16]."""
    value = coefficient & ((1 << COEF_WIDTH) - 1)
    if value >> (COEF_WIDTH - 1):
        value -= 1 << COEF_WIDTH
    lower = value >> SHADOW_DROP
    upper = lower + (1 if value & ((1 << SHADOW_DROP) - 1) else 0)
    upper = min(upper, SHADOW_MAX)
    return (lower & 0x3FF) | ((upper & 0x3FF) << 16)


class ConfigImage:
    """Copy A, copy B and the stored signature of every set, as words that a
    read of each address returns, with the scrub pass over them."""

    def __init__(self, has_rpr=True, has_tre=True, regmap_=MAP):
        self.map = regmap_
        self.has_rpr = has_rpr
        self.has_tre = has_tre
        self.addresses = [list(range(GLOBAL_FIRST, GLOBAL_LAST + 4, 4))]
        for bank in range(BANK_SETS):
            words = [regmap_.bank_addr(bank, name) for name in BANK_WORDS]
            if has_rpr:
                words += [regmap_.shadow_coef_addr(bank, name) for name in DERIVED_WORDS]
            self.addresses.append(words)
        self.copy_a = [[self._reset(address) for address in words] for words in self.addresses]
        self._derive(self.copy_a)
        self.copy_b = [list(words) for words in self.copy_a]
        self.stored = [signature(words) for words in self.copy_a]

    def left_out(self, address):
        """A register of a unit that the build leaves out reads 0."""
        name = self.map.register_at(address).name
        return (not self.has_rpr and name.startswith("RPR_")) or (not self.has_tre and name.startswith("TRE_"))

    def _reset(self, address):
        register = self.map.register_at(address)
        if register is None or self.left_out(address):
            return 0
        return register.reset & register.mask

    def _derive(self, image):
        if not self.has_rpr:
            return
        for bank in range(BANK_SETS):
            words = image[1 + bank]
            for index, name in enumerate(DERIVED_WORDS):
                words[len(BANK_WORDS) + index] = derived_pair(words[BANK_WORDS.index(name)])

    @property
    def pass_length(self):
        return sum(len(words) for words in self.addresses)

    def locate(self, address):
        for number, words in enumerate(self.addresses):
            if address in words:
                return number, words.index(address)
        raise KeyError(f"{address:#05x} is in no set")

    def pass_index(self, number, index):
        return sum(len(words) for words in self.addresses[:number]) + index

    def commit(self, writes):
        """A landing: both copies and the signatures take the committed words."""
        for address, value in writes:
            number, index = self.locate(address)
            register = self.map.register_at(address)
            if not self.left_out(address):
                self.copy_a[number][index] = value & register.mask
        self._derive(self.copy_a)
        self.copy_b = [list(words) for words in self.copy_a]
        self.stored = [signature(words) for words in self.copy_a]

    def scrub_set(self, number, words_a=None, words_b=None):
        """The scrubber's verdict on one set: 'none', 'rewrite_b', 'rewrite_a',
        'rewrite_signature' or 'fault'."""
        words_a = self.copy_a[number] if words_a is None else words_a
        words_b = self.copy_b[number] if words_b is None else words_b
        result_a = signature(words_a)
        result_b = signature(words_b)
        stored = self.stored[number]
        if result_a == stored and result_b == stored:
            return "none"
        if result_a == stored:
            return "rewrite_b"
        if result_b == stored:
            return "rewrite_a"
        if result_a == result_b:
            return "rewrite_signature"
        return "fault"

    def apply(self, number, action):
        if action == "rewrite_b":
            self.copy_b[number] = list(self.copy_a[number])
        elif action == "rewrite_a":
            self.copy_a[number] = list(self.copy_b[number])
        elif action == "rewrite_signature":
            self.stored[number] = signature(self.copy_a[number])
        return action in ("rewrite_a", "rewrite_b", "rewrite_signature")


class Scrubber:
    """Pass timing of the scrubber. The pass starts at a landing or the reset
    release with word 0 read at the next edge, and an edge 2 that puts a bank
    switch off restarts it at the first word of the selected set. Word k of
    the pass is read one edge after word k - 1, and the rewrite of a set whose
    last word is read at edge t happens at edge t + 3."""

    REWRITE_DELAY = 3

    def __init__(self, image, start_edge):
        self.image = image
        self.start_edge = start_edge
        # (edge, pass index read at the next edge, landing)
        self.starts = [(start_edge, 0, True)]
        self.last_put_off = None

    def land(self, edge):
        """A commit landing at the given edge restarts the pass at word 0 and
        drops a rewrite due at that edge."""
        self._add_start(edge, 0, True)

    def restart(self, number, edge):
        """The edge 2 at the given edge puts off a switch to set number."""
        self._add_start(edge, self.image.pass_index(number, 0), False)

    def edge2(self, edge, put_off=None):
        """Every edge 2 in order, with the set whose switch it puts off or None.
        A put-off set restarts the pass unless the edge 2 before it put off a
        switch to the same set."""
        if put_off is not None and put_off != self.last_put_off:
            self.restart(put_off, edge)
        self.last_put_off = put_off

    def _add_start(self, edge, index, landing):
        assert edge > self.starts[-1][0], f"pass start at edge {edge} is not after edge {self.starts[-1][0]}"
        self.starts.append((edge, index, landing))

    def scans(self, number):
        """Every read of set number in order, as (edges of its words, verdict
        edge or None). A scan that a later start cuts has fewer edges, and a
        verdict that a start drops is None. Runs on past the last start."""
        length = self.image.pass_length
        first = self.image.pass_index(number, 0)
        words = len(self.image.addresses[number])
        for position, (edge, index, _) in enumerate(self.starts):
            later = self.starts[position + 1] if position + 1 < len(self.starts) else None
            begin = edge + 1 + (first - index) % length
            while later is None or begin <= later[0]:
                edges = [begin + word for word in range(words)]
                if later is not None:
                    edges = [read for read in edges if read <= later[0]]
                verdict = None
                if len(edges) == words:
                    verdict = edges[-1] + self.REWRITE_DELAY
                    if later is not None and (later[0] < verdict or later[2] and later[0] == verdict):
                        verdict = None
                yield edges, verdict
                begin += length

    def read_edge(self, number, index, pass_number=0):
        """The edge of the read of a word in the given scan of its set, or
        None when a start cut the scan before the word."""
        for scan, (edges, _) in enumerate(self.scans(number)):
            if scan == pass_number:
                return edges[index] if index < len(edges) else None

    def verdict_edge(self, number, pass_number=0):
        """The rewrite edge of the given scan of a set, or None when the scan
        was cut or its verdict dropped."""
        for scan, (_, verdict) in enumerate(self.scans(number)):
            if scan == pass_number:
                return verdict

    def first_catch(self, number, index, held_from_edge):
        """The scan whose read of a word sees a value held from the given edge
        on and whose verdict is kept, and the edge of that verdict."""
        for scan, (edges, verdict) in enumerate(self.scans(number)):
            if index < len(edges) and edges[index] >= held_from_edge and verdict is not None:
                return scan, verdict


class Hiccup:
    """Hiccup bits, HICCUP_COUNT, the hiccup wait and the retry latch. Trips
    and clears act at an edge; clock() judges the end of the wait in one
    clock, and the transition it returns takes effect at the edge ending it."""

    def __init__(self, fault_mode, wait, retries, ov_limit, ot_limit):
        self.fault_mode = fault_mode
        self.wait = wait
        self.retries = retries
        self.ov_limit = ov_limit
        self.ot_limit = ot_limit
        self.run = RUN_REGULATE
        self.faults = 0
        self.count = 0
        self.strobes = 0
        self.vout_low = True
        self.temp_low = True
        self.restarts = 0

    def is_hiccup_bit(self, name):
        return name in HICCUP_MODE_BITS and self.fault_mode >> HICCUP_MODE_BITS[name] & 1

    @property
    def hiccup_bits(self):
        return sum(1 << FAULT_BITS[name] for name in HICCUP_MODE_BITS
                   if self.is_hiccup_bit(name) and self.faults >> FAULT_BITS[name] & 1)

    @property
    def latching_bits(self):
        shutdown = sum(1 << FAULT_BITS[name] for name in SHUTDOWN)
        return self.faults & shutdown & ~self.hiccup_bits

    def trip(self, name):
        """A fault detected at an edge; returns the run state after it."""
        self.faults |= 1 << FAULT_BITS[name]
        if self.is_hiccup_bit(name):
            if self.count >= self.retries:
                self.faults |= 1 << FAULT_BITS["RETRY"]
            elif self.run != RUN_HICCUP:
                self.strobes = 0
        self._decide()
        return self.run

    def _decide(self):
        if self.latching_bits:
            self.run = RUN_FAULT
        elif self.hiccup_bits:
            if self.run != RUN_HICCUP:
                self.strobes = 0
            self.run = RUN_HICCUP
        elif self.run in (RUN_HICCUP, RUN_FAULT):
            self.run = RUN_OFF

    def clock(self, strobe=False, vout=None, temp=None, enable=True, uvlo=False):
        """One clock. vout and temp are samples whose valid strobe is in this
        clock; the edge that ends the clock registers them, so they count from
        the next clock. Returns the run state from the edge that ends the
        clock."""
        ended = False
        if self.run == RUN_HICCUP and self.strobes >= self.wait and self.vout_low and self.temp_low:
            self.faults &= ~self.hiccup_bits
            ended = True
        if vout is not None:
            self.vout_low = vout <= self.ov_limit
        if temp is not None:
            self.temp_low = temp <= self.ot_limit
        if strobe and self.run == RUN_HICCUP:
            self.strobes += 1
        if ended:
            if enable and not uvlo:
                self.run = RUN_SOFT_START
                self.count = min(self.count + 1, COUNT_MAX)
                self.restarts += 1
            else:
                self.run = RUN_OFF
        return self.run

    def clear(self, bits, enable):
        """A write of ones to FAULT, judged against the enable."""
        if enable:
            return 0
        names = [name for name in FAULT_BITS if bits >> FAULT_BITS[name] & 1]
        if any(name in COUNT_CLEARS for name in names):
            self.count = 0
        self.faults &= ~bits
        self._decide()
        return bits
