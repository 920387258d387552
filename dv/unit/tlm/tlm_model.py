"""Transaction-level model of the telemetry unit, written from the interface
specification ("Telemetry" under the register map, and "Concurrent requests")."""

from dataclasses import dataclass, field

VOUT_W = 12
ITOT_W = 13
FAULT_W = 11
POWER_W = 24
PREACC_W = 24
ENERGY_W = 48
TIME_W = 32
COUNTER_W = 32
LOG_ENTRIES = 16
PHASE_LSB = 16

COUNTER_TOP = (1 << COUNTER_W) - 1

# register map
TLM_CTRL = 0x080
VOUT_AVG = 0x084
IOUT_AVG = 0x088
POUT_AVG = 0x08C
VOUT_PEAK = 0x090
IOUT_PEAK = 0x094
POUT_PEAK = 0x098
ENERGY_LO = 0x09C
ENERGY_HI = 0x0A0
TIMESTAMP = 0x0A4
LOG_STATUS = 0x0A8
LOG_BASE = 0xC00
LOG_STRIDE = 8

# counters in address order, with the source that steps each
COUNTERS = (
    ("UPSET_PROT", 0x0AC, "prot_tmr_err_i"),
    ("UPSET_PHMGR", 0x0B0, "phmgr_tmr_err_i"),
    ("UPSET_RPR", 0x0B4, "rpr_tmr_err_i"),
    ("SCRUB_REPAIRS", 0x0B8, "scrub_repair_i"),
    ("VIOLATIONS", 0x0BC, "rpr_violation_i"),
    ("REJECTIONS", 0x0C0, "rpr_reject_i"),
    ("ROLLBACKS", 0x0C4, "rpr_rollback_i"),
    ("LOCKS", 0x0C8, "rpr_lock_i"),
)
COUNTER_NAMES = tuple(name for name, _, _ in COUNTERS)

METER_ADDRESSES = (VOUT_AVG, IOUT_AVG, POUT_AVG, VOUT_PEAK, IOUT_PEAK, POUT_PEAK, ENERGY_LO, ENERGY_HI)
STATUS_ADDRESSES = (TIMESTAMP, LOG_STATUS)
LOG_ADDRESSES = tuple(LOG_BASE + LOG_STRIDE * slot + word for slot in range(LOG_ENTRIES) for word in (0, 4))
COUNTER_ADDRESSES = tuple(address for _, address, _ in COUNTERS)
READ_ADDRESSES = METER_ADDRESSES + STATUS_ADDRESSES + COUNTER_ADDRESSES + LOG_ADDRESSES


def sign_extend(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def word(value):
    return value & 0xFFFFFFFF


@dataclass
class Inputs:
    """What the unit sees in one clock."""

    upd: int = 0
    vout: int = 0
    itot: int = 0
    addr: int = 0
    rd: int = 0
    clear: int = 0
    window: int = 8
    fault: int = 0
    phase_fault: int = 0
    events: dict = field(default_factory=dict)


@dataclass
class Update:
    edge0: int
    vout: int = 0
    itot: int = 0
    power: int = 0
    last: bool = False
    first_power: bool = False
    window_k: int = 0
    carry: int = 0


class TlmModel:
    def __init__(self, phases=8):
        self.phases = phases
        self.reset()

    def reset(self):
        self.clock = 0
        self.flight = []
        self.timestamp = 0
        self.log = [None] * LOG_ENTRIES
        self.slot = 0
        self.entries = 0
        self.counters = {name: 0 for name in COUNTER_NAMES}
        self.clear_meter()

    def clear_meter(self):
        self.vout_avg = 0
        self.iout_avg = 0
        self.pout_avg = 0
        self.vout_peak = None
        self.iout_peak = None
        self.pout_peak = None
        self.window_k = None
        self.window_fill = 0
        self.window_first = True
        self.vsum = 0
        self.isum = 0
        self.psum = 0
        self.preacc = 0
        self.energy = 0
        self.energy_hi = 0

    # register reads in the present clock

    def read(self, address):
        if address >= LOG_BASE:
            slot = (address - LOG_BASE) // LOG_STRIDE
            entry = self.log[slot]
            if entry is None:
                return 0
            stamp, fault, phase_fault = entry
            return (fault | (phase_fault << PHASE_LSB)) if address & 4 else stamp
        for name, counter_address, _ in COUNTERS:
            if address == counter_address:
                return self.counters[name]
        values = {
            VOUT_AVG: self.vout_avg,
            IOUT_AVG: word(self.iout_avg),
            POUT_AVG: self.pout_avg,
            VOUT_PEAK: self.vout_peak or 0,
            IOUT_PEAK: word(self.iout_peak or 0),
            POUT_PEAK: self.pout_peak or 0,
            ENERGY_LO: word(self.energy),
            ENERGY_HI: self.energy_hi,
            TIMESTAMP: self.timestamp,
            LOG_STATUS: self.slot | (self.entries << 4),
        }
        return values.get(address, 0)

    def energy_value(self):
        return self.energy

    # one clock edge, with the inputs held in the clock it ends

    def edge(self, inputs):
        now = self.clock
        energy_before = self.energy

        if inputs.clear:
            # the pulse follows the clear edge by one clock, and an update
            # whose edge 0 is the clear edge still counts
            self.flight = [update for update in self.flight if update.edge0 >= now - 1]
            self.clear_meter()
            for update in self.flight:
                self.step(update, now - update.edge0, inputs)
        else:
            for update in self.flight:
                self.step(update, now - update.edge0, inputs)
            self.flight = [update for update in self.flight if now - update.edge0 < 4]
            if inputs.rd and inputs.addr == ENERGY_LO:
                self.energy_hi = energy_before >> 32

        # fault log, stamped before this edge counts the update
        fault = inputs.fault & ((1 << FAULT_W) - 1)
        phase_fault = inputs.phase_fault & ((1 << self.phases) - 1)
        if fault or phase_fault:
            self.log[self.slot] = (self.timestamp, fault, phase_fault)
            self.slot = (self.slot + 1) % LOG_ENTRIES
            self.entries = min(self.entries + 1, LOG_ENTRIES)

        if inputs.upd:
            self.timestamp = (self.timestamp + 1) & ((1 << TIME_W) - 1)
            self.flight.append(Update(edge0=now))

        for name, _, source in COUNTERS:
            if inputs.events.get(source, 0):
                self.counters[name] = min(self.counters[name] + 1, COUNTER_TOP)

        self.clock += 1

    def step(self, update, edge, inputs):
        """The work of one update at its edge 1 to 4."""
        if edge == 1:
            update.vout = inputs.vout & ((1 << VOUT_W) - 1)
            update.itot = sign_extend(inputs.itot, ITOT_W)
            update.power = 0 if update.itot < 0 else update.vout * update.itot
        elif edge == 2:
            self.vout_peak = update.vout if self.vout_peak is None else max(self.vout_peak, update.vout)
            self.iout_peak = update.itot if self.iout_peak is None else max(self.iout_peak, update.itot)
            if self.window_first:
                self.window_k = inputs.window & 0xF
                self.window_fill = 0
                self.vsum = self.isum = 0
                self.window_first = False
            self.window_fill += 1
            self.vsum += update.vout
            self.isum += update.itot
            update.window_k = self.window_k
            update.last = self.window_fill == (1 << self.window_k)
            if update.last:
                self.window_first = True
            update.first_power = self.window_fill == 1
        elif edge == 3:
            if update.last:
                self.vout_avg = self.vsum >> update.window_k
                self.iout_avg = self.isum >> update.window_k
            if update.first_power:
                self.psum = 0
            self.psum += update.power
            self.pout_peak = update.power if self.pout_peak is None else max(self.pout_peak, update.power)
            total = self.preacc + update.power
            update.carry = total >> PREACC_W
            self.preacc = total & ((1 << PREACC_W) - 1)
        elif edge == 4:
            if update.last:
                self.pout_avg = self.psum >> update.window_k
            self.energy = (self.energy + update.carry) & ((1 << ENERGY_W) - 1)
