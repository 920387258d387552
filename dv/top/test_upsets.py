import bisect
import json
import random
import time
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from pins import Board, make_reader
from plant import CLOCK_PERIOD, BuckPlant, load_step
from twins import Prefixed, StateMirror, copy_board, flip_bit, list_flops, resolve_any

RESULTS_DIR = Path(__file__).resolve().parents[2] / "build" / "upsets"
MAKE_TARGET = "make upsets"

# registers, from the register map
CTRL = 0x008
FAULT = 0x014
WARN = 0x018
IRQ_FAULT_EN = 0x01C
IRQ_WARN_EN = 0x020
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
WARN_CHECKS = {12: "VIOLATION", 13: "REJECT", 14: "ROLLBACK", 15: "TMR"}
WARN_ALL = (1 << 18) - 1
FAULT_NAMES = ["OVP", "UVP", "OCP", "PHASE_OCP", "OT", "ADC", "CFG", "RPR", "RPR_STOP", "NO_PHASE", "RETRY"]
VID_RESET = 1500
VOUT_LSB = 0.5e-3
FRAME = 16

# campaign
UPSETS = 300
SEED = 20261220
UNITS = ("u_pid.", "g_rpr.u_rpr.", "u_phmgr.")
LOAD_A = 100.0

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
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        falling = FallingEdge(self.tb.clk)
        while True:
            await falling
            self.cycle()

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
        if ref_irq():
            self.ref_irq = True
        if dut_irq() and self.detect_clock is None:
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


class Campaign:
    def __init__(self, tb):
        self.tb = tb
        self.twins = None
        self.apb = None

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
        self.twins = Twins(tb, 0.0)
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

    async def counters(self):
        return {name: await self.read(address) for name, address in COUNTERS.items()}


def plants_agree(twins):
    """Plants equal to well below any figure measured here."""
    ref = twins.ref.plant
    dut = twins.dut.plant
    currents = max(abs(a - b) for a, b in zip(ref.current, dut.current))
    return currents < 1e-3 and abs(ref.vout - dut.vout) < 1e-6


def pick_targets(widths, rng, count):
    """Registers and bits drawn uniformly over the flop bits of the checked units."""
    bits = []
    for name in sorted(widths):
        if name.startswith(UNITS):
            bits.extend((name, bit) for bit in range(widths[name]))
    return bits, [bits[rng.randrange(len(bits))] for _ in range(count)]


COVERED = ("masked", "masked and flagged", "detected")


def classify(watch, detected_in_time):
    if watch.first_difference is None:
        return "masked" if watch.detect_clock is None else "masked and flagged"
    if detected_in_time:
        return "detected"
    if watch.detect_clock is not None:
        return "detected late"
    return "missed"


@cocotb.test()
async def test_upset_campaign(dut):
    """300 single-bit upsets in the compensator and phase manager against an upset-free twin."""
    tb = dut
    started = time.monotonic()
    widths, memories, aliases = list_flops()
    rng = random.Random(SEED)
    bits, draws = pick_targets(widths, rng, UPSETS)
    offsets = [rng.randrange(FRAME) for _ in range(UPSETS)]
    dut._log.info(f"{len(widths)} registers, {len(bits)} bits in the checked units")

    campaign = Campaign(tb)
    await campaign.bring_up()
    twins = campaign.twins
    mirror = StateMirror(tb.u_ref, tb.u_dut, widths, memories, aliases)
    dut._log.info(f"registers the simulator does not show: {mirror.hidden}")

    # soft start into no load, then a slow ramp to the steady load
    await campaign.write(IRQ_FAULT_EN, FAULT_ALL)
    await campaign.write(IRQ_WARN_EN, sum(1 << bit for bit in WARN_CHECKS))
    await campaign.write(CTRL, 1)
    for _ in range(300):
        await campaign.run_clocks(clocks_for(1e-6))
        if twins.reads["pgood_o"][0]():
            break
    assert twins.reads["pgood_o"][0](), "pgood_o never rose on the upset-free twin"
    dut._log.info(f"power good at clock {twins.clock}, {time.monotonic() - started:.0f} s")
    ramp_start = (twins.clock + 10) * CLOCK_PERIOD
    for board in (twins.ref, twins.dut):
        board.plant.load_wave = load_step(ramp_start, 0.0, LOAD_A, 0.01)
    await campaign.run_clocks(clocks_for(60e-6))
    await campaign.write(WARN, WARN_ALL)
    await campaign.run_clocks(QUIET)
    assert not twins.outputs(), f"twins differ before any upset: {twins.outputs()}"
    dut._log.info(f"steady at {LOAD_A} A at clock {twins.clock}, {time.monotonic() - started:.0f} s")
    steady_mv = abs(twins.ref.plant.vout - VID_RESET * VOUT_LSB) * 1e3

    # the bench's own control: with no deposit the twins must stay identical
    control = Watch(twins.clock)
    twins.watch = control
    await campaign.run_clocks(CONTROL)
    twins.watch = None
    assert control.first_difference is None and control.worst == 0.0 and not control.first_by_net, (
        f"twins parted with no upset: {control.first_by_net}, {control.worst * 1e3} mV"
    )

    results = []
    resync_failures = []
    controls = 0
    for index, ((name, bit), offset) in enumerate(zip(draws, offsets)):
        # the twins must agree on every output for a quiet stretch first
        quiet = Watch(twins.clock)
        twins.watch = quiet
        await campaign.run_clocks(QUIET)
        if quiet.first_difference is not None or quiet.worst > 0.0:
            resync_failures.append((index, sorted(quiet.differing), quiet.worst))

        # the deposit lands at the end of the drawn clock of the update
        handle = resolve_any(tb.u_dut, name, aliases)
        counters_before = await campaign.counters()
        flipped = {}

        def at_offset(clock):
            return bool(twins.update_clocks) and clock - twins.update_clocks[-1] == offset

        def deposit():
            flipped["old"] = flip_bit(handle, bit)
            twins.watch = Watch(twins.clock + 1)

        await twins.at_end_of(at_offset, deposit)
        watch = twins.watch
        old = flipped["old"]

        # follow the upset until the twins agree again or the window ends
        end = watch.deposit_clock + WINDOW
        check = watch.deposit_clock + SETTLE_CHECK
        warn = 0
        warn_cleared = False
        while twins.clock < end:
            await campaign.run_clocks(max(1, min(check, end) - twins.clock))
            if watch.detect_clock is not None and not warn_cleared and watch.update_deadline is not None:
                warn |= await campaign.read(WARN)
                await campaign.write(WARN, WARN_ALL)
                warn_cleared = True
            if twins.clock >= check:
                if watch.last_outside is None or twins.clock - watch.last_outside > FRAME:
                    if plants_agree(twins) and not mirror.differences(skip=("u_tlm.",)):
                        break
                check = twins.clock + SETTLE_STEP
        twins.watch = None

        warn |= await campaign.read(WARN)
        fault = await campaign.read(FAULT)
        counters_after = await campaign.counters()
        counted = {
            key: counters_after[key] - counters_before[key]
            for key in counters_after
            if counters_after[key] != counters_before[key]
        }
        detected_in_time = (
            watch.detect_clock is not None
            and watch.update_deadline is not None
            and watch.detect_clock <= watch.update_deadline + 1
        )
        return_clocks = 0 if watch.last_outside is None else watch.last_outside + 1 - watch.deposit_clock
        record = {
            "index": index,
            "register": name,
            "bit": bit,
            "old": old,
            "update_clock": offset,
            "outcome": classify(watch, detected_in_time),
            "outputs_differing": sorted(watch.differing),
            "first_difference_clocks": None
            if watch.first_difference is None
            else watch.first_difference - watch.deposit_clock,
            "first_difference_by_net": watch.first_by_net,
            "detect_clocks": None if watch.detect_clock is None else watch.detect_clock - watch.deposit_clock,
            "deadline_clocks": None
            if watch.update_deadline is None
            else watch.update_deadline + 1 - watch.deposit_clock,
            "warn": [label for position, label in WARN_CHECKS.items() if warn >> position & 1],
            "fault": [label for position, label in enumerate(FAULT_NAMES) if fault >> position & 1],
            "counters": counted,
            "deviation_mv": round(watch.worst * 1e3, 4),
            "return_us": round(return_clocks * CLOCK_PERIOD * 1e6, 3),
            "window_clocks": twins.clock - watch.deposit_clock,
            "ref_irq": watch.ref_irq,
        }
        results.append(record)
        dut._log.info(
            f"upset {index} {name}[{bit}]: {record['outcome']}, {record['deviation_mv']} mV, "
            f"{record['window_clocks']} clocks, {time.monotonic() - started:.0f} s"
        )
        if record["outcome"] not in COVERED:
            dut._log.info(f"upset {index}: {record}")

        # hand the upset twin the upset-free state and clear what it flagged
        def resynchronize():
            mirror.copy()
            copy_board(twins.ref, twins.dut)

        await twins.at_end_of(lambda clock: True, resynchronize)
        await campaign.write(WARN, WARN_ALL)

        # now and then a whole window with no deposit checks the copy itself
        if index % CONTROL_EVERY == CONTROL_EVERY - 1:
            control = Watch(twins.clock)
            twins.watch = control
            registers = []
            while twins.clock < control.deposit_clock + WINDOW:
                await campaign.run_clocks(FRAME)
                if control.first_by_net and not registers:
                    registers = mirror.differences(skip=("u_tlm.",))[:20]
            twins.watch = None
            if control.first_by_net or control.worst > 0.0:
                resync_failures.append((index, control.first_by_net, control.worst, registers))
            controls += 1

    # figures
    outcomes = {}
    for record in results:
        outcomes[record["outcome"]] = outcomes.get(record["outcome"], 0) + 1
    covered = sum(outcomes.get(outcome, 0) for outcome in COVERED)
    fraction = covered / len(results)
    worst = max(results, key=lambda record: record["deviation_mv"])
    slowest = max(results, key=lambda record: record["return_us"])
    uncovered = [
        {key: record[key] for key in ("register", "bit", "outcome", "first_difference_by_net", "detect_clocks",
                                      "deviation_mv", "return_us", "warn", "fault")}
        for record in results
        if record["outcome"] not in COVERED
    ]
    figures = {
        "make_target": MAKE_TARGET,
        "upsets": len(results),
        "seed": SEED,
        "load_a": LOAD_A,
        "flop_bits_drawn_from": len(bits),
        "outcomes": outcomes,
        "masked_or_detected_fraction": round(fraction, 4),
        "masked_or_detected_target": COVERED_TARGET,
        "worst_deviation_mv": worst["deviation_mv"],
        "worst_deviation_upset": f"{worst['register']}[{worst['bit']}]" if worst["deviation_mv"] else None,
        "deviation_limit_mv": DEVIATION_LIMIT * 1e3,
        "longest_return_us": slowest["return_us"],
        "longest_return_upset": f"{slowest['register']}[{slowest['bit']}]" if slowest["return_us"] else None,
        "return_limit_us": RETURN_LIMIT * 1e6,
        "return_band_mv": RETURN_BAND * 1e3,
        "steady_error_mv": round(steady_mv, 3),
        "neither_masked_nor_detected": uncovered,
        "control_windows_after_copy": controls,
        "resync_failures": resync_failures,
        "unknown_reads": len(twins.unknown),
        "run_time_s": round(time.monotonic() - started, 1),
    }
    RESULTS_DIR.mkdir(parents=True, exist_ok=True)
    (RESULTS_DIR / "upsets.json").write_text(json.dumps(figures, indent=2) + "\n")
    (RESULTS_DIR / "upsets_each.json").write_text(json.dumps(results, indent=1) + "\n")
    dut._log.info(f"upsets: { {k: v for k, v in figures.items() if k != 'neither_masked_nor_detected'} }")
    for record in uncovered:
        dut._log.info(f"neither masked nor detected: {record}")

    assert not twins.unknown, f"X or Z on {len(twins.unknown)} compared reads"
    assert not resync_failures, f"twins differed before an upset: {resync_failures[:5]}"
    assert fraction >= COVERED_TARGET, f"{fraction:.2%} masked or detected within two updates, {len(uncovered)} not"
    assert worst["deviation_mv"] <= DEVIATION_LIMIT * 1e3, (
        f"{worst['register']}[{worst['bit']}] moved Vout {worst['deviation_mv']} mV from the upset-free run"
    )
    assert slowest["return_us"] <= RETURN_LIMIT * 1e6, (
        f"{slowest['register']}[{slowest['bit']}] kept Vout outside 1% for {slowest['return_us']} us"
    )
