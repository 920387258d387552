import math
import sys
import time
from pathlib import Path

import numpy as np
import pytest

from plant import CLOCK_PERIOD, FINE_STEP, BuckPlant, Waveform, load_step, mismatched

# the pin models sit beside the other testbench helpers
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
import pins  # noqa: E402

PERIOD = 416
PHASES = 8
VIN = 12.0
INDUCTANCE = 100e-9
DCR = 0.3e-3
CAPACITANCE = 3e-3
ESR = 0.1e-3
ALL_PHASES = (1 << PHASES) - 1


def pack_fine(codes):
    word = 0
    for k, code in enumerate(codes):
        word |= code << (5 * k)
    return word


def interleaved_pwm(on_clocks, phases=PHASES, period=PERIOD):
    """PWM masks for one period with phase k starting at k * period / phases."""
    masks = []
    offsets = [k * period // phases for k in range(phases)]
    for n in range(period):
        mask = 0
        for k, offset in enumerate(offsets):
            if (n - offset) % period < on_clocks:
                mask |= 1 << k
        masks.append(mask)
    return masks


def run_periods(plant, masks, fine, periods, enable=ALL_PHASES, record=False):
    trace = []
    for _ in range(periods):
        for mask in masks:
            plant.step(mask, enable, fine)
            if record:
                trace.append(plant.vout)
    return trace


def test_waveform_mean_is_exact_for_piecewise_linear():
    wave = Waveform([(0.0, 0.0), (10e-9, 10.0), (20e-9, 10.0), (25e-9, 0.0)])
    assert wave.value(5e-9) == pytest.approx(5.0)
    assert wave.value(22.5e-9) == pytest.approx(5.0)
    assert wave.value(-1.0) == 0.0
    assert wave.value(1.0) == 0.0

    # trapezoid areas worked by hand
    assert wave.mean(0.0, 10e-9) == pytest.approx(5.0)
    assert wave.mean(9e-9, 12e-9) == pytest.approx((0.5 * (9.0 + 10.0) * 1e-9 + 2e-9 * 10.0) / 3e-9)
    assert wave.mean(20e-9, 30e-9) == pytest.approx(0.5 * 10.0 * 5e-9 / 10e-9)
    assert wave.mean(-10e-9, 0.0) == pytest.approx(0.0)


def test_load_step_slew_and_return():
    wave = load_step(1e-6, 0.0, 150.0, 1.0, hold=2e-6)
    assert wave.value(1e-6) == 0.0
    assert wave.value(1e-6 + 75e-9) == pytest.approx(75.0)
    assert wave.value(1e-6 + 150e-9) == pytest.approx(150.0)
    assert wave.value(3.1e-6) == pytest.approx(150.0)
    assert wave.value(3.15e-6 + 50e-9) == pytest.approx(100.0)
    assert wave.value(4e-6) == 0.0


def test_steady_state_output_at_fixed_duty():
    load_resistance = 5e-3
    load_current = 20.0
    on_clocks = 26
    fine_code = 5
    on_time = on_clocks * CLOCK_PERIOD + fine_code * FINE_STEP
    duty = on_time / (PERIOD * CLOCK_PERIOD)

    # every phase averages D x Vin = Vout + DCR x Iphase
    conductance = 1.0 / load_resistance
    expected = (duty * VIN - DCR * load_current / PHASES) / (1.0 + DCR * conductance / PHASES)

    plant = BuckPlant(load=load_current, load_conductance=conductance, vout=0.0)
    masks = interleaved_pwm(on_clocks)
    fine = pack_fine([fine_code] * PHASES)
    run_periods(plant, masks, fine, 300)
    trace = run_periods(plant, masks, fine, 10, record=True)
    mean = sum(trace) / len(trace)
    assert mean == pytest.approx(expected, abs=5e-6)

    phase_total = plant.total_current
    assert phase_total == pytest.approx(load_current + expected * conductance, rel=0.05)


def test_inductor_ripple_slopes():
    on_clocks = 26
    vout = 0.75
    plant = BuckPlant(vout=vout, currents=[10.0] * PHASES, load=80.0)
    masks = interleaved_pwm(on_clocks)
    run_periods(plant, masks, 0, 20)

    rising = []
    falling = []
    for mask in masks:
        i_start = plant.current[0]
        v_start = plant.vout
        plant.step(mask, ALL_PHASES, 0)
        i_end = plant.current[0]
        i_mid = 0.5 * (i_start + i_end)
        if mask & 1:
            expected = (VIN - v_start - DCR * i_mid) / INDUCTANCE
            rising.append(((i_end - i_start) / CLOCK_PERIOD, expected))
        else:
            expected = (-v_start - DCR * i_mid) / INDUCTANCE
            falling.append(((i_end - i_start) / CLOCK_PERIOD, expected))

    assert len(rising) == on_clocks
    assert len(falling) == PERIOD - on_clocks
    for seen, expected in rising + falling:
        assert seen == pytest.approx(expected, rel=2e-4)

    # the nominal (Vin - Vout) / L figure
    assert rising[0][0] == pytest.approx((VIN - vout) / INDUCTANCE, rel=2e-3)


def test_lc_ring_frequency_and_decay():
    plant = BuckPlant(vout=0.75)
    crossings = []
    peaks = []
    previous = plant.vout
    before = None
    for n in range(60000):
        plant.step(0, ALL_PHASES, 0)
        value = plant.vout
        if previous > 0.0 >= value:
            fraction = previous / (previous - value)
            crossings.append((n + fraction) * CLOCK_PERIOD)
        if before is not None and before < previous > value:
            peaks.append(previous)
        before = previous
        previous = value

    inductance = INDUCTANCE / PHASES
    resistance = DCR / PHASES + ESR
    omega0 = 1.0 / math.sqrt(inductance * CAPACITANCE)
    alpha = resistance / (2.0 * inductance)
    omega = math.sqrt(omega0**2 - alpha**2)
    assert omega0 / (2 * math.pi) == pytest.approx(25.99e3, rel=1e-3)

    assert len(crossings) >= 3
    periods = np.diff(crossings)
    for period in periods:
        assert 2 * math.pi / period == pytest.approx(omega, rel=2e-4)

    assert len(peaks) >= 2
    assert peaks[1] / peaks[0] == pytest.approx(math.exp(-alpha * 2 * math.pi / omega), rel=2e-3)


@pytest.mark.parametrize("start_current", [10.0, -10.0])
def test_diode_conduction_ends_at_zero(start_current):
    vout = 0.75
    diode = 0.7
    currents = [0.0] * PHASES
    currents[0] = start_current
    plant = BuckPlant(vout=vout, currents=currents, capacitance=1e3, load=start_current)

    # L di/dt = -V - R i until zero, with V the diode-clamped loop voltage
    if start_current > 0:
        loop_voltage = diode + vout
    else:
        loop_voltage = VIN + diode - vout
    zero_time = INDUCTANCE / DCR * math.log(1.0 + DCR * abs(start_current) / loop_voltage)
    zero_clock = zero_time / CLOCK_PERIOD

    history = [start_current]
    for _ in range(int(zero_clock) + 2000):
        plant.step(0, 0, 0)
        history.append(plant.current[0])

    first_zero = next(n for n, i in enumerate(history) if i == 0.0)
    assert first_zero == math.ceil(zero_clock)
    assert all(i == 0.0 for i in history[first_zero:])
    if start_current > 0:
        assert min(history) == 0.0
        assert all(a >= b for a, b in zip(history, history[1:]))
    else:
        assert max(history) == 0.0
        assert all(a <= b for a, b in zip(history, history[1:]))

    # the slope while the diode conducts
    slope = (history[1] - history[0]) / CLOCK_PERIOD
    expected = -math.copysign(loop_voltage + DCR * abs(start_current), start_current) / INDUCTANCE
    assert slope == pytest.approx(expected, rel=1e-4)


def test_tristate_at_zero_current_stays_off():
    plant = BuckPlant(vout=0.75)
    plant.run(5000, 0, 0)
    assert plant.current == [0.0] * PHASES
    assert plant.vout == pytest.approx(0.75, abs=1e-12)


@pytest.mark.parametrize("fine_code", range(32))
def test_fine_extension_volt_seconds(fine_code):
    vout = 0.75
    on_clocks = 3
    total_clocks = 10
    plant = BuckPlant(vout=vout, dcr=0.0, esr=0.0, capacitance=1e6)
    fine_high = pack_fine([fine_code] * PHASES)
    # the code in the clock of the fall is ignored by the delay cell
    fine_fall = pack_fine([31 - fine_code] * PHASES)
    for n in range(total_clocks):
        high = n < on_clocks
        plant.step(ALL_PHASES if high else 0, ALL_PHASES, fine_high if high else fine_fall)

    on_time = on_clocks * CLOCK_PERIOD + fine_code * 93.75e-12
    expected = (VIN * on_time - vout * total_clocks * CLOCK_PERIOD) / INDUCTANCE
    for current in plant.current:
        assert current == pytest.approx(expected, rel=1e-9, abs=1e-9)


def test_fine_code_from_last_high_clock():
    vout = 0.75
    plant = BuckPlant(phases=1, vout=vout, dcr=0.0, esr=0.0, capacitance=1e6)
    plant.step(1, 1, 3)
    plant.step(1, 1, 17)
    plant.step(0, 1, 31)
    plant.step(0, 1, 0)
    on_time = 2 * CLOCK_PERIOD + 17 * 93.75e-12
    expected = (VIN * on_time - vout * 4 * CLOCK_PERIOD) / INDUCTANCE
    assert plant.current[0] == pytest.approx(expected, rel=1e-9)

    # tri-stated, the extension does not reach the switch node
    plant = BuckPlant(phases=1, vout=vout, dcr=0.0, esr=0.0, capacitance=1e6)
    plant.step(1, 1, 20)
    plant.step(0, 0, 20)
    i_after_on = (VIN - vout) * CLOCK_PERIOD / INDUCTANCE
    expected = i_after_on - (0.7 + vout) * CLOCK_PERIOD / INDUCTANCE
    assert plant.current[0] == pytest.approx(expected, rel=1e-9)


def exact_propagator(matrix, step):
    """exp(matrix * step) by scaling, Taylor series and squaring."""
    scaled = matrix * step
    squarings = max(0, int(math.ceil(math.log2(max(np.abs(scaled).sum(axis=1).max(), 1e-30)))) + 4)
    scaled = scaled / (2**squarings)
    result = np.eye(len(matrix))
    term = np.eye(len(matrix))
    for order in range(1, 20):
        term = term @ scaled / order
        result = result + term
    for _ in range(squarings):
        result = result @ result
    return result


def reference_run(masks, fine_codes, load_wave, vout0, currents0, substeps=32):
    """Exact piecewise-constant solution on a 93.75 ps grid (enabled phases only)."""
    size = PHASES + 1
    # states: inductor currents, capacitor voltage
    # vout = vc + ESR (sum i - iload)
    matrix = np.zeros((size, size))
    for k in range(PHASES):
        matrix[k, k] = -(DCR + ESR) / INDUCTANCE
        for j in range(PHASES):
            if j != k:
                matrix[k, j] = -ESR / INDUCTANCE
        matrix[k, PHASES] = -1.0 / INDUCTANCE
        matrix[PHASES, k] = 1.0 / CAPACITANCE
    input_matrix = np.zeros((size, PHASES + 1))
    for k in range(PHASES):
        input_matrix[k, k] = 1.0 / INDUCTANCE
        input_matrix[k, PHASES] = ESR / INDUCTANCE
    input_matrix[PHASES, PHASES] = -1.0 / CAPACITANCE

    step = CLOCK_PERIOD / substeps
    augmented = np.zeros((size + PHASES + 1, size + PHASES + 1))
    augmented[:size, :size] = matrix
    augmented[:size, size:] = input_matrix
    full = exact_propagator(augmented, step)
    transition = full[:size, :size]
    forcing = full[:size, size:]

    load0 = load_wave.value(0.0)
    state = np.array(list(currents0) + [vout0 - ESR * (sum(currents0) - load0)])
    previous_mask = 0
    held = [0] * PHASES
    for n, mask in enumerate(masks):
        for k in range(PHASES):
            if mask >> k & 1:
                held[k] = fine_codes[n][k]
        for sub in range(substeps):
            time_mid = (n * substeps + sub + 0.5) * step
            drive = np.zeros(PHASES + 1)
            for k in range(PHASES):
                if mask >> k & 1:
                    drive[k] = VIN
                elif previous_mask >> k & 1 and sub < held[k]:
                    drive[k] = VIN
            drive[PHASES] = load_wave.value(time_mid)
            state = transition @ state + forcing @ drive
        previous_mask = mask
    end_load = load_wave.value(len(masks) * CLOCK_PERIOD)
    vout = state[PHASES] + ESR * (state[:PHASES].sum() - end_load)
    return state[:PHASES], vout


def test_against_exact_fine_grid_reference():
    rng = np.random.default_rng(5)
    periods = 3
    masks = []
    fine_codes = []
    offsets = [k * PERIOD // PHASES for k in range(PHASES)]
    for _ in range(periods):
        widths = rng.integers(10, 120, PHASES)
        codes = rng.integers(0, 32, PHASES)
        for n in range(PERIOD):
            mask = 0
            for k in range(PHASES):
                if (n - offsets[k]) % PERIOD < widths[k]:
                    mask |= 1 << k
            masks.append(mask)
            fine_codes.append([int(c) for c in codes])

    load_wave = load_step(1.0e-6, 0.0, 150.0, 1.0)
    currents0 = [float(x) for x in rng.uniform(5.0, 15.0, PHASES)]
    plant = BuckPlant(vout=0.75, currents=currents0, load=load_wave)
    for mask, codes in zip(masks, fine_codes):
        plant.step(mask, ALL_PHASES, pack_fine(codes))

    currents, vout = reference_run(masks, fine_codes, load_wave, 0.75, currents0)
    for seen, expected in zip(plant.current, currents):
        assert seen == pytest.approx(expected, abs=1e-5)
    assert plant.vout == pytest.approx(vout, abs=1e-8)
    # the run must have moved the state
    assert abs(vout - 0.75) > 1e-3


def test_speed_hundred_thousand_clocks():
    plant = BuckPlant(vout=0.75, load=load_step(30e-6, 0.0, 150.0, 1.0))
    masks = interleaved_pwm(26)
    fine = pack_fine([9] * PHASES)
    started = time.perf_counter()
    run_periods(plant, masks, fine, 100000 // PERIOD + 1)
    elapsed = time.perf_counter() - started
    print(f"plant speed: {plant.clock / elapsed:.0f} clocks/s")
    assert elapsed < 20.0


def test_current_sharing_set_by_dcr():
    # each phase averages D_k x Vin = Vout + DCR x I_k, so a duty difference
    # splits the phases by the volt-second difference over the DCR
    dcr = 3e-3
    load_resistance = 10e-3
    phases = 2
    on_clocks = 26
    codes = [8, 0]
    duties = [(on_clocks * CLOCK_PERIOD + code * FINE_STEP) / (PERIOD * CLOCK_PERIOD) for code in codes]
    conductance = 1.0 / load_resistance
    vout = VIN * sum(duties) / dcr / (phases / dcr + conductance)
    expected = [(duty * VIN - vout) / dcr for duty in duties]

    plant = BuckPlant(phases=phases, dcr=dcr, load_conductance=conductance, vout=vout, currents=expected)
    masks = interleaved_pwm(on_clocks, phases=phases)
    fine = pack_fine(codes)
    run_periods(plant, masks, fine, 250, enable=3)
    sums = [0.0] * phases
    count = 0
    for _ in range(10):
        for mask in masks:
            plant.step(mask, 3, fine)
            for k in range(phases):
                sums[k] += plant.current[k]
            count += 1
    averages = [total / count for total in sums]
    for seen, want in zip(averages, expected):
        assert seen == pytest.approx(want, abs=0.05)
    assert averages[0] - averages[1] == pytest.approx(2.4, rel=0.01)


def test_switch_offset_splits_equal_duties():
    # with equal duties each phase averages D x Vin + offset_k = Vout + DCR_k x I_k
    dcr = 3e-3
    load_resistance = 10e-3
    phases = 2
    on_clocks = 26
    offsets = [4e-3, -2e-3]
    duty = on_clocks / PERIOD
    conductance = 1.0 / load_resistance
    vout = sum((duty * VIN + offset) / dcr for offset in offsets) / (phases / dcr + conductance)
    expected = [(duty * VIN + offset - vout) / dcr for offset in offsets]

    plant = BuckPlant(phases=phases, dcr=dcr, load_conductance=conductance, vout=vout, currents=expected,
                      switch_offset=offsets)
    masks = interleaved_pwm(on_clocks, phases=phases)
    run_periods(plant, masks, 0, 250, enable=3)
    sums = [0.0] * phases
    count = 0
    for _ in range(10):
        for mask in masks:
            plant.step(mask, 3, 0)
            for k in range(phases):
                sums[k] += plant.current[k]
            count += 1
    averages = [total / count for total in sums]
    for seen, want in zip(averages, expected):
        assert seen == pytest.approx(want, abs=0.05)
    assert averages[0] - averages[1] == pytest.approx(2.0, rel=0.01)


def test_mismatched_board_arguments():
    arguments = mismatched()
    plant = BuckPlant(**arguments)
    assert len(set(plant.inductance)) == PHASES and len(set(plant.dcr)) == PHASES
    assert max(abs(scale - INDUCTANCE) for scale in plant.inductance) <= 0.08 * INDUCTANCE + 1e-15
    assert max(abs(scale - DCR) for scale in plant.dcr) <= 0.12 * DCR + 1e-12
    assert plant.switch_offset == arguments["switch_offset"]
    assert len(BuckPlant(phases=2, **mismatched(phases=2)).switch_offset) == 2


def test_vin_step_and_temperature_script():
    step_time = 100 * CLOCK_PERIOD
    vin = Waveform.steps(12.0, [(step_time, 6.0, None)])
    temperature = Waveform([(0.0, 25.0), (1e-3, 125.0)])
    plant = BuckPlant(phases=1, vin=vin, temperature=temperature, vout=0.75, capacitance=1e6, dcr=0.0, esr=0.0)
    plant.run(50, 1, 1)
    assert plant.vin == 12.0
    before = plant.current[0]
    plant.run(10, 1, 1)
    assert plant.current[0] - before == pytest.approx((12.0 - 0.75) * 10 * CLOCK_PERIOD / INDUCTANCE, rel=1e-9)
    plant.run(50, 1, 1)
    assert plant.vin == 6.0
    before = plant.current[0]
    plant.run(10, 1, 1)
    assert plant.current[0] - before == pytest.approx((6.0 - 0.75) * 10 * CLOCK_PERIOD / INDUCTANCE, rel=1e-9)
    assert plant.temperature == pytest.approx(25.0 + 100.0 * plant.time / 1e-3)


class FakeValue(int):
    is_resolvable = True


class FakeSignal:
    def __init__(self, name):
        self._name = name
        self.writes = []
        self._value = FakeValue(0)

    @property
    def value(self):
        return self._value

    @value.setter
    def value(self, value):
        self._value = FakeValue(value)
        self.writes.append(value)


class FakeTop:
    """Ports of evr_top as plain values, for the pin models without a simulator."""

    PORTS = (
        "clk pwm_o pwm_en_o fine_o dac_code_o adc_err_start_o adc_err_code_i adc_err_valid_i "
        "adc_vout_start_o adc_vout_code_i adc_vout_valid_i adc_vin_start_o adc_vin_code_i "
        "adc_vin_valid_i adc_iph_start_o adc_iph_sel_o adc_iph_code_i adc_iph_tag_i adc_iph_valid_i "
        "adc_temp_start_o adc_temp_code_i adc_temp_valid_i"
    ).split()

    def __init__(self):
        for name in self.PORTS:
            setattr(self, name, FakeSignal(name))


def run_board(board, top, clocks, script, vout_trace=None):
    """Step the board; script(clock) sets the outputs of that clock and the
    inputs seen in each clock are returned."""
    seen = []
    for clock in range(clocks):
        for name in FakeTop.PORTS:
            if name.endswith("_o"):
                getattr(top, name).value = 0
        script(clock)
        board.cycle()
        if vout_trace is not None:
            vout_trace.append(board.plant.vout)
        seen.append({name: int(getattr(top, name).value) for name in FakeTop.PORTS if name.endswith("_i")})
    return seen


def test_pins_error_and_monitor_adcs():
    top = FakeTop()
    plant = BuckPlant(vout=0.75, capacitance=1e6, temperature=25.0)
    board = pins.Board(top, plant)

    def script(clock):
        if clock in (5, 21):
            top.adc_err_start_o.value = 1
            top.adc_vout_start_o.value = 1
            top.adc_vin_start_o.value = 1
            top.adc_temp_start_o.value = 1
        top.dac_code_o.value = 1510 if clock < 16 else 1480

    seen = run_board(board, top, 30, script)
    valid_clocks = [n for n, inputs in enumerate(seen) if inputs["adc_err_valid_i"]]
    assert valid_clocks == [9, 25]
    for name in ("vout", "vin", "temp"):
        assert [n for n, inputs in enumerate(seen) if inputs[f"adc_{name}_valid_i"]] == [9, 25]

    # (Vdac - Vout) / 1.25 mV, two's complement on nine bits
    assert seen[9]["adc_err_code_i"] == 4
    assert seen[25]["adc_err_code_i"] == (-8) & 0x1FF
    assert seen[9]["adc_vout_code_i"] == 1500
    assert seen[9]["adc_vin_code_i"] == 600
    assert seen[9]["adc_temp_code_i"] == 260
    assert board.protocol_errors == []


def test_pins_sample_at_the_edge_after_the_start():
    top = FakeTop()
    # a fast discharge moves Vout by two codes per clock
    plant = BuckPlant(vout=0.75, load=1000.0, esr=0.0)
    board = pins.Board(top, plant)

    def script(clock):
        if clock == 3:
            top.adc_vout_start_o.value = 1

    trace = []
    seen = run_board(board, top, 10, script, trace)
    assert seen[7]["adc_vout_valid_i"] == 1
    # the plant value at the end of clock 3, the rising edge that sees the start
    assert seen[7]["adc_vout_code_i"] == round(trace[3] / 0.5e-3)
    assert abs(round(trace[2] / 0.5e-3) - round(trace[3] / 0.5e-3)) >= 2


def test_pins_current_adc_pipeline_and_tags():
    top = FakeTop()
    currents = [1.0, -2.0, 3.3, 70.0, 0.0, 0.0, 0.0, 0.0]
    plant = BuckPlant(vout=0.75, currents=currents, capacitance=1e6, inductance=1.0)
    board = pins.Board(top, plant)

    def script(clock):
        if clock in (2, 4, 6, 8):
            top.adc_iph_start_o.value = 1
            top.adc_iph_sel_o.value = (clock - 2) // 2

    seen = run_board(board, top, 14, script)
    returns = [(n, inputs["adc_iph_tag_i"], inputs["adc_iph_code_i"]) for n, inputs in enumerate(seen) if inputs["adc_iph_valid_i"]]
    codes = [8, (-16) & 0x3FF, 26, 511]
    assert returns == [(5, 0, codes[0]), (7, 1, codes[1]), (9, 2, codes[2]), (11, 3, codes[3])]
    assert board.protocol_errors == []


def test_pins_fault_options():
    top = FakeTop()
    plant = BuckPlant(vout=0.75, capacitance=1e6)
    board = pins.Board(top, plant)
    board.error_adc.offset = 3
    board.vout_adc.stuck = 77
    board.vin_adc.drop_valid = True
    board.current_adc.tag_xor = 5

    def script(clock):
        if clock == 1:
            top.adc_err_start_o.value = 1
            top.adc_vout_start_o.value = 1
            top.adc_vin_start_o.value = 1
            top.dac_code_o.value = 1500
        if clock in (1, 2):
            top.adc_iph_start_o.value = 1
            top.adc_iph_sel_o.value = 1

    seen = run_board(board, top, 10, script)
    assert seen[5]["adc_err_code_i"] == 3 and seen[5]["adc_err_valid_i"] == 1
    assert seen[5]["adc_vout_code_i"] == 77
    assert not any(inputs["adc_vin_valid_i"] for inputs in seen)
    assert seen[4]["adc_iph_tag_i"] == 1 ^ 5
    # a current start in two clocks running breaks the converter's rule
    assert len(board.protocol_errors) == 1

    board.error_adc.unsolicited(12, 9)
    seen = run_board(board, top, 4, lambda clock: None)
    assert [inputs["adc_err_valid_i"] for inputs in seen] == [0, 0, 1, 0]


def test_pins_power_stage_and_pulse_monitor():
    top = FakeTop()
    plant = BuckPlant(phases=2, vout=0.75, capacitance=1e6, dcr=0.0, esr=0.0)
    board = pins.Board(top, plant)

    def script(clock):
        top.pwm_en_o.value = 0b01 if clock < 20 else 0b11
        if 3 <= clock < 15:
            top.pwm_o.value = 0b01
            top.fine_o.value = 7 if clock == 14 else 2
        if clock == 16:
            top.pwm_o.value = 0b10
        if 22 <= clock < 25:
            top.pwm_o.value = 0b10

    run_board(board, top, 30, script)
    monitor = board.monitor
    assert [(p.rise, p.fall, p.fine) for p in monitor.pulses[0]] == [(3, 15, 7)]
    assert monitor.pulses[0][0].on_ps == 12 * 3000.0 + 7 * 93.75
    assert [(p.rise, p.fall) for p in monitor.pulses[1]] == [(16, 17), (22, 25)]
    assert monitor.high_while_disabled == [(16, 1)]
    assert monitor.short_pulses(10 * 3000.0) == monitor.pulses[1]

    # phase 0 volt-seconds: twelve clocks and the last high clock's fine code
    expected = (12.0 * (12 * CLOCK_PERIOD + 7 * FINE_STEP) - 0.75 * 30 * CLOCK_PERIOD) / INDUCTANCE
    assert plant.current[0] == pytest.approx(expected, rel=1e-9)
