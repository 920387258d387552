import json
from pathlib import Path

import cocotb

import regmap
from pins import make_reader
from plant import CLOCK_PERIOD, Waveform
from test_upsets import (
    COVERED,
    CTRL,
    DEVIATION_LIMIT,
    FAULT_ALL,
    IRQ_FAULT_EN,
    IRQ_WARN_EN,
    LEAD_UPDATES,
    LOAD_A,
    QUIET,
    RETURN_LIMIT,
    STEP_HIGH,
    STEP_REST,
    STEP_SLEW,
    WARN,
    WARN_ALL,
    WARN_CHECKS,
    Campaign,
    Twins,
)
from twins import StateMirror, list_flops, resolve

RESULTS_DIR = Path(__file__).resolve().parents[2] / "build" / "shadow_inputs"
MAP = regmap.RegMap()
FRAME = MAP.const("FRAME_LEN")
GUARD = MAP.get("RPR_GUARD", "GUARD", MAP.reset("RPR_GUARD"))
DMIN = MAP.get("DUTY_LIMIT", "DMIN", MAP.reset("DUTY_LIMIT"))
DMAX = MAP.get("DUTY_LIMIT", "DMAX", MAP.reset("DUTY_LIMIT"))
LATENCY_LIMIT = 10

# captured error and Vin codes of the main and of each shadow channel, with
# the bits whose outcome "Shadow inputs" gives: the sign bit and the top
# magnitude bit of an error code, the top bit of a Vin code; and the copies
# of the run and hold flags in each channel
ERROR_BITS = (8, 7)
VIN_BITS = (9,)
MAIN_CAPTURES = (("u_adc_if.err_s0_q", ERROR_BITS), ("u_adc_if.vin_q", VIN_BITS))
SHADOW_CAPTURES = (
    ("g_rpr.u_rpr.u_lower.err_s0", ERROR_BITS),
    ("g_rpr.u_rpr.u_lower.vin_s0", VIN_BITS),
    ("g_rpr.u_rpr.u_upper.err_s0", ERROR_BITS),
    ("g_rpr.u_rpr.u_upper.vin_s0", VIN_BITS),
    ("g_rpr.u_rpr.u_lower.run_s0", (0,)),
    ("g_rpr.u_rpr.u_lower.hold_s0", (0,)),
    ("g_rpr.u_rpr.u_upper.run_s0", (0,)),
    ("g_rpr.u_rpr.u_upper.hold_s0", (0,)),
)

# the warning that "Shadow inputs" names for an upset that is not masked
MAIN_WARNINGS = ("VIOLATION",)
SHADOW_WARNINGS = ("REJECT", "VIOLATION")
MASKED = ("masked", "masked and flagged")

# the clock after edge 0, in which the captured codes are first read
CAPTURE_OFFSET = 1

# after edge 3 every read of the error captures of the update is done, or
# outvoted by the majorities of evr_rpr, so an upset there is masked
MASKED_OFFSET = 4

# a pipeline register after its last read of the update: right after edge 2,
# and after every edge of the update that reads the main state
REPAIR_REGISTER = "u_pid.kd_eprev_s1"
REPAIR_OFFSETS = (3, 10)

# updates from the start of a 0 to 150 A step to the update of the upset
STEP_DELAYS = (3, 12)


class Recorded(Twins):
    """The twins with the voted commands, the PWM load strobe, the shadow
    pair and the repair nets of the upset copy kept clock by clock."""

    def __init__(self, tb, load):
        super().__init__(tb, load)

        def reader(handle):
            return make_reader(handle, self.unknown.append)

        self.command_valid = reader(tb.u_ref.rpr_vld_s7)
        self.command = (reader(tb.u_ref.rpr_duty_s7), reader(tb.u_dut.rpr_duty_s7))
        self.load = reader(tb.u_ref.dpwm_load)
        self.state_error = reader(tb.u_dut.pid_state_err)
        self.rollback = reader(tb.u_dut.rpr_rollback)
        self.pair = (reader(tb.u_dut.g_rpr.u_rpr.u_lower.duty_o), reader(tb.u_dut.g_rpr.u_rpr.u_upper.duty_o))
        self.commands = []
        self.load_clocks = []
        self.state_errors = []
        self.rollbacks = []

    def cycle(self):
        clock = self.clock
        if self.command_valid():
            self.commands.append((clock, self.command[0](), self.command[1](), self.pair[0](), self.pair[1]()))
        if self.load():
            self.load_clocks.append(clock)
        if self.state_error():
            self.state_errors.append(clock)
        if self.rollback():
            self.rollbacks.append(clock)
        super().cycle()


class ShadowRun(Campaign):
    twins_class = Recorded

    async def regulate(self):
        """Soft start into no load, a slow ramp to the steady load, and both
        twins equal on every compared output."""
        twins = self.twins
        widths, memories, aliases = list_flops()
        self.aliases = aliases
        self.mirror = StateMirror(self.tb.u_ref, self.tb.u_dut, widths, memories, aliases)
        await self.write(IRQ_FAULT_EN, FAULT_ALL)
        await self.write(IRQ_WARN_EN, sum(1 << bit for bit in WARN_CHECKS))
        await self.write(CTRL, 1)
        for _ in range(300):
            await self.run(1e-6)
            if twins.reads["pgood_o"][0]():
                break
        assert twins.reads["pgood_o"][0](), "pgood_o never rose on the upset-free twin"
        ramp_start = (twins.clock + 10) * CLOCK_PERIOD
        twins.set_load(Waveform([(ramp_start, 0.0), (ramp_start + LOAD_A / 1e7, LOAD_A)]))
        await self.run(60e-6)
        await self.write(WARN, WARN_ALL)
        await self.run_clocks(QUIET)
        assert not twins.outputs(), f"twins differ before any upset: {twins.outputs()}"

    async def deposit(self, register, bit, offset, target=None, condition="steady"):
        """One upset at the given clock of an update; the clock of the deposit."""
        if target is None:
            target = self.twins.updates + LEAD_UPDATES + 1
        record = {"index": len(self.results), "table": "shadow inputs", "register": register, "bit": bit,
                  "offset": offset, "condition": condition}
        await self.upset(record, target)
        late, within = self.results[-1]["deposited_at"]
        return self.twins.update_clocks[target + late] + within


def present(tb, names):
    missing = []
    for name in names:
        try:
            resolve(tb.u_dut, name)
        except AttributeError:
            missing.append(name)
    return missing


def latency_figures(twins, since):
    """Clocks from the edge that samples the error valid to the PWM load edge."""
    loads = twins.load_clocks
    latencies = []
    missing = []
    position = 0
    end = twins.clock - FRAME
    for clock in twins.update_clocks:
        if clock < since or clock >= end:
            continue
        while position < len(loads) and loads[position] <= clock:
            position += 1
        if position < len(loads) and loads[position] < clock + FRAME:
            # valid high in clock d is sampled at edge d + 1, and the strobe
            # first seen in clock m follows the load edge m
            latencies.append(loads[position] - (clock + 1))
        else:
            missing.append(clock)
    return latencies, missing


def verdict(result):
    """Masked or detected within two updates, as the upset target counts
    them, or else a Vout move inside its bound of the upset-free run."""
    if result["outcome"] in COVERED:
        return result["outcome"]
    if result["deviation_mv"] <= DEVIATION_LIMIT * 1e3 and result["return_us"] <= RETURN_LIMIT * 1e6:
        return "masked within the Vout bound"
    return result["outcome"]


def commands_outside(twins):
    return [(clock, dut) for clock, _, dut, _, _ in twins.commands if not DMIN <= dut <= DMAX]


def write_figures(name, figures):
    RESULTS_DIR.mkdir(parents=True, exist_ok=True)
    (RESULTS_DIR / f"{name}.json").write_text(json.dumps(figures, indent=1) + "\n")


async def capture_upsets(dut, registers, warnings, name):
    run = ShadowRun(dut, 0)
    await run.bring_up()
    missing = present(dut, [register for register, _ in registers])
    assert not missing, f"registers not found in evr_top: {missing}"
    await run.regulate()
    twins = run.twins
    steady = twins.clock

    made = []
    for register, bits in registers:
        for bit in bits:
            clock = await run.deposit(register, bit, CAPTURE_OFFSET)
            made.append((register, bit, CAPTURE_OFFSET, clock))
    for register, bits in registers:
        if bits == ERROR_BITS:
            for bit in bits:
                clock = await run.deposit(register, bit, MASKED_OFFSET)
                made.append((register, bit, MASKED_OFFSET, clock))
    latencies, missing_loads = latency_figures(twins, steady)

    rows = []
    for (register, bit, offset, clock), result in zip(made, run.results):
        rows.append({"register": register, "bit": bit, "offset": offset, "clock": clock, "verdict": verdict(result),
                     **{key: result[key] for key in ("outcome", "deviation_mv", "return_us", "detect_clocks",
                                                     "deadline_clocks", "warn", "fault", "counters",
                                                     "outputs_differing")}})
        dut._log.info(f"{register}[{bit}] at edge {offset} (clock {clock}): {rows[-1]}")
    outside = commands_outside(twins)
    figures = {"upsets": rows, "latency_clocks": sorted(set(latencies)), "latency_updates": len(latencies),
               "commands_outside_dmin_dmax": outside[:20], "unknown_reads": len(twins.unknown)}
    write_figures(name, figures)
    dut._log.info(f"latency {sorted(set(latencies))} clocks over {len(latencies)} updates")

    problems = []
    failed = [row for row in rows if row["verdict"] not in COVERED + ("masked within the Vout bound",)]
    if failed:
        problems.append(f"neither masked nor detected within two updates: {failed}")
    unnamed = [(row["register"], row["bit"], row["outcome"], row["warn"]) for row in rows
               if row["offset"] == CAPTURE_OFFSET and row["outcome"] not in MASKED
               and not set(warnings) & set(row["warn"])]
    if unnamed:
        problems.append(f"not masked and without WARN {' or '.join(warnings)} (register, bit, outcome, WARN): "
                        f"{unnamed}")
    unmasked = [(row["register"], row["bit"], row["outcome"], row["outputs_differing"]) for row in rows
                if row["offset"] == MASKED_OFFSET and row["outcome"] not in MASKED]
    if unmasked:
        problems.append(f"error-code upsets after edge 3 not masked (register, bit, outcome, outputs): {unmasked}")
    if outside:
        problems.append(f"voted commands outside DMIN {DMIN} to DMAX {DMAX}: {outside[:10]}")
    if twins.unknown:
        problems.append(f"X or Z on {len(twins.unknown)} reads")
    if run.resync_failures:
        problems.append(f"twins differed before an upset: {run.resync_failures[:5]}")
    if not latencies or missing_loads:
        problems.append(f"latency not measured on every update: {len(latencies)} measured, "
                        f"missing after {missing_loads[:5]}")
    elif max(latencies) > LATENCY_LIMIT:
        problems.append(f"ADC-to-PWM latency up to {max(latencies)} clocks against {LATENCY_LIMIT}")
    assert not problems, "\n".join(problems)


@cocotb.test()
async def test_main_capture_upsets(dut):
    """DR-50: in steady regulation at 100 A, a deposit into the sign bit and
    the top magnitude bit of the main's captured error code and into the top
    bit of its captured Vin code, in the clock after edge 0, is masked or
    detected within two updates against the upset-free twin, and no voted
    command leaves DMIN to DMAX. One that is not masked raises
    WARN.VIOLATION ("Shadow inputs"). The same error-code bits inverted
    after edge 3 leave every compared output unchanged. The ADC-to-PWM
    latency of the same run is at most ten clocks."""
    await capture_upsets(dut, MAIN_CAPTURES, MAIN_WARNINGS, "main_captures")


@cocotb.test()
async def test_shadow_capture_upsets(dut):
    """DR-50: the same deposits into the captures of the error and Vin codes
    that each shadow channel holds of its own, and into its copies of the run
    and hold flags. One that is not masked raises WARN.REJECT, or
    WARN.VIOLATION where the commands are held, and the error-code bits
    inverted after edge 3 are masked."""
    await capture_upsets(dut, SHADOW_CAPTURES, SHADOW_WARNINGS, "shadow_captures")


def repair_move(twins, clock, label):
    """The move of the voted command after a state-error repair against the
    upset-free twin, and what stands against the bound."""
    errors = [edge for edge in twins.state_errors if edge > clock]
    requests = [edge for edge in twins.rollbacks if edge > clock]
    if not errors or not requests:
        return None, [f"{label}: pid_state_err in {errors[:3]}, rpr_rollback in {requests[:3]}"]
    taken = next((start for start in twins.update_clocks if start >= requests[0]), None)
    after = [entry for entry in twins.commands if entry[0] > clock]
    before = [entry for entry in after if taken is None or entry[0] <= taken]
    moved = [entry for entry in after if taken is not None and entry[0] > taken]
    problems = []
    changed = [(entry[0], entry[1], entry[2]) for entry in before if entry[1] != entry[2]]
    if changed:
        problems.append(f"{label}: commands before the repair differ (clock, free, upset): {changed}")
    if not moved:
        return None, problems + [f"{label}: no command after the repair"]
    first_clock, free, repaired, lower, upper = moved[0]
    bound = (upper - lower) / 2 + GUARD
    move = abs(repaired - free)
    row = {"state_error_clock": errors[0], "rollback_clock": requests[0], "repair_update": taken,
           "first_command_clock": first_clock, "free": free, "repaired": repaired, "pair": [lower, upper],
           "move": move, "bound": bound,
           "largest_later_move": max(abs(entry[2] - entry[1]) for entry in moved[:FRAME])}
    if move > bound:
        problems.append(f"{label}: the command moved by {move} duty LSB against {bound} "
                        f"(pair {lower} to {upper}, GUARD {GUARD})")
    return row, problems


@cocotb.test()
async def test_state_repair_move(dut):
    """DR-45: an upset of kd_eprev_s1 after its last read of the update changes
    no command, raises pid_state_err and WARN.STATE and is repaired from the
    shadow with WARN.ROLLBACK. The first voted command after the repair moves
    from the upset-free twin's by at most half the width of the channel pair
    plus GUARD ("State check"). The upsets fall in steady regulation at 100 A
    and early in a 0 to 150 A step, where the pair is wider."""
    run = ShadowRun(dut, 0)
    await run.bring_up()
    await run.regulate()
    twins = run.twins
    width = len(resolve(dut.u_dut, REPAIR_REGISTER))
    rows = []
    problems = []

    async def measure(bit, offset, target=None, condition="steady"):
        clock = await run.deposit(REPAIR_REGISTER, bit, offset, target, condition)
        result = run.results[-1]
        label = f"{REPAIR_REGISTER}[{bit}] at edge {offset} ({condition}, clock {clock})"
        row, found = repair_move(twins, clock, label)
        problems.extend(found)
        if "STATE" not in result["warn"] or "ROLLBACK" not in result["warn"]:
            problems.append(f"{label}: WARN shows {result['warn']}, not STATE and ROLLBACK")
        if row is not None:
            rows.append({"register": REPAIR_REGISTER, "bit": bit, "offset": offset, "condition": condition,
                         "clock": clock, **row, "outcome": result["outcome"],
                         "deviation_mv": result["deviation_mv"], "warn": result["warn"]})
            dut._log.info(f"{label}: {rows[-1]}")

    for offset in REPAIR_OFFSETS:
        for bit in (width - 1, width // 2):
            await measure(bit, offset)

    # down to a settled 0 A, then upsets a few updates into each step
    down = (twins.clock + 10) * CLOCK_PERIOD
    twins.set_load(Waveform([(down, LOAD_A), (down + 20e-6, 0.0)]))
    await run.run(20e-6 + STEP_REST)
    for delay in STEP_DELAYS:
        origin = twins.updates + LEAD_UPDATES + 2
        twins.set_load(Waveform.steps(0.0, [(twins.time_of_update(origin), STEP_HIGH, STEP_SLEW)]))
        await measure(width // 2, REPAIR_OFFSETS[-1], origin + delay, "step")
        release = (twins.clock + 1) * CLOCK_PERIOD
        twins.set_load(Waveform.steps(STEP_HIGH, [(release, 0.0, STEP_SLEW)]))
        await run.run(STEP_REST)

    write_figures("repair_move", {"repairs": rows, "unknown_reads": len(twins.unknown)})
    if rows:
        worst = max(rows, key=lambda row: row["move"])
        dut._log.info(f"largest move of the first command after a repair: {worst['move']} duty LSB "
                      f"against {worst['bound']} ({worst['condition']}, bit {worst['bit']})")
    if twins.unknown:
        problems.append(f"X or Z on {len(twins.unknown)} reads")
    if run.resync_failures:
        problems.append(f"twins differed before an upset: {run.resync_failures[:5]}")
    assert not problems, "\n".join(problems)
