"""Slot spread of the average duty on the reset period, per phase count."""

import argparse
import math
import sys
from functools import lru_cache
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import loop_tuning as tuning  # noqa: E402
from plant import BuckPlant  # noqa: E402

PERIOD = tuning.PERIOD
FRAME = tuning.FRAME
POSITIONS = PERIOD // FRAME
UNITS_PER_CLOCK = tuning.UNITS_PER_CLOCK
VOUT = tuning.VID * tuning.DAC_LSB
VIN = 12.0
DCR = 0.3e-3
STEADY_DUTY = int(round(VOUT / VIN * tuning.DUTY_FULL))

# trim reach of BAL.LIMIT 61 at the steady duty. The loop spread must leave
# half of it to the board; the sweep forces DC levels that the loop does not
# hold, and must leave a third
TRIM_LIMIT = 61
TRIM_REACH = STEADY_DUTY * TRIM_LIMIT / 1024
SPREAD_BOUND = TRIM_REACH / 2
SWEEP_BOUND = TRIM_REACH * 2 / 3

# error correction words carry 8 fraction bits of an error LSB
CORRECTION_FRACTION = 8

# dither: DAC offsets -2 to +2 from an 8-bit LFSR, the offset word of each
# in error LSB (0.4 per DAC step)
LFSR_TAPS = 0xB8
LFSR_SEED = 0x01
LFSR_CYCLE = 255
OFFSET_WORDS = {a: int(round(a * tuning.DAC_LSB / tuning.ERROR_LSB * (1 << CORRECTION_FRACTION))) for a in range(-2, 3)}

# canceller: one entry per sample position, 12 fraction bits, learning by
# 2^-CANCEL_SHIFT of the difference on updates with |e| <= CANCEL_GATE
TABLE_FRACTION = 12
CANCEL_SHIFT = 5
CANCEL_GATE = 2
CANCEL_LIMIT = 1 << CORRECTION_FRACTION
MEAN_RECIPROCAL = (65536 + POSITIONS // 2) // POSITIONS

# ripple filter of the plan review: a boxcar in front of P and D, the
# length with the least sweep spread from 1 to 8 at each count
BOXCAR_LENGTHS = {1: 1, 2: 1, 3: 8, 4: 8, 5: 5, 6: 8, 7: 8, 8: 8}

MECHANISMS = ("as is", "boxcar", "dither", "canceller", "dither and canceller")
CHOSEN = "dither and canceller"

PIPELINES = (8, 9)
SWEEP_PHASES = tuple(range(FRAME))
SWEEP_LEVELS = 20
LOOP_PHASES = tuple(range(0, FRAME, 2))
LOOP_LOADS = (10.0, 37.5)
SETTLE_PERIODS = 60
# 255 periods hold every LFSR state at every sample position once
MEASURE_PERIODS = LFSR_CYCLE
PULSE_CLOCKS = 64


def lfsr_offsets(count, seed=LFSR_SEED):
    """DAC offset a of each update: (5 s) >> 8 less 2, with s the LFSR
    state, which steps once per update."""
    state = seed
    values = np.empty(count, dtype=int)
    for n in range(count):
        values[n] = ((5 * state) >> 8) - 2
        bit = bin(state & LFSR_TAPS).count("1") & 1
        state = ((state << 1) | bit) & 0xFF
    return values


class Canceller:
    """Table of the error at each sample position, in fixed point, for any
    leading shape of independent runs."""

    def __init__(self, shape=()):
        self.table = np.zeros(shape + (POSITIONS,), dtype=np.int64)
        self.pending = None

    def correction(self, position):
        """c of the conversion at this position. It is taken before start(),
        so it does not hold the write made at its own start."""
        mean = (self.table.sum(axis=-1) * MEAN_RECIPROCAL) >> 16
        shift = TABLE_FRACTION - CORRECTION_FRACTION
        return np.clip((self.table[..., position] - mean) >> shift, -CANCEL_LIMIT, CANCEL_LIMIT)

    def start(self):
        """The write of an earlier update lands at a conversion start."""
        if self.pending is not None:
            position, value, learn = self.pending
            entry = self.table[..., position]
            self.table[..., position] = np.where(learn, entry + ((value - entry) >> CANCEL_SHIFT), entry)
            self.pending = None

    def learn(self, position, code, offset_word):
        """Record the dither-corrected code of an update for the next start."""
        value = (np.asarray(code, dtype=np.int64) << TABLE_FRACTION) - (
            np.asarray(offset_word, dtype=np.int64) << (TABLE_FRACTION - CORRECTION_FRACTION))
        self.pending = (position, value, np.abs(code) <= CANCEL_GATE)


@lru_cache(maxsize=None)
def ripple(phases):
    """Output ripple over one period at equal duties, in volts, from the
    plant; the mean and the slow drift of the LC are taken out."""
    load = 20.0 * phases
    plant = BuckPlant(phases=phases, load=load, vout=VOUT, currents=[load / phases] * phases)
    duty = STEADY_DUTY + int(round(20.0 * DCR / VIN * tuning.DUTY_FULL))
    pwm = tuning.Pwm(phases)
    enable = (1 << phases) - 1
    samples = []
    for clock in range(31 * PERIOD + 1):
        mask, fine = pwm.step(clock, duty)
        plant.step(mask, enable, fine)
        if clock >= 30 * PERIOD - 1:
            samples.append(plant.vout)
    wave = np.array(samples[:PERIOD])
    wave = wave - np.linspace(0.0, samples[PERIOD] - samples[0], PERIOD, endpoint=False)
    return wave - wave.mean()


def sweep_errors(mechanism, phases, updates, levels):
    """Error seen by P and D in error LSB, shape (sample phase, DC level,
    update)."""
    wave = ripple(phases)
    n = np.arange(updates)
    clocks = (np.array(SWEEP_PHASES)[:, None] + FRAME * n[None, :]) % PERIOD
    analog = -wave[clocks][:, None, :] / tuning.ERROR_LSB + levels[None, :, None]
    offsets = lfsr_offsets(updates) if "dither" in mechanism else np.zeros(updates, dtype=int)
    words = np.array([OFFSET_WORDS[a] for a in offsets])
    codes = np.floor(analog + offsets * (tuning.DAC_LSB / tuning.ERROR_LSB) + 0.5).astype(np.int64)
    scale = 1 << CORRECTION_FRACTION
    if "canceller" in mechanism:
        canceller = Canceller(codes.shape[:-1])
        fixed = np.empty(codes.shape, dtype=np.int64)
        for k in range(updates):
            position = k % POSITIONS
            correction = canceller.correction(position)
            canceller.start()
            fixed[..., k] = codes[..., k] * scale - words[k] - correction
            canceller.learn(position, codes[..., k], words[k])
        return fixed / scale
    error = codes - words / scale
    if mechanism == "boxcar":
        length = BOXCAR_LENGTHS[phases]
        padded = np.concatenate([np.repeat(error[..., :1], length - 1, axis=-1), error], axis=-1)
        return np.lib.stride_tricks.sliding_window_view(padded, length, axis=-1).mean(axis=-1)
    return error


def proportional_derivative(bank, error):
    kp, _, kd, alpha = tuning.gains(bank)
    delta = np.diff(error, axis=-1, prepend=error[..., :1])
    derivative = np.zeros(error.shape[:-1])
    out = np.empty_like(error)
    for n in range(error.shape[-1]):
        derivative = alpha * derivative + kd * delta[..., n]
        out[..., n] = derivative
    return out + kp * error


def on_times(phases, pipeline, command, first_period, periods):
    """Average on-time of every slot by the trailing-edge rule of the PWM: a
    pulse that starts at its offset ends in the first high clock c with
    c >= the whole clocks of the command in effect, with its fine part when
    c equals them. command has shape (sample phase, ..., update)."""
    delay = tuning.first_pwm_clock(pipeline)
    count = np.arange(1, PULSE_CLOCKS + 1)
    result = []
    for offset in tuning.Pwm(phases).offsets:
        per_phase = []
        for phase in SWEEP_PHASES:
            starts = np.arange(first_period, first_period + periods) * PERIOD + offset
            index = (starts[:, None] + count[None, :] - 1 - phase - delay) // FRAME
            duty = command[phase][..., index]
            target = np.floor(np.maximum(duty, 0) / 4)
            whole = np.floor(target / 32)
            first = np.argmax(count >= whole, axis=-1)[..., None]
            ended_whole = np.take_along_axis(whole, first, axis=-1)[..., 0]
            elapsed = count[first[..., 0]]
            ended = np.take_along_axis(target, first, axis=-1)[..., 0] * 4
            per_phase.append(np.where(elapsed == ended_whole, ended, elapsed * UNITS_PER_CLOCK).mean(axis=-1))
        result.append(per_phase)
    return np.array(result)


def sweep_spread(mechanism, phases, pipeline):
    """Worst spread of the sweep, with its DC level and sample phase."""
    bank = tuning.reset_bank(phases - 1)
    levels = (np.arange(SWEEP_LEVELS) + 0.5) / SWEEP_LEVELS - 0.5
    periods = SETTLE_PERIODS + MEASURE_PERIODS + 1
    part = proportional_derivative(bank, sweep_errors(mechanism, phases, periods * POSITIONS, levels))
    command = STEADY_DUTY + part - part[..., -MEASURE_PERIODS * POSITIONS:].mean(axis=-1, keepdims=True)
    slots = on_times(phases, pipeline, command, SETTLE_PERIODS, MEASURE_PERIODS)
    spreads = slots.max(axis=0) - slots.min(axis=0)
    worst = np.unravel_index(np.argmax(spreads), spreads.shape)
    return float(spreads[worst]), float(levels[worst[1]]), SWEEP_PHASES[worst[0]]


def loop_spread(mechanism, phases, pipeline, load_per_phase, sample_phase):
    """Spread of the average on-times in closed loop on the plant, with the
    bank's gains in floating point and the error words in fixed point."""
    bank = tuning.reset_bank(phases - 1)
    kp, ki, kd, alpha = tuning.gains(bank)
    imax, umax = tuning.real(bank, "IMAX"), tuning.real(bank, "UMAX")
    load = load_per_phase * phases
    plant = BuckPlant(phases=phases, load=load, vout=VOUT, currents=[load / phases] * phases)
    pwm = tuning.Pwm(phases)
    enable = (1 << phases) - 1
    delay = tuning.first_pwm_clock(pipeline)
    duty = STEADY_DUTY + int(round(load_per_phase * DCR / VIN * tuning.DUTY_FULL))
    integ, derivative, previous = float(duty), 0.0, 0.0
    pending = []
    offsets = lfsr_offsets(LFSR_CYCLE) if "dither" in mechanism else np.zeros(LFSR_CYCLE, dtype=int)
    canceller = Canceller()
    history = []
    scale = 1 << CORRECTION_FRACTION
    on_time = np.zeros(phases)
    measure_from = SETTLE_PERIODS * PERIOD
    update = 0
    for clock in range((SETTLE_PERIODS + MEASURE_PERIODS) * PERIOD):
        while pending and pending[0][0] <= clock:
            duty = pending.pop(0)[1]
        mask, fine = pwm.step(clock, duty)
        plant.step(mask, enable, fine)
        if clock >= measure_from:
            for k in range(phases):
                if mask >> k & 1:
                    on_time[k] += UNITS_PER_CLOCK
                    if not pwm.high[k]:
                        on_time[k] += 4 * pwm.fine[k]
        if clock % FRAME != sample_phase:
            continue
        offset = int(offsets[update % LFSR_CYCLE])
        word = OFFSET_WORDS[offset]
        code = math.floor((VOUT + offset * tuning.DAC_LSB - plant.vout) / tuning.ERROR_LSB + 0.5)
        code = min(max(code, -256), 255)
        if "canceller" in mechanism:
            position = update % POSITIONS
            correction = int(canceller.correction(position))
            canceller.start()
            error = (code * scale - word - correction) / scale
            canceller.learn(position, code, word)
        else:
            error = code - word / scale
        if mechanism == "boxcar":
            history = (history + [error])[-BOXCAR_LENGTHS[phases]:]
            filtered = sum(history) / len(history)
        else:
            filtered = error
        derivative = alpha * derivative + kd * (filtered - previous)
        previous = filtered
        integ = min(max(integ + ki * error, 0.0), imax)
        command = min(max(kp * filtered + integ + derivative, 0.0), umax)
        pending.append((clock + delay, int(command)))
        update += 1
    return float(on_time.max() - on_time.min()) / MEASURE_PERIODS


def canceller_response(freqs, shift=CANCEL_SHIFT):
    """Linear response of the canceller from the error to x, without its
    clamps and rounding. The entry of update n last learnt update n - 26,
    that of update n - 1 likewise, and every other entry its latest
    sample."""
    z = np.exp(2j * np.pi * np.asarray(freqs) / tuning.UPDATE_RATE)
    g = 1.0 / (1 << shift)
    recent = g / (1 - (1 - g) * z ** -POSITIONS)
    older = recent * z ** -POSITIONS
    others = sum(z ** -i for i in range(2, POSITIONS)) * recent
    return 1 - older + (older + older / z + others) / POSITIONS


def margins(mechanism, phases, pipeline):
    """Phase and gain margins of the reset bank on the loop model, with the
    canceller in front of the compensator, or the boxcar in front of P and
    D only."""
    bank = tuning.reset_bank(phases - 1)
    kp, ki, kd, alpha = tuning.gains(bank)
    plant = tuning.LiftedPlant(phases, tuning.first_pwm_clock(pipeline) - 1).response(tuning.FREQS)
    z = np.exp(2j * np.pi * tuning.FREQS / tuning.UPDATE_RATE)
    integral = ki / (1 - 1 / z)
    others = kp + kd * (1 - 1 / z) / (1 - alpha / z)
    if "canceller" in mechanism:
        compensator = (integral + others) * canceller_response(tuning.FREQS)
    elif mechanism == "boxcar":
        length = BOXCAR_LENGTHS[phases]
        compensator = integral + others * sum(z ** -i for i in range(length)) / length
    else:
        compensator = integral + others
    figures = tuning.margins(compensator * plant)
    return figures["phase_margin_deg"], min(figures["gain_margin_db"], figures["gain_reduction_margin_db"])


def loop_worst(mechanism, phases, pipelines=PIPELINES, loads=LOOP_LOADS, sample_phases=LOOP_PHASES):
    return max(loop_spread(mechanism, phases, pipeline, load, phase)
               for pipeline in pipelines for load in loads for phase in sample_phases)


def sweep_worst(mechanism, phases, pipelines=PIPELINES):
    return max(sweep_spread(mechanism, phases, pipeline)[0] for pipeline in pipelines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--mechanism", action="append", choices=MECHANISMS, help="default: all")
    parser.add_argument("--loop", action="store_true", help="also close the loop on the plant (slow)")
    parser.add_argument("--margins", action="store_true", help="margins of the reset banks on the loop model")
    args = parser.parse_args()
    mechanisms = args.mechanism or list(MECHANISMS)
    if args.margins:
        for mechanism in mechanisms:
            for phases in range(1, 9):
                found = [margins(mechanism, phases, pipeline) for pipeline in PIPELINES]
                print(f"{mechanism:22s} {phases}  phase {min(f[0] for f in found):5.1f} deg"
                      f"  gain {min(f[1] for f in found):5.1f} dB")
        return
    print(f"trim reach {TRIM_REACH:.0f} duty LSB, bound {SPREAD_BOUND:.0f}")
    for mechanism in mechanisms:
        for phases in range(1, 9):
            line = f"{mechanism:22s} {phases}  sweep {sweep_worst(mechanism, phases):5.0f}"
            if args.loop and phases > 1:
                line += f"  loop {loop_worst(mechanism, phases):5.0f}"
            print(line, flush=True)


if __name__ == "__main__":
    main()
