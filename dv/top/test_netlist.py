import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from pins import VOUT_LSB, Board, make_reader
from plant import BuckPlant
from plant_rig import MAP, clocks_for
from test_targets import expected_soft_start_codes

CTRL = MAP.addr("CTRL")
COMMIT = MAP.addr("COMMIT")
SS_SLEW = MAP.addr("SS_SLEW")
FRAME = MAP.const("FRAME_LEN")
VID_RESET = MAP.reset("VID")
SS_SLEW_RESET = MAP.reset("SS_SLEW")
OV_LIMIT_RESET = MAP.get("OV", "LIMIT", MAP.reset("OV"))
SOFT_START_LIMIT = 60e-6

# 40 mV/us, the steepest slew of the requirements, keeps the gate-level run short
SLEW = 8 * SS_SLEW_RESET

RESET_CLOCKS = 20
AFTER_RESET_CLOCKS = 40

INPUTS = (
    "psel",
    "penable",
    "pwrite",
    "paddr",
    "pwdata",
    "en_pin_i",
    "adc_err_code_i",
    "adc_err_valid_i",
    "adc_vout_code_i",
    "adc_vout_valid_i",
    "adc_vin_code_i",
    "adc_vin_valid_i",
    "adc_iph_code_i",
    "adc_iph_tag_i",
    "adc_iph_valid_i",
    "adc_temp_code_i",
    "adc_temp_valid_i",
)

OUTPUTS = (
    "prdata",
    "pready",
    "pslverr",
    "adc_err_start_o",
    "adc_vout_start_o",
    "adc_vin_start_o",
    "adc_iph_start_o",
    "adc_iph_sel_o",
    "adc_temp_start_o",
    "dac_code_o",
    "pwm_o",
    "pwm_en_o",
    "fine_o",
    "pgood_o",
    "irq_o",
    "fault_n_o",
)

# levels while the core is in reset and the bus side is idle in its own reset
RESET_LEVELS = {
    "pwm_o": 0,
    "pwm_en_o": 0,
    "dac_code_o": 0,
    "pgood_o": 0,
    "irq_o": 0,
    "fault_n_o": 1,
    "pready": 1,
    "pslverr": 0,
    "prdata": 0,
}

# Levels after release with the enable pin low, in run state OFF. The
# converters never answer here, so fault_n_o may fall on a converter timeout
# and is only required to be known.
OFF_LEVELS = {
    "pwm_o": 0,
    "pwm_en_o": 0,
    "pgood_o": 0,
}


def unknown_outputs(dut):
    return [name for name in OUTPUTS if not getattr(dut, name).value.is_resolvable]


def wrong_levels(dut, levels):
    return [
        f"{name}={int(getattr(dut, name).value):#x} (expected {value:#x})"
        for name, value in levels.items()
        if int(getattr(dut, name).value) != value
    ]


@cocotb.test(timeout_time=10, timeout_unit="us")
async def test_reset_from_x(dut):
    """Every register starts unknown; after reset every output is known."""
    Clock(dut.clk, 3, unit="ns", impl="gpi").start()
    dut.rst_n.value = 0
    dut.presetn.value = 0
    for name in INPUTS:
        getattr(dut, name).value = 0

    await ClockCycles(dut.clk, RESET_CLOCKS)
    await FallingEdge(dut.clk)
    unknown = unknown_outputs(dut)
    assert not unknown, f"unknown in reset after {RESET_CLOCKS} clocks: {unknown}"
    wrong = wrong_levels(dut, RESET_LEVELS)
    assert not wrong, f"in reset: {wrong}"

    dut.rst_n.value = 1
    dut.presetn.value = 1
    findings = []
    for clock in range(AFTER_RESET_CLOCKS):
        await FallingEdge(dut.clk)
        unknown = unknown_outputs(dut)
        if unknown:
            findings.append(f"clock {clock} after release: unknown {unknown}")
            continue
        wrong = wrong_levels(dut, OFF_LEVELS)
        if wrong:
            findings.append(f"clock {clock} after release: {wrong}")
    assert not findings, "\n".join(findings[:10])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_soft_start_netlist(dut):
    """Soft start at 40 mV/us to the reset VID on the plant, with the
    reference codes of the model and power good at the end."""
    plant = BuckPlant(vout=0.0)
    board = Board(dut, plant)
    pgood = make_reader(dut.pgood_o, board._unknown)
    fault_n = make_reader(dut.fault_n_o, board._unknown)
    watch = {"pgood_clock": None, "fault_clock": None, "vout_max": 0.0}

    def observe(board):
        if watch["pgood_clock"] is None and pgood():
            watch["pgood_clock"] = board.clock
        if watch["fault_clock"] is None and not fault_n():
            watch["fault_clock"] = board.clock
        watch["vout_max"] = max(watch["vout_max"], board.plant.vout)

    board.observers.append(observe)

    Clock(dut.clk, 3, unit="ns", impl="gpi").start()
    dut.rst_n.value = 0
    dut.presetn.value = 0
    dut.en_pin_i.value = 1
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk, RESET_CLOCKS)
    board.start()
    dut.rst_n.value = 1
    dut.presetn.value = 1
    await ClockCycles(dut.clk, 10)
    apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)

    await apb.write(SS_SLEW, SLEW)
    await apb.write(COMMIT, 1)
    for _ in range(20):
        data = await apb.read(COMMIT)
        pending = int.from_bytes(data, "little") if isinstance(data, bytes) else int(data)
        if pending == 0:
            break
    else:
        raise AssertionError("commit of SS_SLEW still pending")

    # a landed commit reaches the applied registers one update later
    await ClockCycles(dut.clk, 2 * FRAME)

    enable_clock = board.clock
    await apb.write(CTRL, 1)
    dut._log.info(f"enabled at clock {enable_clock}")
    step = clocks_for(1e-6)
    for microsecond in range(int(SOFT_START_LIMIT / 1e-6)):
        if watch["pgood_clock"] is not None:
            break
        if microsecond % 5 == 0:
            dut._log.info(f"{microsecond} us after enable: DAC code {board.dac_code}, Vout {plant.vout:.4f} V")
        await Timer(step * 3, unit="ns")
    await Timer(step * 3, unit="ns")

    assert board.unknown_reads == 0, f"X or Z on outputs: {sorted(board.unknown_ports)}"
    assert not board.protocol_errors, f"ADC protocol: {board.protocol_errors[:3]}"
    assert watch["fault_clock"] is None, f"fault_n_o low at clock {watch['fault_clock']}"
    assert watch["pgood_clock"] is not None, f"pgood_o not high {SOFT_START_LIMIT * 1e6:.0f} us after enable"

    samples = [code for clock, code in board.dac_samples if clock >= enable_clock]
    first = next((i for i, code in enumerate(samples) if code), None)
    assert first is not None, "DAC code never left zero"
    expected = expected_soft_start_codes(SLEW, VID_RESET)
    start = next(i for i, code in enumerate(expected) if code)
    seen = samples[first:first + len(expected) - start]
    mismatches = [
        (i, want, got) for i, (want, got) in enumerate(zip(expected[start:], seen)) if want != got
    ]
    assert len(seen) == len(expected) - start, f"{len(seen)} DAC codes seen of {len(expected) - start}"
    assert not mismatches, f"soft-start DAC codes differ (update, expected, seen): {mismatches[:5]}"
    assert samples[-1] == VID_RESET
    assert watch["vout_max"] < OV_LIMIT_RESET * VOUT_LSB, f"Vout peaked at {watch['vout_max']:.4f} V"
    dut._log.info(
        f"power good {(watch['pgood_clock'] - enable_clock) * 3e-3:.1f} us after enable, "
        f"Vout peak {watch['vout_max']:.4f} V"
    )
