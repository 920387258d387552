"""Closed-loop check of a compensator bank on the buck plant."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np
from scipy.linalg import expm

sys.path.insert(0, str(Path(__file__).resolve().parent))

import evr_model  # noqa: E402
from plant import CLOCK_PERIOD, BuckPlant, load_step  # noqa: E402

MAP = evr_model.MAP
FRAME = MAP.const("FRAME_LEN")
PERIOD = MAP.get("PWM_PERIOD", "PWM_PERIOD", MAP.reset("PWM_PERIOD"))
MIN_ON = MAP.get("PWM_MIN", "MIN_ON", MAP.reset("PWM_MIN"))
MIN_OFF = MAP.get("PWM_MIN", "MIN_OFF", MAP.reset("PWM_MIN"))
DMIN = MAP.get("DUTY_LIMIT", "DMIN", MAP.reset("DUTY_LIMIT"))
DMAX = MAP.get("DUTY_LIMIT", "DMAX", MAP.reset("DUTY_LIMIT"))
VIN_NOM = MAP.get("FF", "VIN_NOM", MAP.reset("FF"))
VID = MAP.reset("VID")
SS_SLEW = MAP.reset("SS_SLEW")
PGOOD_WINDOW = MAP.get("PGOOD", "WINDOW", MAP.reset("PGOOD"))
PGOOD_DELAY = MAP.get("PGOOD", "DELAY", MAP.reset("PGOOD"))

UNITS_PER_CLOCK = 128
FINE_PER_CLOCK = 32
DUTY_FULL = PERIOD * UNITS_PER_CLOCK
ERROR_LSB = 1.25e-3
DAC_LSB = 0.5e-3
VIN_LSB = 20e-3
SLEW_PER_MV_US = 6291
UPDATE_RATE = 1.0 / (FRAME * CLOCK_PERIOD)

# targets from the requirements
STEP_AMPS = 150.0
STEP_SLEW_A_PER_NS = 1.0
PEAK_LIMIT = 45e-3
SETTLE_TIME = 30e-6
SETTLE_LIMIT = 0.01 * VID * DAC_LSB

# a load step sized to the count, per phase
COUNT_STEP_AMPS = 30.0

# design limits of the loop, checked at every phase count
PHASE_MARGIN_MIN = 45.0
GAIN_MARGIN_MIN = 6.0

# design aims, reported but not failed: headroom under the peak target, and
# the duty kick of a one-LSB error toggle, which sets how far the phase
# currents drift apart without current balance
PEAK_AIM = 35e-3
KICK_AIM = 300.0

# error sample to valid, and valid to PWM register load in the default build
# (one clock less in the minimal build)
ADC_LATENCY = 4
PIPELINE = 8

# bank words: register name, fraction bits, width
FORMATS = {
    "KP": (6, 18),
    "KI": (14, 18),
    "KD": (6, 18),
    "ALPHA": (17, 18),
    "KAW": (14, 18),
    "IMAX": (0, 18),
    "IMIN": (0, 18),
    "UMAX": (0, 16),
    "UMIN": (0, 16),
}


# the eight-phase bank, from the search below; the derated set keeps it
# because lock may come at any count and it is stable at every count
BASE_BANK = {
    "KP": 2162,
    "KI": 6683,
    "KD": 22954,
    "ALPHA": 125823,
    "KAW": 1638,
    "IMAX": 16000,
    "IMIN": 0,
    "UMAX": 26000,
    "UMIN": 0,
}
BASE_PHASES = 8

# The upper shadow word of a coefficient is held at 511, so a larger KD
# would leave the upper channel below the main one.
SHADOW_DROP = 8
KD_LIMIT = (511 << SHADOW_DROP) - 1
SCALE_STEP = 1 / 32
# Largest scale of each count. Counts 3 to 7 may take the full 8/N. The
# two-phase bank at 4 carried a derivative state into the drop to one phase
# that moved the output by more than 8 mV, so it stops at 2.
SCALE_LIMITS = {2: 2.0, 3: 8 / 3, 4: 2.0, 5: 1.6, 6: 4 / 3, 7: 8 / 7}

# The one-phase bank, from search_count(1, ONE_PHASE_KD_LIMIT). The
# derivative state that bank 0 builds before a load step from one phase
# starts the all-on override is held through it and lands on eight phases at
# the hand-back. With the transient engine on, a bank 0 scaled by 4 from the
# eight-phase bank moved the output by 96 mV after that hand-back, and one
# with 1.5 times the eight-phase KD left it 7.9 mV away 30 us after the step.
# With the eight-phase KD the minimal build was still 6.5 mV away 30 us after
# a 30 A step on one phase, so KD is 1.2 times the eight-phase KD and KP, KI
# and ALPHA carry the rest.
ONE_PHASE_KD_LIMIT = 1.2
ONE_PHASE_BANK = dict(BASE_BANK, KP=5452, KI=8192, KD=27545, ALPHA=126484)
MARGIN_HEADROOM = 1.0
RESETS_INCLUDE = Path(__file__).resolve().parents[2] / "rtl" / "include" / "evr_bank_resets.vh"


def reset_bank(bank_set=BASE_PHASES - 1):
    return {name: MAP.reset(f"BANK{bank_set}_{name}") for name in FORMATS}


def scaled_bank(base, scale):
    bank = dict(base)
    for name in ("KP", "KI", "KD"):
        bank[name] = to_word(name, real(base, name) * scale)
    bank["KD"] = min(bank["KD"], KD_LIMIT)
    return bank


def margins_met(bank, phases):
    for pipeline in (PIPELINE, 6):
        found = linear_figures(bank, phases, pipeline)
        if found["pole_radius"] >= 1.0 or "phase_margin_deg" not in found:
            return False
        if found["phase_margin_deg"] < PHASE_MARGIN_MIN + MARGIN_HEADROOM:
            return False
        if min(found["gain_margin_db"], found["gain_reduction_margin_db"]) < GAIN_MARGIN_MIN + MARGIN_HEADROOM:
            return False
    return True


def count_bank(base, phases):
    """Bank for a phase count. The plant's gain from duty to output grows with
    the count (L/N), so KP, KI and KD of the eight-phase bank are raised by up
    to 8/N to hold the crossover (at most SCALE_LIMITS), and lowered in steps
    until every margin clears its limit with a degree or a decibel to spare.
    The one-phase bank is ONE_PHASE_BANK."""
    if phases == 1:
        return dict(ONE_PHASE_BANK)
    scale = min(BASE_PHASES / phases, SCALE_LIMITS.get(phases, 1.0))
    while scale > 1.0:
        bank = scaled_bank(base, scale)
        if margins_met(bank, phases):
            return bank
        scale -= SCALE_STEP
    return dict(base)


def count_banks(base=None):
    """Reset words of every set: banks 0 to 7 for 1 to 8 phases, then the
    derated set."""
    base = BASE_BANK if base is None else base
    banks = [count_bank(base, phases) for phases in range(1, BASE_PHASES + 1)]
    banks.append(dict(base))
    return banks


def resets_include(banks):
    lines = [
        "// reset words of the coefficient sets, generated by dv/model/loop_tuning.py --write-resets",
        "// banks 0 to 7 serve 1 to 8 phases and set 8 is the derated set",
    ]
    for bank_set, bank in enumerate(banks):
        lines.append("")
        for name in FORMATS:
            lines.append(f"localparam [31:0] EVR_BANK{bank_set}_{name}_RESET = 32'd{bank[name]};")
    lines += ["", "// the same words packed by set, set s in bits [32s+31:32s]"]
    for name in FORMATS:
        values = [f"32'd{bank[name]}" for bank in reversed(banks)]
        lines.append(f"localparam [{len(banks) * 32 - 1}:0] EVR_BANK_{name}_RESETS = {{")
        row = "  " + ", ".join(values)
        lines += [row] if len(row) <= 100 else [f"  {value}," for value in values[:-1]] + [f"  {values[-1]}"]
        lines.append("};")
    return "\n".join(lines) + "\n"


def real(bank, name):
    fraction, width = FORMATS[name]
    value = bank[name] & ((1 << width) - 1)
    if name not in ("UMAX", "UMIN") and value >> (width - 1):
        value -= 1 << width
    return value / (1 << fraction)


def to_word(name, value):
    fraction, width = FORMATS[name]
    return int(round(value * (1 << fraction))) & ((1 << width) - 1)


def gains(bank):
    return tuple(real(bank, name) for name in ("KP", "KI", "KD", "ALPHA"))


def kick_figures(bank):
    """Duty change on the first update after a one-LSB error step, and the
    gain to an error that alternates every update."""
    kp, ki, kd, alpha = gains(bank)
    return kp + ki + kd, abs(kp + ki / 2 + 2 * kd / (1 + alpha))


# linear model

def first_pwm_clock(pipeline):
    """Clocks from the sampled clock to the first one in which the PWM
    output follows the new command: ADC latency, the capture edge, the
    pipeline, the duty register and the registered PWM output."""
    return ADC_LATENCY + pipeline + 2


class LiftedPlant:
    """Averaged N-phase buck from command to error, sampled once per update.

    States are the total inductor current and the capacitor voltage.  The
    command is duty LSB at the nominal Vin, held per clock, and the new one
    takes over delay clocks into the frame (delay may exceed a frame).
    """

    def __init__(self, phases, delay, inductance=100e-9, dcr=0.3e-3, capacitance=3e-3, esr=0.1e-3, vin=12.0):
        l_total = inductance / phases
        r_total = dcr / phases
        a = np.array([[-(esr + r_total) / l_total, -1.0 / l_total], [1.0 / capacitance, 0.0]])
        b = np.array([[vin / DUTY_FULL / l_total, esr / l_total], [0.0, -1.0 / capacitance]])
        block = np.zeros((4, 4))
        block[:2, :2] = a * CLOCK_PERIOD
        block[:2, 2:] = b * CLOCK_PERIOD
        exact = expm(block)
        a_clock = exact[:2, :2]
        b_clock = exact[:2, 2:]

        powers = [np.linalg.matrix_power(a_clock, FRAME - 1 - j) for j in range(FRAME)]
        self.lag, split = divmod(delay, FRAME)
        self.phi = np.linalg.matrix_power(a_clock, FRAME)
        self.gamma_old = sum((powers[j] @ b_clock[:, 0] for j in range(split)), np.zeros(2))
        self.gamma_new = sum((powers[j] @ b_clock[:, 0] for j in range(split, FRAME)), np.zeros(2))
        self.load_powers = [powers[j] @ b_clock[:, 1] for j in range(FRAME)]
        self.output = np.array([esr, 1.0])
        self.esr = esr
        self.vin = vin

    def response(self, freqs):
        """Output in error LSB per duty LSB; the loop closes with a minus sign."""
        z = np.exp(2j * np.pi * freqs / UPDATE_RATE)
        values = []
        for zz in z:
            drive = self.gamma_old * zz ** (-self.lag - 1) + self.gamma_new * zz ** (-self.lag)
            state = np.linalg.solve(zz * np.eye(2) - self.phi, drive)
            values.append((self.output @ state) / ERROR_LSB)
        return np.array(values)

    def slowest_pole(self, kp, ki, kd, alpha):
        """Closed-loop pole of largest magnitude, without clamps or quantization.

        State: plant (2), commands u[n-1] .. u[n-lag-1], I, D, e[n-1].
        """
        history = self.lag + 1
        size = 2 + history + 3
        i_col, d_col, e_col = 2 + history, 3 + history, 4 + history
        # e[n] = -c x[n] / lsb, then u[n] from the compensator states
        e_row = np.zeros(size)
        e_row[:2] = -self.output / ERROR_LSB
        i_row = e_row * ki
        i_row[i_col] += 1.0
        d_row = e_row * kd
        d_row[d_col] += alpha
        d_row[e_col] -= kd
        u_row = e_row * kp + i_row + d_row

        step = np.zeros((size, size))
        new_row = u_row if self.lag == 0 else np.eye(size)[1 + self.lag]
        old_row = np.eye(size)[2 + self.lag]
        step[:2, :2] = self.phi
        step[:2] += np.outer(self.gamma_old, old_row) + np.outer(self.gamma_new, new_row)
        step[2] = u_row
        for j in range(1, history):
            step[2 + j, 2 + j - 1] = 1.0
        step[i_col] = i_row
        step[d_col] = d_row
        step[e_col] = e_row
        poles = np.linalg.eigvals(step)
        return poles[np.argmax(abs(poles))]


def compensator_response(kp, ki, kd, alpha, freqs):
    zi = np.exp(-2j * np.pi * freqs / UPDATE_RATE)
    return kp + ki / (1 - zi) + kd * (1 - zi) / (1 - alpha * zi)


FREQS = np.logspace(3, math.log10(0.4999 * UPDATE_RATE), 2500)


def margins(loop):
    """Phase margin at the highest unity crossing, gain margin at the
    -180 degree crossings above it, and the gain reduction margin at the
    crossings below it (the loop is conditionally stable around the LC
    resonance)."""
    magnitude = np.abs(loop)
    phase = np.degrees(np.unwrap(np.angle(loop)))
    unity = np.where((magnitude[:-1] - 1) * (magnitude[1:] - 1) < 0)[0]
    if not len(unity):
        return None
    crossover = unity[-1]
    phase_margin = (phase[crossover] + 180 + 180) % 360 - 180
    wrapped = (phase + 180) % 360
    turns = np.where(np.abs(np.diff(wrapped)) > 180)[0]
    upper = [-20 * math.log10(magnitude[j]) for j in turns if j > crossover]
    lower = [20 * math.log10(magnitude[j]) for j in turns if j < crossover]
    return {
        "crossover_khz": FREQS[crossover] / 1e3,
        "phase_margin_deg": phase_margin,
        "gain_margin_db": min(upper) if upper else math.inf,
        "gain_reduction_margin_db": min(lower) if lower else math.inf,
    }


def linear_figures(bank, phases, pipeline):
    plant = LiftedPlant(phases, first_pwm_clock(pipeline) - 1)
    kp, ki, kd, alpha = gains(bank)
    loop = compensator_response(kp, ki, kd, alpha, FREQS) * plant.response(FREQS)
    figures = margins(loop) or {}
    pole = plant.slowest_pole(kp, ki, kd, alpha)
    figures["pole_radius"] = abs(pole)
    figures["time_constant_us"] = -1e6 / (UPDATE_RATE * math.log(abs(pole))) if abs(pole) < 1 else math.inf
    figures["pole_khz"] = abs(np.angle(pole)) * UPDATE_RATE / (2 * math.pi) / 1e3
    return figures


def averaged_step(plant, kp, ki, kd, alpha, imax, umax, seconds=60e-6, start=2e-6, amps=STEP_AMPS):
    """Load step on the lifted plant with the float compensator and a
    quantized error; returns the peak and the largest deviation 30 us on."""
    frames = int(seconds * UPDATE_RATE)
    clocks = np.arange(frames * FRAME) * CLOCK_PERIOD
    load = np.clip((clocks - start) * STEP_SLEW_A_PER_NS * 1e9, 0.0, amps).reshape(frames, FRAME)
    vref = VID * DAC_LSB
    u_start = vref / plant.vin * DUTY_FULL
    state = np.array([0.0, vref])
    history = [u_start] * (plant.lag + 2)
    integ, deriv, e_prev = u_start, 0.0, 0
    peak = settled = 0.0
    for n in range(frames):
        vout = state[1] + plant.esr * (state[0] - load[n, 0])
        time = n * FRAME * CLOCK_PERIOD
        if time >= start:
            peak = max(peak, abs(vout - vref))
            if time >= start + SETTLE_TIME:
                settled = max(settled, abs(vout - vref))
        e = math.floor((vref - vout) / ERROR_LSB + 0.5)
        deriv = alpha * deriv + kd * (e - e_prev)
        e_prev = e
        integ = min(max(integ + ki * e, 0.0), imax)
        history.append(min(max(kp * e + integ + deriv, 0.0), umax))
        disturbance = sum(p * i for p, i in zip(plant.load_powers, load[n]))
        drive = plant.gamma_old * history[-plant.lag - 2] + plant.gamma_new * history[-plant.lag - 1]
        state = plant.phi @ state + drive + disturbance
    return peak, settled


def search(bank, cap, pipeline, seed):
    """Lowest averaged load-step peak with the kick at or below cap, margins
    met at every phase count, and the output settled within a third of the
    band after 30 us."""
    from scipy.optimize import differential_evolution

    plants = {n: LiftedPlant(n, first_pwm_clock(pipeline) - 1) for n in (1, 2, 4, 8)}
    responses = {n: plant.response(FREQS) for n, plant in plants.items()}

    def cost(vector):
        kp, ki, kd, alpha = vector
        penalty = 10 * max(0.0, max(kp + ki + kd, kp + ki / 2 + 2 * kd / (1 + alpha)) - cap)
        for n, response in responses.items():
            found = margins(compensator_response(kp, ki, kd, alpha, FREQS) * response)
            if found is None:
                return 1e3
            penalty += 2 * max(0.0, PHASE_MARGIN_MIN + 1 - found["phase_margin_deg"])
            penalty += 2 * max(0.0, GAIN_MARGIN_MIN + 1 - found["gain_margin_db"])
        peak, settled = averaged_step(plants[8], kp, ki, kd, alpha, real(bank, "IMAX"), real(bank, "UMAX"))
        penalty += 1e4 * max(0.0, settled - SETTLE_LIMIT / 3)
        return peak * 1e3 + penalty

    # ki stays well above the shadow's ki step (2^-6) so the shadow integrators
    # track the main one
    bounds = [(0, cap), (0.25, 4.0), (0, cap), (0.0, 0.99)]
    result = differential_evolution(cost, bounds, seed=seed, maxiter=60, popsize=15, tol=1e-7, polish=False)
    return result.x, result.fun


def search_count(phases, kd_limit):
    """Bank of one phase count with KD at kd_limit times the eight-phase KD.
    KP, KI and ALPHA are taken from a grid, keeping the banks whose margins
    clear their limits at both pipeline depths. The ten lowest deviations 30 us
    after an averaged step of COUNT_STEP_AMPS per phase are run again on the
    time-domain model with the pipelines of both builds, and the bank with the
    lowest of the larger deviations is kept."""
    plants = {depth: LiftedPlant(phases, first_pwm_clock(depth) - 1) for depth in (PIPELINE, 6)}
    responses = {depth: plant.response(FREQS) for depth, plant in plants.items()}
    kp_base, _, kd_base, _ = gains(BASE_BANK)
    kd = kd_limit * kd_base
    ranked = []
    for kp in np.linspace(kp_base, 6 * kp_base, 24):
        for ki in np.linspace(0.3, 1.5, 25):
            for alpha in (0.9, 0.93, 0.95, 0.96, 0.965, 0.97, 0.975, 0.98, 0.985, 0.99):
                figures = [margins(compensator_response(kp, ki, kd, alpha, FREQS) * r) for r in responses.values()]
                if any(found is None for found in figures):
                    continue
                if min(found["phase_margin_deg"] for found in figures) < PHASE_MARGIN_MIN + MARGIN_HEADROOM:
                    continue
                gain_margin = min(min(found["gain_margin_db"], found["gain_reduction_margin_db"]) for found in figures)
                if gain_margin < GAIN_MARGIN_MIN + MARGIN_HEADROOM:
                    continue
                bank = dict(BASE_BANK, KP=to_word("KP", kp), KI=to_word("KI", ki), KD=to_word("KD", kd),
                            ALPHA=to_word("ALPHA", alpha))
                if not margins_met(bank, phases):
                    continue
                _, settled = averaged_step(
                    plants[PIPELINE], *gains(bank), real(bank, "IMAX"), real(bank, "UMAX"),
                    amps=COUNT_STEP_AMPS * phases,
                )
                ranked.append((settled, bank))
    ranked.sort(key=lambda item: item[0])
    timed = []
    for _, bank in ranked[:10]:
        steps = [load_step_run(bank, phases, COUNT_STEP_AMPS * phases, depth) for depth in (PIPELINE, PIPELINE - 1)]
        timed.append((max(step["settled"] for step in steps), max(step["peak"] for step in steps), bank))
    return min(timed, key=lambda item: item[:2])[2]


# time-domain model

class Pwm:
    """Trailing-edge channels on one period counter, slot s starting at
    s x P / N, one pulse per period, minimum on and off times, the fine code
    on the last high clock and a first-order sigma-delta on the dither bits.
    The on-time limit of P - MIN_OFF keeps every low time at MIN_OFF or more
    with a fixed period."""

    def __init__(self, phases):
        share = (65536 + phases - 1) // phases
        self.offsets = [(s * PERIOD * share) >> 16 for s in range(phases)]
        self.phases = phases
        self.high = [False] * phases
        self.clocks = [0] * phases
        self.carry = [0] * phases
        self.accumulator = [0] * phases
        self.fine = [0] * phases

    def target(self, duty, k):
        wanted = (duty >> 2) + self.carry[k]
        return max(min(wanted, (PERIOD - MIN_OFF) * FINE_PER_CLOCK), MIN_ON * FINE_PER_CLOCK)

    def step(self, clock, duty):
        """PWM mask and packed fine codes for this clock."""
        count = clock % PERIOD
        mask = 0
        fine_word = 0
        for k in range(self.phases):
            if not self.high[k] and count == self.offsets[k]:
                self.accumulator[k] += duty & 3
                self.carry[k] = self.accumulator[k] >> 2
                self.accumulator[k] &= 3
                if duty >= MIN_ON * UNITS_PER_CLOCK:
                    self.high[k] = True
                    self.clocks[k] = 0
            if self.high[k]:
                mask |= 1 << k
                self.clocks[k] += 1
                target = self.target(duty, k)
                whole = target // FINE_PER_CLOCK
                if self.clocks[k] >= whole:
                    self.fine[k] = target % FINE_PER_CLOCK if self.clocks[k] == whole else 0
                    self.high[k] = False
            fine_word |= self.fine[k] << (5 * k)
        return mask, fine_word


class ClosedLoop:
    """Bit-exact compensator, reference and PWM around BuckPlant."""

    def __init__(self, bank, plant, pipeline=PIPELINE, ss_slew=SS_SLEW, regulating=False):
        self.bank = evr_model.Coefficients(bank)
        self.plant = plant
        self.pwm = Pwm(plant.phases)
        self.delay = first_pwm_clock(pipeline)
        self.compensator = evr_model.Compensator()
        self.ss_slew = ss_slew
        self.target = VID << 16
        self.pending = []
        self.duty = 0
        self.vout_samples = []
        self.regulate_clock = None
        if regulating:
            self.reference = self.target
            steady = int(plant.vout / plant.vin * DUTY_FULL)
            self.compensator.integ = steady << 16
            self.duty = steady
            self.regulate_clock = 0
        else:
            self.reference = 0
        self.dac = self.reference >> 16

    def run(self, clocks, observer=None):
        plant = self.plant
        for _ in range(clocks):
            clock = plant.clock
            while self.pending and self.pending[0][0] <= clock:
                self.duty = self.pending.pop(0)[1]
            mask, fine = self.pwm.step(clock, self.duty)
            plant.step(mask, (1 << plant.phases) - 1, fine)
            if clock % FRAME == 0:
                self.update(clock)
            if observer is not None:
                observer(clock)

    def update(self, clock):
        plant = self.plant
        e = evr_model.clamp(math.floor((self.dac * DAC_LSB - plant.vout) / ERROR_LSB + 0.5), -256, 255)
        vin_code = math.floor(plant.vin / VIN_LSB + 0.5)
        f = evr_model.ff_factor(vin_code, VIN_NOM, True)
        duty = self.compensator.update(e, self.bank, f, DMIN, DMAX, True, 0)
        self.pending.append((clock + self.delay, duty))
        self.reference = evr_model.toward(self.reference, self.target, self.ss_slew)
        self.dac = self.reference >> 16
        if self.regulate_clock is None and self.reference == self.target:
            self.regulate_clock = clock
        self.vout_samples.append((clock, math.floor(plant.vout / DAC_LSB + 0.5)))

    def pgood_clock(self):
        count = 0
        for clock, code in self.vout_samples:
            if self.regulate_clock is None or clock < self.regulate_clock:
                continue
            count = count + 1 if abs(code - VID) <= PGOOD_WINDOW else 0
            if count == PGOOD_DELAY:
                return clock
        return None


def clocks_for(seconds):
    return int(round(seconds / CLOCK_PERIOD))


def load_step_run(bank, phases=8, amps=STEP_AMPS, pipeline=PIPELINE, settle_first=20e-6):
    """Step from 0 A at 1 A/ns after settling in regulation; peak, deviation
    30 us on, and the spread of the phase currents over the last 5 us."""
    vref = VID * DAC_LSB
    plant = BuckPlant(phases=phases, vout=vref)
    loop = ClosedLoop(bank, plant, pipeline, regulating=True)
    loop.run(clocks_for(settle_first))
    start = plant.time + 10 * CLOCK_PERIOD
    plant.load_wave = load_step(start, 0.0, amps, STEP_SLEW_A_PER_NS)
    start_clock = clocks_for(start)
    settle_clock = start_clock + clocks_for(SETTLE_TIME)
    average_from = start_clock + clocks_for(SETTLE_TIME + 25e-6)
    figures = {"peak": 0.0, "settled": 0.0, "phase_max": 0.0}
    sums = [0.0] * phases
    samples = [0]

    def observe(clock):
        deviation = abs(plant.vout - vref)
        if clock >= start_clock:
            figures["peak"] = max(figures["peak"], deviation)
            figures["phase_max"] = max(figures["phase_max"], max(plant.current))
        if clock >= settle_clock:
            figures["settled"] = max(figures["settled"], deviation)
        if clock >= average_from:
            for k in range(phases):
                sums[k] += plant.current[k]
            samples[0] += 1

    loop.run(clocks_for(SETTLE_TIME + 30e-6), observe)
    averages = [total / samples[0] for total in sums]
    figures["spread"] = max(averages) - min(averages)
    figures["currents"] = averages
    return figures


def soft_start_run(bank, slew_mv_us, pipeline=PIPELINE):
    plant = BuckPlant(vout=0.0)
    slew = int(round(slew_mv_us * SLEW_PER_MV_US))
    loop = ClosedLoop(bank, plant, pipeline, ss_slew=slew)
    figures = {"vout_max": 0.0}

    def observe(clock):
        figures["vout_max"] = max(figures["vout_max"], plant.vout)

    ramp = VID * DAC_LSB / (slew_mv_us * 1e3)
    loop.run(clocks_for(ramp + 40e-6), observe)
    figures["overshoot"] = figures["vout_max"] - VID * DAC_LSB
    pgood = loop.pgood_clock()
    figures["target_to_pgood_us"] = None if pgood is None else (pgood - loop.regulate_clock) * CLOCK_PERIOD * 1e6
    return figures


# report

def describe(bank):
    words = ", ".join(f"{name} {bank[name]} ({real(bank, name):g})" for name in FORMATS)
    kick, alternating = kick_figures(bank)
    return f"{words}\nkick {kick:.1f} duty LSB per error LSB, alternating-error gain {alternating:.1f}"


def evaluate(bank, quick=False):
    """Print every figure; return the missed targets and limits, and the
    missed aims."""
    missed = []
    aims = []
    print(describe(bank))
    kick, alternating = kick_figures(bank)
    if max(kick, alternating) > KICK_AIM:
        aims.append(f"kick {max(kick, alternating):.0f} duty LSB above {KICK_AIM:.0f}")

    print("\nlinear loop (averaged plant, error sample to PWM)")
    print("phases  pipeline  crossover kHz  PM deg  GM dB  GM low dB  slowest pole: radius  tau us  kHz")
    for phases in (8, 4, 2, 1):
        for pipeline in (PIPELINE, 6):
            found = linear_figures(bank, phases, pipeline)
            print(
                f"{phases:6d}  {pipeline:8d}  {found.get('crossover_khz', math.nan):13.1f}  "
                f"{found.get('phase_margin_deg', math.nan):6.1f}  {found.get('gain_margin_db', math.nan):5.1f}  "
                f"{found.get('gain_reduction_margin_db', math.nan):9.1f}  {found['pole_radius']:20.5f}  "
                f"{found['time_constant_us']:6.1f}  {found['pole_khz']:4.1f}"
            )
            if found["pole_radius"] >= 1.0:
                missed.append(f"unstable at {phases} phases, pipeline {pipeline}")
            elif found["phase_margin_deg"] < PHASE_MARGIN_MIN or found["gain_margin_db"] < GAIN_MARGIN_MIN:
                missed.append(f"margins at {phases} phases, pipeline {pipeline}")

    print("\ntime domain (BuckPlant, 12 V, 0.75 V)")
    step = load_step_run(bank)
    print(
        f"0 to {STEP_AMPS:.0f} A at 8 phases: peak {step['peak'] * 1e3:.2f} mV, "
        f"after 30 us {step['settled'] * 1e3:.2f} mV, phase currents "
        f"{' '.join(f'{i:.1f}' for i in step['currents'])} A (spread {step['spread']:.1f} A), "
        f"highest phase current {step['phase_max']:.1f} A"
    )
    if step["peak"] > PEAK_LIMIT:
        missed.append(f"load-step peak {step['peak'] * 1e3:.1f} mV")
    elif step["peak"] > PEAK_AIM:
        aims.append(f"load-step peak {step['peak'] * 1e3:.1f} mV above {PEAK_AIM * 1e3:.0f} mV")
    if step["settled"] > SETTLE_LIMIT:
        missed.append(f"deviation after 30 us {step['settled'] * 1e3:.2f} mV")
    if quick:
        return missed, aims

    for phases in (4, 2, 1):
        small = load_step_run(bank, phases, amps=10.0 * phases)
        print(
            f"0 to {10 * phases} A at {phases} phases: peak {small['peak'] * 1e3:.2f} mV, "
            f"after 30 us {small['settled'] * 1e3:.2f} mV"
        )

    for slew in (5, 40):
        start = soft_start_run(bank, slew)
        pgood = start["target_to_pgood_us"]
        pgood_text = "never" if pgood is None else f"{pgood:.1f} us"
        print(f"soft start at {slew} mV/us: overshoot {start['overshoot'] * 1e3:.2f} mV, target to pgood {pgood_text}")
        if pgood is None:
            missed.append(f"no power good after soft start at {slew} mV/us")
    return missed, aims


def evaluate_sets(banks):
    """Margins and a load step of COUNT_STEP_AMPS per phase of every bank at
    its own phase count; returns what is missed."""
    missed = []
    print("bank  phases  scale  KP      KI      KD      crossover kHz  PM deg  GM dB  GM low dB  "
          "step peak mV  after 30 us mV")
    for index, bank in enumerate(banks[:BASE_PHASES]):
        phases = index + 1
        scale = real(bank, "KP") / real(BASE_BANK, "KP")
        found = linear_figures(bank, phases, PIPELINE)
        step = load_step_run(bank, phases, amps=COUNT_STEP_AMPS * phases)
        print(
            f"{index:4d}  {phases:6d}  {scale:5.2f}  {bank['KP']:6d}  {bank['KI']:6d}  {bank['KD']:6d}  "
            f"{found.get('crossover_khz', math.nan):13.1f}  {found.get('phase_margin_deg', math.nan):6.1f}  "
            f"{found.get('gain_margin_db', math.nan):5.1f}  {found.get('gain_reduction_margin_db', math.nan):9.1f}  "
            f"{step['peak'] * 1e3:12.2f}  {step['settled'] * 1e3:14.2f}"
        )
        if not margins_met(bank, phases):
            missed.append(f"margins of bank {index} at {phases} phases")
        if step["peak"] > PEAK_LIMIT or step["settled"] > SETTLE_LIMIT:
            missed.append(f"load step of bank {index} at {phases} phases")
    print()
    missed += evaluate(banks[BASE_PHASES - 1])[0]
    return missed


def parse_bank(items):
    bank = reset_bank()
    for item in items:
        name, _, value = item.partition("=")
        name = name.upper()
        if name not in FORMATS:
            raise SystemExit(f"unknown bank word {name}")
        bank[name] = int(value, 0)
    return bank


def main():
    parser = argparse.ArgumentParser(
        description="Check a compensator bank against the load-step and loop targets; exits 1 if one is missed."
    )
    parser.add_argument(
        "--bank", nargs="*", default=[], metavar="NAME=VALUE", help="bank words to check instead of the reset values"
    )
    parser.add_argument(
        "--search", type=float, metavar="CAP", help="first search KP, KI, KD and ALPHA for a kick of at most CAP"
    )
    parser.add_argument(
        "--search-count", type=int, metavar="N",
        help="search the bank of N phases with ONE_PHASE_KD_LIMIT times the eight-phase KD and check it at N",
    )
    parser.add_argument("--seed", type=int, default=1, help="seed of the search")
    parser.add_argument("--quick", action="store_true", help="8 phases and the load step only")
    parser.add_argument(
        "--write-resets", action="store_true",
        help=f"build the bank of every phase count, check each at its count "
             f"and write {RESETS_INCLUDE.name}",
    )
    args = parser.parse_args()

    if args.write_resets:
        banks = count_banks()
        missed = evaluate_sets(banks)
        RESETS_INCLUDE.write_text(resets_include(banks))
        print(f"\nwrote {RESETS_INCLUDE}")
        if missed:
            print("\nmissed: " + "; ".join(missed))
            return 1
        return 0

    if args.search_count is not None:
        phases = args.search_count
        bank = search_count(phases, ONE_PHASE_KD_LIMIT)
        print(describe(bank))
        found = linear_figures(bank, phases, PIPELINE)
        step = load_step_run(bank, phases, amps=COUNT_STEP_AMPS * phases)
        print(
            f"{phases} phases: crossover {found['crossover_khz']:.1f} kHz, phase margin "
            f"{found['phase_margin_deg']:.1f} deg, step of {COUNT_STEP_AMPS * phases:.0f} A peak "
            f"{step['peak'] * 1e3:.2f} mV, after 30 us {step['settled'] * 1e3:.2f} mV"
        )
        return 0 if margins_met(bank, phases) else 1

    bank = parse_bank(args.bank)
    if args.search is not None:
        (kp, ki, kd, alpha), cost = search(bank, args.search, PIPELINE, args.seed)
        print(f"search: kp {kp:.3f} ki {ki:.4f} kd {kd:.3f} alpha {alpha:.4f}, averaged peak {cost:.2f} mV")
        for name, value in zip(("KP", "KI", "KD", "ALPHA"), (kp, ki, kd, alpha)):
            bank[name] = to_word(name, value)

    missed, aims = evaluate(bank, args.quick)
    if aims:
        print("\naims not met: " + "; ".join(aims))
    if missed:
        print("\nmissed: " + "; ".join(missed))
        return 1
    print("\ntargets and loop limits met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
