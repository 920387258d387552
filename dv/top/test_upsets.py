import bisect
import json
import os
import random
import time
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from pins import Board, make_reader
from plant import CLOCK_PERIOD, BuckPlant, Waveform
from twins import Prefixed, StateMirror, copy_board, flip_bit, list_flops, resolve_any

SHARE_FILE = Path("upsets.jsonl")

# registers, from the register map
CTRL = 0x008
COMMIT = 0x00C
FAULT = 0x014
WARN = 0x018
IRQ_FAULT_EN = 0x01C
IRQ_WARN_EN = 0x020
VID = 0x100
PHASE_CFG = 0x15C
PH_TIMING = 0x160
COUNTERS = {
    "UPSET_PROT": 0x0AC,
    "UPSET_PHMGR": 0x0B0,
    "UPSET_RPR": 0x0B4,
    "VIOLATIONS": 0x0BC,
    "REJECTIONS": 0x0C0,
    "ROLLBACKS": 0x0C4,
    "LOCKS": 0x0C8,
}
FAULT_ALL = (1 << 11) - 1
WARN_CHECKS = {12: "VIOLATION", 13: "REJECT", 14: "ROLLBACK", 15: "TMR", 18: "STATE"}
WARN_ALL = (1 << 20) - 1
FAULT_NAMES = ["OVP", "UVP", "OCP", "PHASE_OCP", "OT", "ADC", "CFG", "RPR", "RPR_STOP", "NO_PHASE", "RETRY"]
VID_RESET = 1500
VID_HIGH = 1700
VOUT_LSB = 0.5e-3
FRAME = 16

# the bench seed picks the set of draws; only the first set is held to the target
TARGET_SEED = 47
UPSETS = 300
UNITS = ("u_pid.", "g_rpr.u_rpr.", "u_phmgr.")

# conditions and the number of upsets drawn in each
CONDITIONS = {"step": 100, "ramp": 100, "steady": 50, "dvid": 50}
LOAD_A = 100.0
STEP_HIGH = 150.0
STEP_SLEW = 1e9
STEP_SPAN = int(round(30e-6 / (FRAME * CLOCK_PERIOD)))
STEP_REST = 30e-6
RAMP_LOW = 10.0
RAMP_HIGH = 100.0
RAMP_TIME = 22.5e-6
RAMP_HOLD = 5e-6
RAMP_REST = 10e-6
RAMP_DWELL = 104
RAMP_BEFORE = 40
RAMP_AFTER = 120
DVID_SPAN = 260
DVID_REST = 10e-6

# upsets outside the checked units, reported in a table of their own
EXTRA_UPSETS = 25
EXTRA_TABLES = {
    "applied configuration words": lambda name: name.startswith("u_regs.u_cfg.g_")
    and any(part in name for part in ("applied", "single_q", "next")),
    "evr_ref state": lambda name: name.startswith("u_ref."),
    "TMR copies of evr_prot and evr_phmgr": lambda name: name.startswith(("u_prot.", "u_phmgr."))
    and ".u_copy" in name,
}

# targets from the requirements
COVERED_TARGET = 0.98
DEVIATION_LIMIT = 20e-3
RETURN_BAND = 0.01 * VID_RESET * VOUT_LSB
RETURN_LIMIT = 10e-6

# an update ends before the next one starts, so an upset is detected within
# two updates if the check fires before the third update after it starts
DETECT_UPDATES = 3
WINDOW = int(round(12e-6 / CLOCK_PERIOD))
QUIET = 2 * FRAME
LEAD_UPDATES = 3
SETTLE_CHECK = 3 * FRAME
SETTLE_STEP = int(round(1e-6 / CLOCK_PERIOD))
CONTROL = 3 * WINDOW
CONTROL_EVERY = 50


def clocks_for(seconds):
    return int(round(seconds / CLOCK_PERIOD))


class Twins:
    """Both controllers on their own plants, stepped together at the falling edge."""

    def __init__(self, tb, load):
        self.tb = tb
        self.ref = Board(Prefixed(tb, "ref_"), BuckPlant(vout=0.0, load=load))
        self.dut = Board(Prefixed(tb, "dut_"), BuckPlant(vout=0.0, load=load))
        self.unknown = []
        self.reads = {}
        for name in ("pwm_o", "pwm_en_o", "fine_o", "dac_code_o", "pgood_o", "fault_n_o"):
            self.reads[name] = (
                make_reader(getattr(tb, "ref_" + name), self.unknown.append),
                make_reader(getattr(tb, "dut_" + name), self.unknown.append),
            )
        self.reads["cmd_duty"] = (
            make_reader(tb.u_ref.cmd_duty, self.unknown.append),
            make_reader(tb.u_dut.cmd_duty, self.unknown.append),
        )
        self.inner = {
            name: (
                make_reader(getattr(tb.u_ref, name), self.unknown.append),
                make_reader(getattr(tb.u_dut, name), self.unknown.append),
            )
            for name in ("pid_duty_s6", "rpr_duty_s7", "pid_integ")
        }
        self.irq = (
            make_reader(tb.ref_irq_o, self.unknown.append),
            make_reader(tb.dut_irq_o, self.unknown.append),
        )
        self.clock = 0
        self.update_clocks = []
        self.watch = None
        self.actions = []
        self.enable_log = None
        self._enabled = None
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        falling = FallingEdge(self.tb.clk)
        while True:
            await falling
            self.cycle()

    @property
    def updates(self):
        return len(self.update_clocks)

    def cycle(self):
        self.ref.cycle()
        self.dut.cycle()
        clock = self.clock
        # the error valid driven in this clock is captured at edge 0
        returns = self.ref.error_adc.returns
        if returns and returns[-1][0] == clock:
            self.update_clocks.append(clock)
        if self.watch is not None:
            self.watch.sample(clock, self)
        if self.enable_log is not None:
            count = bin(self.reads["pwm_en_o"][0]()).count("1")
            if count != self._enabled:
                self.enable_log.append((self.updates, count))
                self._enabled = count

        # deposits and copies go in after both plants have stepped, so
        # neither board reads an output that has not settled
        waiting = []
        for ready, action, done in self.actions:
            if ready(clock):
                action()
                done.set()
            else:
                waiting.append((ready, action, done))
        self.actions = waiting
        self.clock = clock + 1

    async def at_end_of(self, ready, action):
        """Run action at the end of the first clock for which ready(clock) holds."""
        done = Event()
        self.actions.append((ready, action, done))
        await done.wait()

    async def until_update(self, index):
        """Wait until update index has started (its error valid driven)."""
        if self.updates <= index:
            await self.at_end_of(lambda clock: self.updates > index, lambda: None)

    def time_of_update(self, index):
        """Plant time of edge 0 of a coming update, at the fixed frame."""
        last = self.updates - 1
        return (self.update_clocks[last] + FRAME * (index - last) + 1) * CLOCK_PERIOD

    def set_load(self, wave):
        for board in (self.ref, self.dut):
            board.plant.load_wave = wave

    def outputs(self):
        """Names of the compared outputs that differ in this clock."""
        return [name for name, (ref, dut) in self.reads.items() if ref() != dut()]

    def inner_nets(self):
        return [name for name, (ref, dut) in self.inner.items() if ref() != dut()]


class Watch:
    """What one upset did, clock by clock, against the upset-free twin."""

    def __init__(self, deposit_clock):
        self.deposit_clock = deposit_clock
        self.first_difference = None
        self.differing = set()
        self.first_by_net = {}
        self.detect_clock = None
        self.ref_irq = False
        self.worst = 0.0
        self.worst_clock = None
        self.last_outside = None
        self.update_deadline = None

    def sample(self, clock, twins):
        differing = twins.outputs()
        if differing:
            self.differing.update(differing)
            if self.first_difference is None:
                self.first_difference = clock
        for name in differing + twins.inner_nets():
            self.first_by_net.setdefault(name, clock - self.deposit_clock)
        ref_irq, dut_irq = twins.irq
        ref_high = ref_irq()
        if ref_high:
            self.ref_irq = True
        # an interrupt that the upset-free twin raises too is no detection
        if dut_irq() and not ref_high and self.detect_clock is None:
            self.detect_clock = clock
        deviation = abs(twins.dut.plant.vout - twins.ref.plant.vout)
        if deviation > self.worst:
            self.worst = deviation
            self.worst_clock = clock
        if deviation > RETURN_BAND:
            self.last_outside = clock
        if self.update_deadline is None:
            first = bisect.bisect_right(twins.update_clocks, self.deposit_clock)
            if len(twins.update_clocks) >= first + DETECT_UPDATES:
                self.update_deadline = twins.update_clocks[first + DETECT_UPDATES - 1]


def plants_agree(twins):
    """Plants equal to well below any figure measured here."""
    ref = twins.ref.plant
    dut = twins.dut.plant
    currents = max(abs(a - b) for a, b in zip(ref.current, dut.current))
    return currents < 1e-3 and abs(ref.vout - dut.vout) < 1e-6


COVERED = ("masked", "masked and flagged", "detected")


def classify(watch, detected_in_time):
    if watch.first_difference is None:
        return "masked" if watch.detect_clock is None else "masked and flagged"
    if detected_in_time:
        return "detected"
    if watch.detect_clock is not None:
        return "detected late"
    return "missed"


def draw_condition(rng, condition):
    """Where in its condition an upset falls, in updates."""
    if condition == "step":
        return {"delay": rng.randrange(STEP_SPAN)}
    if condition == "ramp":
        return {"move": rng.randrange(6), "delay": rng.randint(-RAMP_BEFORE, RAMP_AFTER)}
    if condition == "dvid":
        return {"direction": rng.choice(("up", "down")), "delay": rng.randint(LEAD_UPDATES, DVID_SPAN)}
    return {}


def draw_upsets(widths, seed):
    """The seed fixes each upset's condition, place in it, register, bit and
    clock within the update. Registers and bits are uniform over the flop bits
    of the checked units, and the extra tables over their own registers."""
    rng = random.Random(seed)
    bits = []
    for name in sorted(widths):
        if name.startswith(UNITS):
            bits.extend((name, bit) for bit in range(widths[name]))
    conditions = [name for name, count in CONDITIONS.items() for _ in range(count)]
    rng.shuffle(conditions)
    upsets = []
    for index, condition in enumerate(conditions):
        name, bit = bits[rng.randrange(len(bits))]
        upsets.append({"index": index, "table": "target", "register": name, "bit": bit,
                       "offset": rng.randrange(FRAME), "condition": condition, **draw_condition(rng, condition)})

    extra_rng = random.Random(seed + 1)
    extra_bits = {}
    for table, belongs in EXTRA_TABLES.items():
        extra_bits[table] = [(name, bit) for name in sorted(widths) if belongs(name) for bit in range(widths[name])]
        for _ in range(EXTRA_UPSETS):
            name, bit = extra_bits[table][extra_rng.randrange(len(extra_bits[table]))]
            condition = extra_rng.choices(list(CONDITIONS), weights=list(CONDITIONS.values()))[0]
            upsets.append({"index": len(upsets), "table": table, "register": name, "bit": bit,
                           "offset": extra_rng.randrange(FRAME), "condition": condition,
                           **draw_condition(extra_rng, condition)})
    return bits, {table: len(found) for table, found in extra_bits.items()}, upsets


def deal(upsets, shares):
    """Shares of the drawn upsets for parallel runs, dealt in turn over the
    upsets of each condition in index order, so every share gets about the
    same number of each condition. The draws themselves do not change."""
    order = sorted(upsets, key=lambda record: (list(CONDITIONS).index(record["condition"]), record["index"]))
    return [[record for position, record in enumerate(order) if position % shares == share]
            for share in range(shares)]


def first_of_each_condition(records, limit):
    """The first limit upsets of each condition, for a short run."""
    kept, taken = [], dict.fromkeys(CONDITIONS, 0)
    for record in records:
        if taken[record["condition"]] < limit:
            taken[record["condition"]] += 1
            kept.append(record)
    return kept


class Campaign:
    twins_class = Twins

    def __init__(self, tb, seed, lines=None):
        self.tb = tb
        self.seed = seed
        self.lines = lines
        self.twins = None
        self.apb = None
        self.mirror = None
        self.aliases = None
        self.results = []
        self.resync_failures = []
        self.controls = 0
        self.started = time.monotonic()
        self.block_times = {}
        self.moves = []
        self.counters_now = None

    def log(self, text):
        self.tb._log.info(f"{text}, {time.monotonic() - self.started:.0f} s")

    async def bring_up(self):
        tb = self.tb
        Clock(tb.clk, 3, unit="ns", impl="gpi").start()
        tb.rst_n.value = 0
        tb.presetn.value = 0
        tb.en_pin_i.value = 1
        tb.psel.value = 0
        tb.penable.value = 0
        tb.pwrite.value = 0
        tb.paddr.value = 0
        tb.pwdata.value = 0
        self.twins = self.twins_class(tb, 0.0)
        await RisingEdge(tb.clk)
        self.twins.start()
        await ClockCycles(tb.clk, 10)
        tb.rst_n.value = 1
        tb.presetn.value = 1
        await ClockCycles(tb.clk, 10)
        self.apb = ApbMaster(ApbBus.from_entity(tb), tb.clk)

    async def write(self, address, value):
        await self.apb.write(address, value)

    async def read(self, address):
        data = await self.apb.read(address)
        if isinstance(data, bytes):
            return int.from_bytes(data, "little")
        return int(data)

    async def run_clocks(self, count):
        await ClockCycles(self.tb.clk, count)

    async def run(self, seconds):
        await self.run_clocks(clocks_for(seconds))

    async def counters(self):
        return {name: await self.read(address) for name, address in COUNTERS.items()}

    async def commit(self, writes):
        for address, value in writes:
            await self.write(address, value)
        await self.write(COMMIT, 1)
        for _ in range(100):
            if await self.read(COMMIT) == 0:
                return
        raise AssertionError("commit still pending after 100 reads")

    # one upset

    async def upset(self, record, target):
        """Deposit at the drawn clock of update target, follow the upset until
        the twins agree again or the window ends, then resynchronize."""
        twins = self.twins
        tb = self.tb
        await twins.until_update(target - LEAD_UPDATES)

        # the twins must agree on every output up to the deposit
        quiet = Watch(twins.clock)
        twins.watch = quiet
        handle = resolve_any(tb.u_dut, record["register"], self.aliases)
        if self.counters_now is None:
            self.counters_now = await self.counters()
        counters_before = self.counters_now
        flipped = {}
        offset = record["offset"]

        def at_offset(clock):
            if twins.updates > target + 1:
                return True
            return twins.updates == target + 1 and clock - twins.update_clocks[-1] >= offset

        def deposit():
            flipped["old"] = flip_bit(handle, record["bit"])
            flipped["at"] = (twins.updates - 1 - target, twins.clock - twins.update_clocks[-1])
            twins.watch = Watch(twins.clock + 1)

        await twins.at_end_of(at_offset, deposit)
        if quiet.first_difference is not None or quiet.worst > 0.0:
            self.resync_failures.append((record["index"], sorted(quiet.differing), quiet.worst))
        watch = twins.watch

        end = watch.deposit_clock + WINDOW
        check = watch.deposit_clock + SETTLE_CHECK
        warn = 0
        warn_cleared = False
        while twins.clock < end:
            await self.run_clocks(max(1, min(check, end) - twins.clock))
            if watch.detect_clock is not None and not warn_cleared and watch.update_deadline is not None:
                warn |= await self.read(WARN)
                await self.write(WARN, WARN_ALL)
                warn_cleared = True
            if twins.clock >= check:
                if watch.last_outside is None or twins.clock - watch.last_outside > FRAME:
                    if plants_agree(twins) and not self.mirror.differences(skip=("u_tlm.",)):
                        break
                check = twins.clock + SETTLE_STEP
        twins.watch = None

        warn |= await self.read(WARN)
        fault = await self.read(FAULT)
        counters_after = await self.counters()
        counted = {key: counters_after[key] - counters_before[key]
                   for key in counters_after if counters_after[key] != counters_before[key]}
        detected_in_time = (watch.detect_clock is not None and watch.update_deadline is not None
                            and watch.detect_clock <= watch.update_deadline + 1)
        return_clocks = 0 if watch.last_outside is None else watch.last_outside + 1 - watch.deposit_clock
        result = {
            **record,
            "old": flipped["old"],
            "deposited_at": flipped["at"],
            "outcome": classify(watch, detected_in_time),
            "outputs_differing": sorted(watch.differing),
            "first_difference_clocks": None if watch.first_difference is None
            else watch.first_difference - watch.deposit_clock,
            "first_difference_by_net": watch.first_by_net,
            "detect_clocks": None if watch.detect_clock is None else watch.detect_clock - watch.deposit_clock,
            "deadline_clocks": None if watch.update_deadline is None
            else watch.update_deadline + 1 - watch.deposit_clock,
            "warn": [label for position, label in WARN_CHECKS.items() if warn >> position & 1],
            "fault": [label for position, label in enumerate(FAULT_NAMES) if fault >> position & 1],
            "counters": counted,
            "deviation_mv": round(watch.worst * 1e3, 4),
            "return_us": round(return_clocks * CLOCK_PERIOD * 1e6, 3),
            "window_clocks": twins.clock - watch.deposit_clock,
            "ref_irq": watch.ref_irq,
        }
        self.results.append(result)
        if self.lines is not None:
            self.lines.write(json.dumps({"kind": "upset", **result}) + "\n")
        self.log(f"upset {record['index']} ({record['table']}, {record['condition']}) "
                 f"{record['register']}[{record['bit']}]: {result['outcome']}, {result['deviation_mv']} mV, "
                 f"{result['window_clocks']} clocks")
        if result["outcome"] not in COVERED:
            tb._log.info(f"upset {record['index']}: {result}")

        # hand the upset twin the upset-free state and clear what it flagged
        def resynchronize():
            self.mirror.copy()
            copy_board(twins.ref, twins.dut)

        await twins.at_end_of(lambda clock: True, resynchronize)
        await self.write(WARN, WARN_ALL)
        # the counts as the next upset starts from them, read here so that
        # the reads do not stand between a condition and its deposit
        self.counters_now = await self.counters()
        if len(self.results) % CONTROL_EVERY == 0:
            await self.control_window()

    async def control_window(self):
        """A whole window with no deposit checks the copy itself."""
        twins = self.twins
        control = Watch(twins.clock)
        twins.watch = control
        registers = []
        while twins.clock < control.deposit_clock + WINDOW:
            await self.run_clocks(FRAME)
            if control.first_by_net and not registers:
                registers = self.mirror.differences(skip=("u_tlm.",))[:20]
        twins.watch = None
        if control.first_by_net or control.worst > 0.0:
            self.resync_failures.append(("control", control.first_by_net, control.worst, registers))
        self.controls += 1

    async def run_planned(self, planned):
        """Upsets as (target update, record) in time order. Those whose
        target has passed, or comes too soon, are handed back for the next
        run of the condition."""
        deferred = []
        for target, record in sorted(planned, key=lambda item: item[0]):
            if target < self.twins.updates + LEAD_UPDATES:
                deferred.append(record)
                continue
            await self.upset(record, target)

        # a run that places none would repeat forever, because the next run
        # starts from the same origin
        assert not planned or len(deferred) < len(planned), (
            f"upsets {[record['index'] for record in deferred]} cannot be placed in their condition")
        return deferred

    # conditions

    async def steady_block(self, pending):
        for record in pending:
            await self.upset(record, self.twins.updates + LEAD_UPDATES + 1)

    async def dvid_block(self, pending):
        """Pairs of DVID ramps at the reset slew, 0.75 V to 0.85 V and back,
        each upset a drawn number of updates after the commit of its ramp."""
        runs = 0
        waiting = {direction: [record for record in pending if record["direction"] == direction]
                   for direction in ("up", "down")}
        while waiting["up"] or waiting["down"]:
            for direction, vid in (("up", VID_HIGH), ("down", VID_RESET)):
                await self.write(VID, vid)
                await self.write(COMMIT, 1)
                origin = self.twins.updates
                waiting[direction] = await self.run_planned(
                    [(origin + record["delay"], record) for record in waiting[direction]])
                await self.twins.until_update(origin + DVID_SPAN)
                await self.run(DVID_REST)
            runs += 1
        return runs

    async def step_block(self, pending):
        """0 to 150 A at 1 A/ns, eight fixed phases, from a settled 0 A; each
        upset a drawn number of updates after the step, within 30 us."""
        twins = self.twins
        runs = 0
        while pending:
            origin = twins.updates + LEAD_UPDATES + 2
            start = twins.time_of_update(origin)
            twins.set_load(Waveform.steps(0.0, [(start, STEP_HIGH, STEP_SLEW)]))
            pending = await self.run_planned([(origin + record["delay"], record) for record in pending])
            await twins.until_update(origin + STEP_SPAN)
            release = (twins.clock + 1) * CLOCK_PERIOD
            twins.set_load(Waveform.steps(STEP_HIGH, [(release, 0.0, STEP_SLEW)]))
            await self.run(STEP_REST)
            runs += 1
        return runs

    def ramp_wave(self, origin):
        start = self.twins.time_of_update(origin)
        top = start + RAMP_TIME
        return Waveform([(start, RAMP_LOW), (top, RAMP_HIGH), (top + RAMP_HOLD, RAMP_HIGH),
                         (top + RAMP_HOLD + RAMP_TIME, RAMP_LOW)])

    async def ramp_block(self, pending):
        """Phase adds and drops on a 10 to 100 A ramp and back at 4 A/us, with
        the phase manager on and a 5 us dwell. A first ramp without upsets finds the
        updates of the count changes, and each upset falls a drawn number of
        updates before or after one of them."""
        twins = self.twins
        length = int(round((2 * RAMP_TIME + RAMP_HOLD + RAMP_REST) / (FRAME * CLOCK_PERIOD)))

        # survey
        origin = twins.updates + LEAD_UPDATES + 2
        twins.set_load(self.ramp_wave(origin))
        twins.enable_log = []
        twins._enabled = None
        await twins.until_update(origin + length)
        log = twins.enable_log
        twins.enable_log = None
        self.moves = [(index - origin, count) for index, count in log[1:]]
        moves = [index for index, _ in self.moves]
        assert moves, f"no count change on the survey ramp: {log}"
        self.log(f"count changes of the survey ramp (update, count): {self.moves}")

        runs = 0
        while pending:
            origin = twins.updates + LEAD_UPDATES + 2
            twins.set_load(self.ramp_wave(origin))
            planned = [(origin + moves[record["move"] % len(moves)] + record["delay"], record) for record in pending]
            pending = await self.run_planned(planned)
            await twins.until_update(origin + length)
            runs += 1
        return runs

    async def block(self, name, runner, pending):
        started = time.monotonic()
        clock = self.twins.clock
        runs = await runner(pending)
        self.block_times[name] = {"upsets": len(pending), "runs": runs,
                                  "simulated_us": round((self.twins.clock - clock) * CLOCK_PERIOD * 1e6, 1),
                                  "wall_s": round(time.monotonic() - started, 1)}
        self.log(f"{name}: {self.block_times[name]}")


def summary(results):
    outcomes = {}
    for record in results:
        outcomes[record["outcome"]] = outcomes.get(record["outcome"], 0) + 1
    covered = sum(outcomes.get(outcome, 0) for outcome in COVERED)
    worst = max(results, key=lambda record: record["deviation_mv"])
    slowest = max(results, key=lambda record: record["return_us"])
    return {
        "upsets": len(results),
        "outcomes": outcomes,
        "masked_or_detected_fraction": round(covered / len(results), 4),
        "worst_deviation_mv": worst["deviation_mv"],
        "worst_deviation_upset": f"{worst['register']}[{worst['bit']}]" if worst["deviation_mv"] else None,
        "longest_return_us": slowest["return_us"],
        "longest_return_upset": f"{slowest['register']}[{slowest['bit']}]" if slowest["return_us"] else None,
        "ref_irq_windows": sum(1 for record in results if record["ref_irq"]),
    }


@cocotb.test()
async def test_upset_campaign(dut):
    """One share of the 300 single-bit upsets in the compensator and phase
    manager against an upset-free twin, spread over a load step, phase moves,
    steady load and DVID ramps, with its share of the upsets in the other
    supervisory state. The merge of the shares gives the figures."""
    tb = dut
    seed = int(os.environ["COCOTB_RANDOM_SEED"])
    share = int(os.environ.get("EVR_UPSET_SHARE", "1"))
    shares = int(os.environ.get("EVR_UPSET_SHARES", "1"))
    limit = int(os.environ["EVR_UPSET_LIMIT"]) if os.environ.get("EVR_UPSET_LIMIT") else None
    assert 1 <= share <= shares, f"share {share} of {shares}"
    widths, memories, aliases = list_flops()
    bits, extra_bits, upsets = draw_upsets(widths, seed)
    given = deal(upsets, shares)[share - 1]
    if limit is not None:
        given = first_of_each_condition(given, limit)

    # one line per finished upset, so a share that stops leaves what it ran
    lines = SHARE_FILE.open("w", buffering=1)
    lines.write(json.dumps({"kind": "share", "seed": seed, "share": share, "shares": shares, "limit": limit,
                            "flop_bits_drawn_from": len(bits), "extra_bits": extra_bits,
                            "drawn": upsets, "given": [record["index"] for record in given]}) + "\n")
    campaign = Campaign(tb, seed, lines)
    campaign.aliases = aliases
    campaign.log(f"seed {seed}, share {share} of {shares}: {len(given)} of {len(upsets)} upsets, "
                 f"{len(widths)} registers, {len(bits)} bits in the checked units, extra tables {extra_bits}")

    await campaign.bring_up()
    twins = campaign.twins
    campaign.mirror = StateMirror(tb.u_ref, tb.u_dut, widths, memories, aliases)
    campaign.log(f"registers the simulator does not show: {campaign.mirror.hidden}")

    # soft start into no load, then a slow ramp to the steady load
    await campaign.write(IRQ_FAULT_EN, FAULT_ALL)
    await campaign.write(IRQ_WARN_EN, sum(1 << bit for bit in WARN_CHECKS))
    await campaign.write(CTRL, 1)
    for _ in range(300):
        await campaign.run(1e-6)
        if twins.reads["pgood_o"][0]():
            break
    assert twins.reads["pgood_o"][0](), "pgood_o never rose on the upset-free twin"
    campaign.log(f"power good at clock {twins.clock}")
    ramp_start = (twins.clock + 10) * CLOCK_PERIOD
    twins.set_load(Waveform([(ramp_start, 0.0), (ramp_start + LOAD_A / 1e7, LOAD_A)]))
    await campaign.run(60e-6)
    await campaign.write(WARN, WARN_ALL)
    await campaign.run_clocks(QUIET)
    assert not twins.outputs(), f"twins differ before any upset: {twins.outputs()}"
    campaign.log(f"steady at {LOAD_A} A at clock {twins.clock}")
    steady_mv = abs(twins.ref.plant.vout - VID_RESET * VOUT_LSB) * 1e3

    # the bench's own control: with no deposit the twins must stay identical
    await campaign.control_window()

    by_condition = {name: [record for record in given if record["condition"] == name] for name in CONDITIONS}
    await campaign.block("steady", campaign.steady_block, by_condition["steady"])
    await campaign.block("dvid", campaign.dvid_block, by_condition["dvid"])

    # down to a settled 0 A for the load steps
    down = (twins.clock + 10) * CLOCK_PERIOD
    twins.set_load(Waveform([(down, LOAD_A), (down + 20e-6, 0.0)]))
    await campaign.run(20e-6 + STEP_REST)
    await campaign.block("step", campaign.step_block, by_condition["step"])

    # phase manager on with a shorter dwell, settled at the low end of the ramp
    up = (twins.clock + 10) * CLOCK_PERIOD
    twins.set_load(Waveform([(up, 0.0), (up + 5e-6, RAMP_LOW)]))
    await campaign.commit([(PHASE_CFG, 0x5FF), (PH_TIMING, (0x5161 << 16) | RAMP_DWELL)])
    await campaign.run(80e-6)
    await campaign.write(WARN, WARN_ALL)
    await campaign.block("ramp", campaign.ramp_block, by_condition["ramp"])

    ran = sorted(record["index"] for record in campaign.results)
    lines.write(json.dumps({"kind": "end", "ran": len(ran), "survey_moves": campaign.moves,
                            "steady_error_mv": round(steady_mv, 3), "blocks": campaign.block_times,
                            "control_windows_after_copy": campaign.controls,
                            "resync_failures": campaign.resync_failures, "unknown_reads": len(twins.unknown),
                            "run_time_s": round(time.monotonic() - campaign.started, 1)}) + "\n")
    lines.close()
    campaign.log(f"share {share} of {shares}: {len(ran)} upsets, {campaign.block_times}")

    assert ran == sorted(record["index"] for record in given), f"{len(ran)} of the {len(given)} upsets given ran"
    assert not twins.unknown, f"X or Z on {len(twins.unknown)} compared reads"
    assert not campaign.resync_failures, f"twins differed before an upset: {campaign.resync_failures[:5]}"
