"""Clock model of evr_adc_if.

edge() takes the inputs as they are in the clock before a rising edge and
leaves in the model the registered outputs of the clock after it.  Edges are
counted from the first rising edge after reset (edge 1).
"""

from collections import deque
from dataclasses import dataclass

FRAME_LEN = 16
TIMEOUT_MIN = 2
ERR_MAX = 255
ERR_MIN = -256
VOUT_TOP = 4095
VIN_TOP = 1023
TEMP_TOP = 1023
IPH_MAX = 511
IPH_MIN = -512
ITOT_BITS = 13

CAUSE_ERR_TMO = 0
CAUSE_VOUT_TMO = 1
CAUSE_VIN_TMO = 2
CAUSE_IPH_TMO = 3
CAUSE_TEMP_TMO = 4
CAUSE_TAG = 5
CAUSE_XCHECK = 6

WARN_ERR_REPEAT = 0
WARN_VOUT_REPEAT = 1
WARN_VIN_REPEAT = 2
WARN_IPH_REPEAT = 3
WARN_TEMP_REPEAT = 4
WARN_ERR_RAIL = 5
WARN_RANGE = 6
WARN_TAG = 7

FRAME_ADCS = ("err", "vout", "vin", "temp")
TIMEOUT_CAUSE = {
    "err": CAUSE_ERR_TMO,
    "vout": CAUSE_VOUT_TMO,
    "vin": CAUSE_VIN_TMO,
    "temp": CAUSE_TEMP_TMO,
    "iph": CAUSE_IPH_TMO,
}
REPEAT_WARN = {
    "err": WARN_ERR_REPEAT,
    "vout": WARN_VOUT_REPEAT,
    "vin": WARN_VIN_REPEAT,
    "temp": WARN_TEMP_REPEAT,
    "iph": WARN_IPH_REPEAT,
}


@dataclass
class Inputs:
    err_valid: int = 0
    err_code: int = 0
    vout_valid: int = 0
    vout_code: int = 0
    vin_valid: int = 0
    vin_code: int = 0
    temp_valid: int = 0
    temp_code: int = 0
    iph_valid: int = 0
    iph_code: int = 0
    iph_tag: int = 0
    dac: int = 0
    mask: int = 0
    regulate: int = 0
    timeout: int = 12
    tag_limit: int = 4
    xchk_tol: int = 8
    xchk_count: int = 8
    repeat: int = 1024


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def effective_timeout(cfg):
    return max(cfg, TIMEOUT_MIN)


def at_least_one(cfg):
    return max(cfg, 1)


class RepeatRun:
    """Consecutive samples equal to the one before, one warning per run."""

    def __init__(self):
        self.count = 0

    def sample(self, same, limit):
        if not same:
            self.count = 0
            return False
        if self.count < limit:
            self.count += 1
            return self.count == limit
        return False


class AdcIfModel:
    def __init__(self, phases):
        self.phases = phases
        self.reset()

    def reset(self):
        phases = self.phases
        self.edge_count = 0
        self.frame = FRAME_LEN - 1
        self.frame_start = 0
        self.frame_id = 0
        self.iph_start = 0
        self.iph_sel = phases - 1
        self.outstanding = {name: deque() for name in FRAME_ADCS + ("iph",)}
        self.latest = {"err": None, "vout": None, "vin": None, "temp": None}
        self.iph_latest = [None] * phases
        self.runs = {name: RepeatRun() for name in FRAME_ADCS}
        self.iph_runs = [RepeatRun() for _ in range(phases)]
        self.tag_count = 0
        self.lost = 0
        self.discarded = 0
        self.wrong = 0
        self.latency = None
        self.xchk_count = 0
        self.frames = {}
        self.actions = {}
        self.previous_inputs = Inputs()

        self.upd_s0 = 0
        self.err_s0 = 0
        self.vout = 0
        self.vout_vld = 0
        self.vin = 0
        self.vin_vld = 0
        self.temp = 0
        self.temp_vld = 0
        self.iph = [0] * phases
        self.iph_vld = 0
        self.iph_tag = 0
        self.itot = 0
        self.cause = 0
        self.warn = 0

    # combinational update strobe in the clock before an edge
    def upd(self, inputs):
        return int(bool(inputs.err_valid) and len(self.outstanding["err"]) > 0)

    def schedule(self, edge, action):
        self.actions.setdefault(edge, []).append(action)

    def edge(self, i):
        self.edge_count += 1
        n = self.edge_count
        cause = 0
        warn = 0
        self.upd_s0 = 0
        self.vout_vld = 0
        self.vin_vld = 0
        self.temp_vld = 0
        self.iph_vld = 0
        timeout = effective_timeout(i.timeout)

        # total current from the samples held before this edge
        if self.upd(i):
            total = 0
            for phase in range(self.phases):
                if (i.mask >> phase) & 1:
                    total += self.iph[phase]
            self.itot = total

        # results and timeouts of the frame converters
        codes = {
            "err": (i.err_valid, signed(i.err_code, 9)),
            "vout": (i.vout_valid, i.vout_code),
            "vin": (i.vin_valid, i.vin_code),
            "temp": (i.temp_valid, i.temp_code),
        }
        for name in FRAME_ADCS:
            queue = self.outstanding[name]
            valid, code = codes[name]
            if valid and queue:
                self.capture(name, queue.popleft(), code, n)
            elif queue and n - queue[0]["edge"] >= timeout:
                queue.popleft()
                cause |= 1 << TIMEOUT_CAUSE[name]

        # a current sample goes to the start whose age is the latency learnt from the
        # last sample matched by tag, and is wrong there if the phases differ; without
        # such a start it answers the oldest outstanding start of its own phase. Every
        # start older than the one it takes is lost. A sample that matches no start
        # uses up none, so the oldest may still expire at this edge.
        queue = self.outstanding["iph"]
        answered = None
        if i.iph_valid and queue:
            channels = [start["channel"] for start in queue]
            ages = [n - start["edge"] for start in queue]
            timed = ages.index(self.latency) if self.latency in ages else None
            if timed is not None:
                answered = timed
                good = channels[timed] == i.iph_tag
                for _ in range(answered + 1):
                    queue.popleft()
                self.lost += answered
                if good:
                    self.capture_iph(i.iph_tag, signed(i.iph_code, 10), n)
                    self.schedule(n + 1, lambda inputs, lost=answered: self.tag_result(lost, True, inputs))
                else:
                    self.wrong += 1
                    self.schedule(n + 1, lambda inputs, lost=answered: self.tag_result(lost + 1, False, inputs))
            elif i.iph_tag in channels:
                answered = channels.index(i.iph_tag)
                self.latency = ages[answered]
                for _ in range(answered + 1):
                    queue.popleft()
                self.lost += answered
                self.capture_iph(i.iph_tag, signed(i.iph_code, 10), n)
                self.schedule(n + 1, lambda inputs, lost=answered: self.tag_result(lost, True, inputs))
            else:
                self.discarded += 1
                self.schedule(n + 1, lambda inputs: self.tag_result(1, False, inputs))
        if answered is None and queue and n - queue[0]["edge"] >= timeout:
            queue.popleft()
            cause |= 1 << CAUSE_IPH_TMO

        # starts that were high in the clock before this edge sample now
        if self.frame_start:
            for name in FRAME_ADCS:
                self.outstanding[name].append({"edge": n, "dac": i.dac, "frame": self.frame_id})
            self.frames.pop(self.frame_id - 2, None)
            self.frame_id += 1
        if self.iph_start:
            self.outstanding["iph"].append({"edge": n, "channel": self.iph_sel})

        # frame timer and the next starts
        self.frame = (self.frame + 1) % FRAME_LEN
        self.frame_start = int(self.frame == 0)
        self.iph_start = 0
        if self.frame % 2 == 0 and i.mask != 0:
            self.iph_start = 1
            self.iph_sel = self.round_robin(self.iph_sel, i.mask)

        # checks that act one or more clocks after a capture
        if not i.regulate:
            self.xchk_count = 0
        self.event_cause = 0
        self.event_warn = 0
        for action in self.actions.pop(n, []):
            action(i)
        cause |= self.event_cause
        warn |= self.event_warn

        self.cause = cause
        self.warn = warn
        self.previous_inputs = i

    def round_robin(self, last, mask):
        active = [phase for phase in range(self.phases) if (mask >> phase) & 1]
        above = [phase for phase in active if phase > last]
        return min(above) if above else min(active)

    def capture(self, name, start, code, n):
        previous = self.latest[name]
        self.latest[name] = code
        same = previous is not None and previous == code
        if name == "err":
            self.upd_s0 = 1
            self.err_s0 = code & 0x1FF
            rail = code in (ERR_MAX, ERR_MIN)
            self.schedule(n + 1, lambda inputs: self.repeat_result("err", same, rail, WARN_ERR_RAIL, inputs))
            entry = self.frames.setdefault(start["frame"], {})
            entry["err"] = code
            entry["dac"] = start["dac"]
        else:
            top = {"vout": VOUT_TOP, "vin": VIN_TOP, "temp": TEMP_TOP}[name]
            rail = code in (0, top)
            setattr(self, name, code)
            setattr(self, name + "_vld", 1)
            self.schedule(n + 1, lambda inputs: self.repeat_result(name, same, rail, WARN_RANGE, inputs))
            if name == "vout":
                entry = self.frames.setdefault(start["frame"], {})
                entry["vout"] = code
        if name in ("err", "vout"):
            entry = self.frames[start["frame"]]
            if "err" in entry and "vout" in entry:
                del self.frames[start["frame"]]
                self.schedule(n + 1, lambda inputs: self.xchk_launch(entry, n + 1, inputs))

    def capture_iph(self, channel, code, n):
        previous = self.iph_latest[channel]
        self.iph_latest[channel] = code
        self.iph[channel] = code
        self.iph_vld = 1
        self.iph_tag = channel
        same = previous is not None and previous == code
        rail = code in (IPH_MAX, IPH_MIN)
        run = self.iph_runs[channel]

        def result(inputs):
            if run.sample(same, inputs.repeat):
                self.event_warn |= 1 << WARN_IPH_REPEAT
            if rail:
                self.event_warn |= 1 << WARN_RANGE

        self.schedule(n + 1, result)

    def repeat_result(self, name, same, rail, rail_warn, inputs):
        if self.runs[name].sample(same, inputs.repeat):
            self.event_warn |= 1 << REPEAT_WARN[name]
        if rail:
            self.event_warn |= 1 << rail_warn

    def tag_result(self, steps, matched, inputs):
        """One tag check: steps mismatches (lost starts, or the sample itself when
        it matched nothing) count against the limit, and a match then clears the
        count."""
        if steps:
            self.event_warn |= 1 << WARN_TAG
            self.tag_count += steps
            if self.tag_count >= at_least_one(inputs.tag_limit):
                self.event_cause |= 1 << CAUSE_TAG
                self.tag_count = 0
        if matched:
            self.tag_count = 0

    # cross-check of the error code against dac minus vout
    def xchk_launch(self, entry, edge, inputs):
        if inputs.regulate:
            self.schedule(edge + 2, lambda later: self.xchk_judge(entry, later))

    def xchk_judge(self, entry, inputs):
        if not inputs.regulate:
            return
        error = entry["err"]
        if error in (ERR_MAX, ERR_MIN):
            return
        delta = 5 * error - 2 * (entry["dac"] - entry["vout"])
        tolerance = 5 * self.previous_inputs.xchk_tol
        if abs(delta) <= tolerance:
            self.xchk_count = 0
            return
        self.xchk_count += 1
        if self.xchk_count >= at_least_one(inputs.xchk_count):
            self.event_cause |= 1 << CAUSE_XCHECK
            self.xchk_count = 0

    def itot_field(self):
        return self.itot & ((1 << ITOT_BITS) - 1)
