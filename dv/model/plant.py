import bisect

CLOCK_PERIOD = 3.0e-9
FINE_STEP = CLOCK_PERIOD / 32.0
FINE_BITS = 5
FINE_MASK = (1 << FINE_BITS) - 1


class Waveform:
    """Piecewise-linear function of time, held constant outside its points."""

    def __init__(self, points):
        points = sorted((float(t), float(v)) for t, v in points)
        if not points:
            raise ValueError("a waveform needs at least one point")
        self.times = [t for t, _ in points]
        self.values = [v for _, v in points]
        self.constant = len(points) == 1
        self._last_time = self.times[-1]
        self._last_value = self.values[-1]

        # cumulative integral at each point
        self._area = [0.0]
        for j in range(1, len(points)):
            width = self.times[j] - self.times[j - 1]
            self._area.append(self._area[-1] + width * 0.5 * (self.values[j] + self.values[j - 1]))

    @classmethod
    def constant_value(cls, value):
        return cls([(0.0, value)])

    @classmethod
    def steps(cls, initial, changes):
        """Build from (start time s, target, slew per second) entries.

        A slew of None or 0 makes an ideal step.  Each change starts from the
        value reached by the one before it.
        """
        points = [(0.0, initial)]
        level = initial
        last_time = 0.0
        for start, target, slew in changes:
            if start < last_time:
                raise ValueError("waveform changes must be in time order")
            points.append((start, level))
            if slew:
                end = start + abs(target - level) / abs(slew)
            else:
                end = start
            if end == start:
                end = start + 1e-15
            points.append((end, target))
            level = target
            last_time = end
        return cls(points)

    def value(self, time):
        if time >= self._last_time:
            return self._last_value
        if time <= self.times[0]:
            return self.values[0]
        j = bisect.bisect_right(self.times, time) - 1
        t_a = self.times[j]
        t_b = self.times[j + 1]
        v_a = self.values[j]
        return v_a + (self.values[j + 1] - v_a) * (time - t_a) / (t_b - t_a)

    def _integral(self, time):
        if time <= self.times[0]:
            return (time - self.times[0]) * self.values[0]
        if time >= self._last_time:
            return self._area[-1] + (time - self._last_time) * self._last_value
        j = bisect.bisect_right(self.times, time) - 1
        return self._area[j] + (time - self.times[j]) * 0.5 * (self.values[j] + self.value(time))

    def mean(self, start, end):
        if self.constant or start >= self._last_time:
            return self._last_value
        if end <= self.times[0]:
            return self.values[0]
        return (self._integral(end) - self._integral(start)) / (end - start)


def as_waveform(item):
    if isinstance(item, Waveform):
        return item
    return Waveform.constant_value(item)


def load_step(start, low, high, slew_a_per_ns, hold=None):
    """Load step from low to high at start, with an optional return after hold."""
    slew = slew_a_per_ns * 1e9
    changes = [(start, high, slew)]
    if hold is not None:
        changes.append((start + abs(high - low) / slew + hold, low, slew))
    return Waveform.steps(low, changes)


def load_ramp(start, end, low, high):
    return Waveform([(start, low), (end, high)])


# spread of a built eight-phase board: inductance within 8%, DCR within 12%,
# and a switch-node offset per phase that stands for unequal dead times and
# driver delays (1 mV is about 0.1 ns of on-time at 12 V in)
MISMATCH_INDUCTANCE = (1.04, 0.95, 1.08, 0.97, 0.92, 1.02, 1.06, 0.96)
MISMATCH_DCR = (1.10, 0.92, 1.04, 0.88, 1.12, 0.97, 1.06, 0.91)
MISMATCH_OFFSET = (3.0e-3, -2.0e-3, 1.0e-3, -3.0e-3, 2.0e-3, 0.0, -1.0e-3, 2.5e-3)


def mismatched(phases=8, inductance=100e-9, dcr=0.3e-3):
    """Keyword arguments of BuckPlant for the mismatched board."""
    return {
        "inductance": [inductance * scale for scale in MISMATCH_INDUCTANCE[:phases]],
        "dcr": [dcr * scale for scale in MISMATCH_DCR[:phases]],
        "switch_offset": list(MISMATCH_OFFSET[:phases]),
    }


class BuckPlant:
    """N-phase synchronous buck with a shared output capacitor and ESR.

    Each phase has an inductor with its DCR, a power stage whose enable low
    means tri-state, and a delay cell that stretches the falling edge of its
    PWM by the fine code held in the last high clock.  In tri-state a body
    diode carries the inductor current until it reaches zero.  The load is a
    scripted current plus an optional conductance.

    step() advances one clock.  Inside a clock each switch node is piecewise
    constant, so the inductors are integrated with the trapezoidal rule on the
    clock-average switch voltage, which keeps the volt-seconds of a fine edge
    exact, and the capacitor gets the exact charge of the kinked ramp.

    switch_offset adds a constant voltage per phase to the switch node while
    its stage is enabled, so equal duties give unequal phase currents.
    """

    def __init__(
        self,
        phases=8,
        inductance=100e-9,
        dcr=0.3e-3,
        capacitance=3e-3,
        esr=0.1e-3,
        vin=12.0,
        load=0.0,
        load_conductance=0.0,
        temperature=25.0,
        diode_drop=0.7,
        vout=0.0,
        currents=None,
        clock_period=CLOCK_PERIOD,
        switch_offset=0.0,
    ):
        self.phases = phases
        self.inductance = self._per_phase(inductance)
        self.dcr = self._per_phase(dcr)
        self.switch_offset = self._per_phase(switch_offset)
        self.capacitance = float(capacitance)
        self.esr = float(esr)
        self.vin_wave = as_waveform(vin)
        self.load_wave = as_waveform(load)
        self.temperature_wave = as_waveform(temperature)
        self.load_conductance = float(load_conductance)
        self.diode_drop = float(diode_drop)
        self.dt = float(clock_period)
        self.fine_step = self.dt / 32.0

        # trapezoidal coefficients per phase
        half = 0.5 * self.dt
        self._decay = [
            (l - r * half) / (l + r * half) for l, r in zip(self.inductance, self.dcr)
        ]
        self._gain = [self.dt / (l + r * half) for l, r in zip(self.inductance, self.dcr)]
        self._g_mid = half / self.capacitance + self.esr

        self.clock = 0
        self.previous_pwm = 0
        self.fine_held = [0] * phases
        self.current = [0.0] * phases
        self.vcap = 0.0
        self.vout = 0.0
        self.set_state(vout, currents)

    def _per_phase(self, item):
        if isinstance(item, (list, tuple)):
            if len(item) != self.phases:
                raise ValueError("per-phase list has the wrong length")
            return [float(x) for x in item]
        return [float(item)] * self.phases

    def set_state(self, vout, currents=None):
        """Set the sense voltage and the inductor currents at the present time."""
        if currents is None:
            currents = [0.0] * self.phases
        self.current = [float(i) for i in currents]
        load = self.load_wave.value(self.time) + self.load_conductance * vout
        self.vcap = vout - self.esr * (sum(self.current) - load)
        self.vout = float(vout)

    @property
    def time(self):
        return self.clock * self.dt

    @property
    def total_current(self):
        return sum(self.current)

    @property
    def load_current(self):
        return self.load_wave.value(self.time) + self.load_conductance * self.vout

    @property
    def vin(self):
        return self.vin_wave.value(self.time)

    @property
    def temperature(self):
        return self.temperature_wave.value(self.time)

    def step(self, pwm, enable, fine):
        """Advance one clock.

        pwm, enable: phase bit masks held during the clock (bit k is phase k).
        fine: the fine codes held during the clock, phase k at bits [5k+4:5k].
        """
        dt = self.dt
        start = self.clock * dt
        end = start + dt
        vin = self.vin_wave.mean(start, end)
        load_mean = self.load_wave.mean(start, end)
        vout = self.vout
        diode = self.diode_drop
        current = self.current
        decay = self._decay
        gain = self._gain
        previous_pwm = self.previous_pwm
        fine_held = self.fine_held
        switch_offset = self.switch_offset

        # classify each phase over the clock
        linear_sum = 0.0
        linear_gain = 0.0
        charge = 0.0
        drive = [0.0] * self.phases
        linear = [False] * self.phases
        for k in range(self.phases):
            bit = 1 << k
            i_start = current[k]
            high = pwm & bit
            if high:
                fine_held[k] = (fine >> (FINE_BITS * k)) & FINE_MASK

            if enable & bit:
                if high:
                    v_switch = vin
                elif previous_pwm & bit:
                    on_time = fine_held[k] * self.fine_step
                    v_switch = vin * on_time / dt
                    # exact charge of the kinked ramp against its chord
                    charge += vin * on_time * (dt - on_time) / (2.0 * self.inductance[k])
                else:
                    v_switch = 0.0
                v_switch += switch_offset[k]
            elif i_start > 0.0:
                v_switch = -diode
                slope = (-diode - vout - self.dcr[k] * i_start) / self.inductance[k]
                if slope >= 0.0:
                    pass
                elif i_start + slope * dt <= 0.0:
                    zero_time = -i_start / slope
                    charge += 0.5 * i_start * zero_time
                    current[k] = 0.0
                    continue
            elif i_start < 0.0:
                v_switch = vin + diode
                slope = (vin + diode - vout - self.dcr[k] * i_start) / self.inductance[k]
                if slope <= 0.0:
                    pass
                elif i_start + slope * dt >= 0.0:
                    zero_time = -i_start / slope
                    charge += 0.5 * i_start * zero_time
                    current[k] = 0.0
                    continue
            elif vout > vin + diode:
                v_switch = vin + diode
            elif vout < -diode:
                v_switch = -diode
            else:
                continue

            linear[k] = True
            drive[k] = v_switch
            linear_sum += (1.0 + decay[k]) * i_start + gain[k] * v_switch
            linear_gain += gain[k]

        # solve the mid-clock output voltage
        conductance = 0.5 * linear_gain + self.load_conductance
        net_fixed = 0.5 * linear_sum + charge / dt - load_mean
        g_mid = self._g_mid
        vout_mid = (self.vcap + g_mid * net_fixed) / (1.0 + g_mid * conductance)
        net_current = net_fixed - conductance * vout_mid
        self.vcap += net_current * dt / self.capacitance

        # inductor currents at the end of the clock
        for k in range(self.phases):
            if not linear[k]:
                continue
            i_start = current[k]
            i_end = decay[k] * i_start + gain[k] * (drive[k] - vout_mid)
            if not enable & (1 << k):
                # a body diode blocks reverse current
                if drive[k] < 0.0 and i_end < 0.0 <= i_start:
                    i_end = 0.0
                elif drive[k] > 0.0 and i_end > 0.0 >= i_start:
                    i_end = 0.0
            current[k] = i_end

        self.previous_pwm = pwm
        self.clock += 1
        load_end = self.load_wave.value(end)
        total = sum(current)
        self.vout = (self.vcap + self.esr * (total - load_end)) / (1.0 + self.esr * self.load_conductance)
        return self.vout

    def run(self, clocks, pwm, enable, fine=0):
        for _ in range(clocks):
            self.step(pwm, enable, fine)
        return self.vout
