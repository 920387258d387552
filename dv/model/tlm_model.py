import bisect

ENERGY_WRAP = 1 << 48
PRE_BITS = 24
COUNTER_MAX = 0xFFFFFFFF
TIMESTAMP_WRAP = 1 << 32
LOG_ENTRIES = 16
POWER_MASK = (1 << 24) - 1

# edge of the update, counted from its edge 0, at which each register loads
PEAK_EDGE = 2
WINDOW_EDGE = 2
AVERAGE_EDGE = 3
POWER_AVERAGE_EDGE = 4
POWER_PEAK_EDGE = 3
ENERGY_EDGE = 4

REGISTERS = ("VOUT_AVG", "IOUT_AVG", "POUT_AVG", "VOUT_PEAK", "IOUT_PEAK", "POUT_PEAK", "ENERGY")
COUNTERS = ("UPSET_PROT", "UPSET_PHMGR", "UPSET_RPR", "SCRUB_REPAIRS", "VIOLATIONS", "REJECTIONS",
            "ROLLBACKS", "LOCKS")


def power(vout, itot):
    return vout * itot if itot > 0 else 0


class History:
    """Values of one register against the edge at which each was loaded."""

    def __init__(self, initial=0):
        self.edges = [-1]
        self.values = [initial]

    def load(self, edge, value):
        if edge < self.edges[-1]:
            raise ValueError(f"load at edge {edge} after one at edge {self.edges[-1]}")
        if edge == self.edges[-1]:
            self.values[-1] = value
        else:
            self.edges.append(edge)
            self.values.append(value)

    def at(self, clock):
        """The value held in a clock: the last load at an edge up to it."""
        return self.values[bisect.bisect_right(self.edges, clock) - 1]


class Telemetry:
    """Telemetry registers as functions of the clock, built from the updates
    (edge 0, Vout code, total current code), the clear edges and the window
    setting. run() must be called once all inputs are known."""

    def __init__(self, window_at):
        self.window_at = window_at
        self.updates = []
        self.clears = []
        self.energy_lo_reads = []
        self.log_events = []
        self.counter_sources = {name: [] for name in COUNTERS}
        self.energy_deposits = []
        self.history = {}
        self.energy_hi = History()
        self.timestamp_edges = []

    def add_update(self, edge0, vout, itot):
        self.updates.append((edge0, vout, itot))

    def add_clear(self, edge):
        self.clears.append(edge)

    def add_energy_lo_read(self, access_clock):
        self.energy_lo_reads.append(access_clock)

    def add_fault_latch(self, clock, fault_bits, phase_bits):
        """Bits that latched in the given clock, which is the clock after
        their latch edge, the one in which prot_fault_evt carries them."""
        self.log_events.append((clock, fault_bits, phase_bits))

    def add_energy_deposit(self, edge, value):
        """The energy register holds value from the given edge on, and the
        next carry adds to it."""
        self.energy_deposits.append((edge, value))

    def add_counter_source(self, name, clock):
        """The source of a counter is high in the given clock."""
        self.counter_sources[name].append(clock)

    def run(self):
        self.history = {name: History() for name in REGISTERS}
        self.timestamp_edges = sorted(edge for edge, _, _ in self.updates)
        clears = sorted(self.clears)
        loads = []
        state = self._fresh()
        pending_clears = list(clears)
        deposits = sorted(self.energy_deposits)
        for edge0, vout, itot in sorted(self.updates):
            while pending_clears and pending_clears[0] <= edge0:
                pending_clears.pop(0)
                state = self._fresh()
            while deposits and deposits[0][0] <= edge0 + ENERGY_EDGE:
                edge, value = deposits.pop(0)
                state["energy"] = value
                loads.append((edge, edge, "ENERGY", value))
            self._update(state, edge0, vout, itot, loads)

        # a clear wins over every load at or after it from an update started before it
        kept = []
        for edge, edge0, name, value in loads:
            if any(edge0 < clear <= edge for clear in clears):
                continue
            kept.append((edge, 0, name, value))
        for clear in clears:
            for name in REGISTERS:
                kept.append((clear, -1, name, 0))
        for edge, _, name, value in sorted(kept, key=lambda item: (item[0], item[1])):
            self.history[name].load(edge, value)

        # ENERGY_HI: latched by a read of ENERGY_LO, cleared with the rest
        events = [(clock + 1, 1, clock) for clock in self.energy_lo_reads] + [(clear, 0, None) for clear in clears]
        self.energy_hi = History()
        for edge, kind, clock in sorted(events):
            value = 0 if kind == 0 else self.history["ENERGY"].at(clock) >> 32
            self.energy_hi.load(edge, value)

    @staticmethod
    def _fresh():
        return {"count": 0, "k": None, "sums": [0, 0, 0], "peaks": None, "pre": 0, "energy": 0,
                "loaded": False}

    def _update(self, state, edge0, vout, itot, loads):
        product = power(vout, itot) & POWER_MASK

        # peaks
        if state["peaks"] is None:
            state["peaks"] = [vout, itot, product]
        else:
            peaks = state["peaks"]
            state["peaks"] = [max(peaks[0], vout), max(peaks[1], itot), max(peaks[2], product)]
        loads.append((edge0 + PEAK_EDGE, edge0, "VOUT_PEAK", state["peaks"][0]))
        loads.append((edge0 + PEAK_EDGE, edge0, "IOUT_PEAK", state["peaks"][1]))
        loads.append((edge0 + POWER_PEAK_EDGE, edge0, "POUT_PEAK", state["peaks"][2]))

        # block averages
        if state["count"] == 0:
            state["k"] = self.window_at(edge0 + WINDOW_EDGE - 1) & 0xF
        state["sums"] = [state["sums"][0] + vout, state["sums"][1] + itot, state["sums"][2] + product]
        state["count"] += 1
        if state["count"] == 1 << state["k"]:
            k = state["k"]
            loads.append((edge0 + AVERAGE_EDGE, edge0, "VOUT_AVG", state["sums"][0] >> k))
            loads.append((edge0 + AVERAGE_EDGE, edge0, "IOUT_AVG", state["sums"][1] >> k))
            loads.append((edge0 + POWER_AVERAGE_EDGE, edge0, "POUT_AVG", state["sums"][2] >> k))
            state["sums"] = [0, 0, 0]
            state["count"] = 0

        # energy
        state["pre"] += product
        carry = state["pre"] >> PRE_BITS
        state["pre"] &= (1 << PRE_BITS) - 1
        if carry:
            state["energy"] = (state["energy"] + carry) % ENERGY_WRAP
            loads.append((edge0 + ENERGY_EDGE, edge0, "ENERGY", state["energy"]))

    # reads, as an access phase in the given clock returns them

    def value(self, name, clock):
        if name in REGISTERS:
            return self.history[name].at(clock)
        if name == "ENERGY_LO":
            return self.history["ENERGY"].at(clock) & 0xFFFFFFFF
        if name == "ENERGY_HI":
            return self.energy_hi.at(clock)
        if name == "TIMESTAMP":
            return bisect.bisect_right(self.timestamp_edges, clock) % TIMESTAMP_WRAP
        if name in COUNTERS:
            return min(sum(1 for source in self.counter_sources[name] if source + 1 <= clock), COUNTER_MAX)
        raise KeyError(name)

    def log(self, clock):
        """LOG_STATUS fields and the 16 entries (time, cause) held in a clock."""
        entries = [(0, 0)] * LOG_ENTRIES
        written = 0
        for latch_clock, fault_bits, phase_bits in sorted(self.log_events):
            if latch_clock + 1 > clock:
                break
            entries[written % LOG_ENTRIES] = (self.value("TIMESTAMP", latch_clock), fault_bits | phase_bits << 16)
            written += 1
        return written % LOG_ENTRIES, min(written, LOG_ENTRIES), entries
