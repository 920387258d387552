import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly

import cover_points
import evr_model
import regmap
from apb import ApbMaster
from pins import CURRENT_LSB, DAC_LSB, ERROR_LSB, TEMPERATURE_LSB, TEMPERATURE_ZERO, VIN_LSB, VOUT_LSB, quantize

CLOCK_NS = 3


def bench_parameters():
    values = {}
    for item in os.environ.get("EVR_BENCH_PARAMS", "").split():
        name, value = item.split("=", 1)
        values[name] = int(value, 0)
    return values


def read_int(handle):
    value = handle.value
    if not value.is_resolvable:
        return None
    return int(value)


def fast_reader(handle):
    """A reader of the handle that takes the simulator's bit string directly,
    several times faster than building a LogicArray; None for X or Z."""
    raw = getattr(handle, "_handle", None)
    fetch = getattr(raw, "get_signal_val_binstr", None)
    if fetch is None:
        return lambda: read_int(handle)

    def read():
        try:
            return int(fetch(), 2)
        except ValueError:
            return None

    return read


def read_signed(handle, width):
    value = read_int(handle)
    if value is None:
        return None
    return value - (1 << width) if value >> (width - 1) else value


class ScriptedAdc:
    """One converter answering each start with a code chosen at the start.

    A start seen high in clock c is sampled at edge c + 1, and the valid
    strobe is driven in clock c + latency, so it is sampled at edge
    c + 1 + latency. After vary_latency() the latency is drawn for each
    conversion, and the returns keep the order of their starts.

    faults maps the index of a conversion, counted from the first start, to
    ("lost",), ("late", clocks), ("tag", tag), ("tag_xor", mask) or
    ("tag_back", n), which returns the tag of the start n conversions
    earlier. A late conversion pushes the ones behind it back as far as the
    start order needs. valid_index holds the index of the conversion behind
    each entry of valids."""

    def __init__(self, name, latency, width, code_handle, valid_handle, tag_handle=None):
        self.name = name
        self.latency = latency
        self.width = width
        self.code_handle = code_handle
        self.valid_handle = valid_handle
        self.tag_handle = tag_handle
        self.pending = deque()
        self.valid_high = False
        self.drop = False
        self.drop_next = 0
        self.tag_xor = 0
        self.tag_errors = 0
        self.starts = []
        self.valids = []
        self.latency_range = None
        self.latency_rng = None
        self.latencies = []
        self.faults = {}
        self.fates = []
        self.due_index = {}
        self.valid_index = []
        code_handle.value = 0
        valid_handle.value = 0
        if tag_handle is not None:
            tag_handle.value = 0

    def start(self, clock, code, tag=0):
        index = len(self.starts)
        self.starts.append((clock + 1, tag))
        fault = self.faults.pop(index, None)
        if fault is not None:
            self.fates.append((index, clock + 1, tag, fault))
        if self.drop or self.drop_next or (fault is not None and fault[0] == "lost"):
            self.drop_next = max(0, self.drop_next - 1)
            return None
        returned_tag = tag ^ self.tag_xor
        if fault is not None and fault[0] == "tag":
            returned_tag = fault[1]
        elif fault is not None and fault[0] == "tag_back":
            returned_tag = self.starts[index - fault[1]][1]
        elif fault is not None and fault[0] == "tag_xor":
            returned_tag = tag ^ fault[1]
        if self.tag_errors:
            # half a rotation away, so the wrong tag matches no start in flight
            self.tag_errors -= 1
            returned_tag ^= 4
        latency = self.latency
        if self.latency_range is not None:
            low, high, max_change = self.latency_range
            if max_change is not None and self.latencies:
                low = max(low, self.latencies[-1] - max_change)
                high = min(high, self.latencies[-1] + max_change)
            latency = self.latency_rng.randint(low, high)
            if self.pending:
                latency = max(latency, self.pending[-1][0] + 1 - clock)
            self.latencies.append(latency)
        if fault is not None and fault[0] == "late":
            latency += fault[1]
        if self.pending and self.pending[-1][3] is not None:
            latency = max(latency, self.pending[-1][0] + 1 - clock)
        self.pending.append((clock + latency, code, returned_tag, tag))
        self.due_index[clock + latency] = index
        return clock + 1 + latency

    def vary_latency(self, low, high, seed, max_change=None):
        """Draw the latency of every later conversion from low to high, and
        within max_change of the one before."""
        self.latency_range = (low, high, max_change)
        self.latency_rng = random.Random(seed)
        self.latencies = [self.latency]

    def inject(self, clock, code, tag=0):
        """A valid strobe in the given clock with no start behind it."""
        self.pending.append((clock, code, tag, None))
        self.pending = deque(sorted(self.pending, key=lambda entry: entry[0]))

    def drive(self, clock):
        while self.pending and self.pending[0][0] < clock:
            self.pending.popleft()
        if self.pending and self.pending[0][0] == clock:
            _, code, tag, asked = self.pending.popleft()
            self.code_handle.value = code & ((1 << self.width) - 1)
            if self.tag_handle is not None:
                self.tag_handle.value = tag
            self.valid_handle.value = 1
            self.valid_high = True
            self.valids.append((clock + 1, code, tag, asked))
            self.valid_index.append(self.due_index.pop(clock, None) if asked is not None else None)
        elif self.valid_high:
            self.valid_handle.value = 0
            self.valid_high = False


class Env:
    """Clock, resets, APB and scripted ADCs around evr_top, with a record of
    what the testbench may observe, one pass per clock at the falling edge."""

    def __init__(self, dut, phases=8, latencies=None):
        self.dut = dut
        self.phases = phases
        self.map = regmap.RegMap(phases)
        latencies = latencies or {}
        self.clock = 0
        self.apb = ApbMaster(dut)
        self.err = ScriptedAdc("ERR", latencies.get("ERR", 4), 9, dut.adc_err_code_i, dut.adc_err_valid_i)
        self.vout = ScriptedAdc("VOUT", latencies.get("VOUT", 3), 12, dut.adc_vout_code_i, dut.adc_vout_valid_i)
        self.vin = ScriptedAdc("VIN", latencies.get("VIN", 2), 10, dut.adc_vin_code_i, dut.adc_vin_valid_i)
        self.iph = ScriptedAdc("IPH", latencies.get("IPH", 2), 10, dut.adc_iph_code_i, dut.adc_iph_valid_i,
                               dut.adc_iph_tag_i)
        self.temp = ScriptedAdc("TEMP", latencies.get("TEMP", 5), 10, dut.adc_temp_code_i, dut.adc_temp_valid_i)
        self.adcs = [self.err, self.vout, self.vin, self.iph, self.temp]

        # stimulus: scripted error codes first, then the default source
        self.err_script = deque()
        self.vout_script = deque()
        self.err_default = lambda env: 0
        self.vout_source = lambda env: env.dac_code - ((5 * env.frame_error) // 2)
        self.vin_code = 600
        self.temp_code = 260
        self.iph_codes = [40] * phases
        self.iph_source = None
        self.plant = None
        self.frame_error = 0

        # observed outputs of the current clock
        self.dac_code = 0
        self.pwm = 0
        self.pwm_en = 0
        self.fault_n = 1
        self.irq = 0
        self.pgood = 0
        self.run_state = 0

        # records
        self.updates = []
        self.commands = []
        self.phase_commands = []
        self.voted = []
        self.transient = []
        parameters = bench_parameters()
        self.has_rpr = bool(parameters.get("EVR_HAS_RPR", 1))
        self.has_tre = bool(parameters.get("EVR_HAS_TRE", 1))
        self.missing_nets = []
        self._readers = {}
        self.errors_fed = []
        self.loads = []
        self.run_trace = []
        self.pin_trace = []
        self.hooks = []
        self.observe_internal = True
        self.unknown = []
        self.pin_writes = []
        self.pin_history = {"rst_n": [(0, 0)], "presetn": [(0, 0)], "en_pin_i": [(0, 0)]}
        self.actions = {}
        self._tick = Event()
        self._task = None

        dut.rst_n.value = 0
        dut.presetn.value = 0
        dut.en_pin_i.value = 0

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self._task = cocotb.start_soon(self._run())
        await self.clocks(4)

    async def clocks(self, count):
        """Waits for count more passes of the clock loop. The caller resumes
        after the outputs of the last clock were sampled, so pins are changed
        through set() and take effect at the next falling edge."""
        target = self.clock + count
        while self.clock < target:
            await self._tick.wait()

    async def until(self, predicate, limit, what):
        for _ in range(limit):
            await self.clocks(1)
            if predicate():
                return
        raise AssertionError(f"no {what} within {limit} clocks")

    async def until_clock(self, clock):
        if clock > self.clock:
            await self.clocks(clock - self.clock)

    def set(self, name, value):
        """Drives a top-level input from the next clock on."""
        self.pin_writes.append((name, value))

    def at(self, clock, action):
        """Runs action(env) in the drive phase of the given clock."""
        if clock <= self.clock:
            raise RuntimeError(f"clock {clock} has passed ({self.clock})")
        self.actions.setdefault(clock, []).append(action)

    def set_at(self, clock, name, value):
        """Drives a top-level input from the given clock on."""
        def action(env):
            getattr(env.dut, name).value = value
            env.pin_history.setdefault(name, []).append((env.clock, value))
        self.at(clock, action)

    async def release_resets(self):
        self.set("rst_n", 1)
        self.set("presetn", 1)
        await self.clocks(4)

    def flush_adcs(self):
        for adc in self.adcs:
            adc.pending.clear()

    async def core_reset(self, clocks=3):
        """Asserts rst_n from the next clock on for the given number of clocks
        and releases it. Returns the clock in which rst_n went high again."""
        self.set("rst_n", 0)
        await self.clocks(1)
        asserted = self.clock
        self.flush_adcs()
        await self.clocks(clocks - 1)
        self.set("rst_n", 1)
        await self.clocks(1)
        self.flush_adcs()
        return asserted, self.clock

    async def _run(self):
        dut = self.dut
        falling = FallingEdge(dut.clk)
        read_only = ReadOnly()
        while True:
            await falling
            self.clock += 1
            clock = self.clock
            for name, value in self.pin_writes:
                getattr(dut, name).value = value
                self.pin_history.setdefault(name, []).append((clock, value))
            self.pin_writes = []
            for action in self.actions.pop(clock, ()):
                action(self)
            for adc in self.adcs:
                adc.drive(clock)
            self.apb.drive(clock)
            await read_only
            self.apb.sample(clock)
            self._sample(clock)
            for hook in self.hooks:
                hook(self, clock)
            tick = self._tick
            self._tick = Event()
            tick.set()

    def attach_plant(self, plant):
        """Converters answer from the buck plant, which the power stages and
        delay cells drive every clock, as on the board."""
        self.plant = plant
        self.fine_word = 0
        self.vout_trace = []
        self.err_default = lambda env: quantize((env.dac_code * DAC_LSB - env.plant.vout) / ERROR_LSB, -256, 255)
        self.vout_source = lambda env: quantize(env.plant.vout / VOUT_LSB, 0, 4095)
        self.vin_code = lambda env: quantize(env.plant.vin / VIN_LSB, 0, 1023)
        self.temp_code = lambda env: quantize((env.plant.temperature - TEMPERATURE_ZERO) / TEMPERATURE_LSB, 0, 1023)
        self.iph_source = lambda env, phase: quantize(env.plant.current[phase] / CURRENT_LSB, -512, 511)

    def _step_plant(self):
        pwm = self._read("pwm_o") or 0
        enable = self._read("pwm_en_o") or 0
        if pwm:
            self.fine_word = self._read("fine_o") or 0
        self.vout_trace.append(self.plant.step(pwm, enable, self.fine_word))

    def _sample(self, clock):
        dac = self._read("dac_code_o")
        self.dac_code = dac if dac is not None else 0
        if self.plant is not None:
            self._step_plant()

        if self._read("adc_err_start_o") == 1:
            if self.err_script:
                code = self.err_script.popleft()
            else:
                code = self.err_default(self)
            self.frame_error = code
            due = self.err.start(clock, code)
            self.errors_fed.append((clock + 1, code, due))
        if self._read("adc_vout_start_o") == 1:
            code = self.vout_script.popleft() if self.vout_script else self.vout_source(self)
            code = max(0, min(4095, int(code)))
            self.vout.start(clock, code)
        if self._read("adc_vin_start_o") == 1:
            code = self.vin_code(self) if callable(self.vin_code) else self.vin_code
            self.vin.start(clock, code)
        if self._read("adc_temp_start_o") == 1:
            code = self.temp_code(self) if callable(self.temp_code) else self.temp_code
            self.temp.start(clock, code)
        if self._read("adc_iph_start_o") == 1:
            phase = self._read("adc_iph_sel_o")
            if phase is None or phase >= self.phases:
                code = 0
            elif self.iph_source is not None:
                code = self.iph_source(self, phase)
            else:
                code = self.iph_codes[phase]
            self.iph.start(clock, code, phase if phase is not None else 0)

        pwm = self._read("pwm_o")
        pwm_en = self._read("pwm_en_o")
        fault_n = self._read("fault_n_o")
        irq = self._read("irq_o")
        pgood = self._read("pgood_o")
        pins = (pwm, pwm_en, fault_n, irq, pgood)
        if (None in pins or dac is None) and len(self.unknown) < 100:
            names = [name for name, value in zip(("pwm_o", "pwm_en_o", "fault_n_o", "irq_o", "pgood_o", "dac_code_o"),
                                                 pins + (dac,)) if value is None]
            self.unknown.append((clock, names))
        if pins != (self.pwm, self.pwm_en, self.fault_n, self.irq, self.pgood) or not self.pin_trace:
            self.pin_trace.append((clock,) + pins)
        self.pwm, self.pwm_en, self.fault_n, self.irq, self.pgood = pins

        if self.observe_internal:
            if self._read("adc_upd") == 1:
                self.updates.append(clock + 1)
            if self._read("pid_vld_s6") == 1:
                integ = self._read("pid_integ")
                if integ is not None and integ >> 35:
                    integ -= 1 << 36
                self.commands.append((clock, self._read("pid_duty_s6"), integ))
            if self._read("cmd_vld") == 1:
                word = self._read("cmd_duty")
                duties = None if word is None else [word >> (16 * k) & 0xFFFF for k in range(self.phases)]
                self.phase_commands.append((clock, duties))
            if self._read("dpwm_load") == 1:
                self.loads.append(clock)
            if self.has_rpr:
                self._sample_voted(clock)
            if self.has_tre:
                self._sample_transient(clock)
            run = self._read("prot_run")
            if run != self.run_state or not self.run_trace:
                self.run_trace.append((clock, run))
                self.run_state = run

    def _read(self, name):
        reader = self._readers.get(name)
        if reader is None:
            reader = fast_reader(getattr(self.dut, name))
            self._readers[name] = reader
        return reader()

    def read_net(self, name, signed_width=None):
        """An internal net of evr_top that the specification lets the
        testbench read, through a cached fast reader."""
        value = self._read(name)
        if value is not None and signed_width and value >> (signed_width - 1):
            value -= 1 << signed_width
        return value

    def _internal(self, name):
        handle = getattr(self.dut, name, None)
        if handle is None and name not in self.missing_nets:
            self.missing_nets.append(name)
        return handle

    def _sample_voted(self, clock):
        valid = self._internal("rpr_vld_s7")
        duty = self._internal("rpr_duty_s7")
        if valid is not None and duty is not None and read_int(valid) == 1:
            self.voted.append((clock, read_int(duty)))

    def _sample_transient(self, clock):
        """tre_active per clock, kept as its changes."""
        active = self._internal("tre_active")
        if active is None:
            return
        level = read_int(active)
        if not self.transient or self.transient[-1][1] != level:
            self.transient.append((clock, level))

    def transient_at(self, clock):
        level = 0
        for when, value in self.transient:
            if when > clock:
                break
            level = value
        return level

    def run_at(self, clock):
        """prot_run as held in the given clock."""
        state = None
        for when, value in self.run_trace:
            if when > clock:
                break
            state = value
        return state

    def input_at(self, name, clock):
        """Value of a top-level input driven by the testbench during a clock."""
        value = None
        for when, item in self.pin_history[name]:
            if when > clock:
                break
            value = item
        return value

    def core_in_reset(self, clock):
        """True while rst_n is low or its synchronizer has not released the
        core: released at the second rising edge after rst_n goes high."""
        return any(self.input_at("rst_n", clock - back) == 0 for back in range(3))

    def bus_in_reset(self, clock):
        """The bus side follows presetn two clocks later, both edges."""
        return self.input_at("presetn", clock - 2) == 0

    def pins_at(self, clock):
        state = None
        for entry in self.pin_trace:
            if entry[0] > clock:
                break
            state = entry
        return state

    # register access

    async def read(self, address):
        transfer = await self.apb.read(address)
        return transfer

    async def write(self, address, data):
        return await self.apb.write(address, data)

    async def write_ok(self, address, data):
        transfer = await self.apb.write(address, data)
        assert transfer.pslverr == 0, f"{transfer} answered with pslverr"
        return transfer

    async def read_ok(self, address):
        transfer = await self.apb.read(address)
        assert transfer.pslverr == 0, f"{transfer} answered with pslverr"
        return transfer.prdata


class LoopCheck:
    """Replays the recorded stimulus into the model in edge order and compares
    every main command (pid_duty_s6 on pid_vld_s6), the integrator beside it,
    and every trimmed phase command (cmd_duty on cmd_vld) with it.

    The run state is taken from prot_run as held before edge 0, where the
    compensator samples it, so this check covers the loop, the phase manager,
    the transient engine and the configuration path, not the sequencer. The
    balance filters of an update take the current samples registered up to
    its edge 0, which its edge 1 sees."""

    LATENCY = evr_model.COMMAND_EDGE
    VOTE_LATENCY = evr_model.COMMAND_EDGE + 1

    def __init__(self, env, model, since_edge=0):
        self.env = env
        self.model = model
        self.since_edge = since_edge
        # the vote adds one edge in front of the balance stage
        self.TRIM_LATENCY = evr_model.TRIM_EDGE + (1 if env.has_rpr else 0)
        self.results = []
        self.trim_results = []
        self.mismatches = []
        self.writers = {}
        self.recompute_edges = []
        self.handback_edges = []
        self.marked_edges = []
        self.landing_edges = []
        self.saturated = []
        self.phase_rules = []
        self.votes = []
        self.apb_mismatches = []

    def _events(self, until_edge):
        env = self.env
        events = []
        # at one edge: a transfer sees the state before the edge, edge 0 takes
        # the samples held before it, and codes captured at the edge count
        # from the next one
        for transfer in env.apb.log:
            if self.since_edge <= transfer.edge <= until_edge:
                events.append((transfer.edge, 0, "apb", transfer))
        for start, code, due in env.errors_fed:
            if due is not None and start >= self.since_edge and due <= until_edge:
                events.append((due, 1, "edge0", code))
        for adc in env.adcs:
            for edge, code, tag, asked in adc.valids:
                if self.since_edge <= edge <= until_edge and asked is not None:
                    events.append((edge, 2, adc.name, (code, tag, asked)))
        events.sort(key=lambda item: (item[0], item[1]))
        return events

    # registers whose value the loop check predicts from the stimulus alone
    CHECKED_READS = ("ID", "BUILD", "CTRL", "COMMIT", "IRQ_FAULT_EN", "IRQ_WARN_EN", "ERR", "VOUT", "VIN",
                     "TEMP", "DUTY", "REF", "DAC", "IOUT")

    def _checked(self, address):
        regs = self.model.regs
        if address & 3 or address not in regs.registers:
            return True
        register = regs.registers[address]
        return regs.is_shadow(address) or register.name in self.CHECKED_READS or register.name.startswith("IPH")

    def run(self, until_edge=None):
        env = self.env
        model = self.model
        if until_edge is None:
            until_edge = env.clock - self.TRIM_LATENCY - 2
        commands = {clock: (duty, integ) for clock, duty, integ in env.commands}
        phase_commands = dict(env.phase_commands)
        voted = dict(env.voted)
        strobes = sorted(clock for clock, _, _ in env.commands)
        trim_strobes = sorted(phase_commands)
        balance_edge = None
        current_edge = None
        for edge, _, kind, payload in self._events(until_edge):
            if current_edge is not None and edge != current_edge:
                model.end_edge()
            if balance_edge is not None and edge > balance_edge:
                model.balance_update()
                balance_edge = None
            current_edge = edge
            if kind == "apb":
                self._transfer(payload, edge)
                self._sample_commit(payload, edge)
            elif kind == "VIN":
                model.vin_sample(payload[0], edge)
            elif kind == "IPH":
                code, tag, asked = payload
                if tag == asked:
                    value = code - 1024 if code >= 512 else code
                    model.sample(f"IPH{tag}", value, edge)
                    model.on_phase_current(tag, value, edge, env.run_at(edge - 1))
            elif kind in ("VOUT", "TEMP"):
                model.sample(kind, payload[0], edge)
            elif kind == "edge0":
                e = payload
                run = env.run_at(edge - 1)
                observed = commands.get(edge + self.LATENCY)
                duty = model.update(e, run, run, edge=edge)
                if env.has_tre and not env.missing_nets and bool(env.transient_at(edge - 1)) != model.hold:
                    self.mismatches.append((edge, e, duty, None,
                                            f"tre_active {env.transient_at(edge - 1)} in the adc_upd clock, "
                                            f"expected {int(model.hold)}"))
                self.writers[model.writer] = self.writers.get(model.writer, 0) + 1
                if model.vote is not None:
                    self.votes.append((edge, model.vote.case))
                if model.writer == "recompute":
                    self.recompute_edges.append(edge)
                elif model.writer == "hand-back":
                    self.handback_edges.append(edge)
                if model.marked:
                    self.marked_edges.append(edge)
                if model.landed:
                    self.landing_edges.append(edge)
                if model.pid.u != model.pid.uc:
                    self.saturated.append((edge, 1 if model.pid.u > model.pid.uc else -1))
                if model.phase_rule is not None:
                    self.phase_rules.append((edge, model.phase_rule, model.phmgr.mask, model.phmgr.bank))
                self.results.append(((edge, e, duty, model.pid.integ), observed))
                if observed is not None:
                    self._sample_clamps(e, observed)
                if observed is None:
                    self.mismatches.append((edge, e, duty, None, self._strobe_note(strobes, edge, self.LATENCY)))
                elif observed[0] != duty or observed[1] != model.pid.integ:
                    self.mismatches.append((edge, e, duty, observed,
                                            f"integ expected {model.pid.integ}, writer {model.writer}"
                                            f"{', hold' if model.hold else ''}"
                                            f"{', marked' if model.marked else ''}"))
                if env.has_rpr:
                    vote = voted.get(edge + self.VOTE_LATENCY)
                    if vote != model.voted:
                        self.mismatches.append((edge, e, model.voted, vote, "rpr_duty_s7 on rpr_vld_s7"))
                trimmed = phase_commands.get(edge + self.TRIM_LATENCY)
                self.trim_results.append((edge, duty, model.phase_duty, trimmed))
                if trimmed is None:
                    self.mismatches.append((edge, e, model.phase_duty, None,
                                            self._strobe_note(trim_strobes, edge, self.TRIM_LATENCY, "cmd_vld")))
                elif trimmed != model.phase_duty:
                    self.mismatches.append((edge, e, model.phase_duty, trimmed, "cmd_duty per phase"))
                balance_edge = edge
        if current_edge is not None:
            model.end_edge()
        if balance_edge is not None:
            model.balance_update()
        for name in reversed(env.missing_nets):
            self.mismatches.insert(0, (None, None, None, None, f"net {name} not found in evr_top"))
        for clock, names in env.unknown[:1]:
            self.mismatches.append((clock, None, None, None, f"{', '.join(names)} unknown from clock {clock}"))
        return self.mismatches

    def _sample_clamps(self, e, observed):
        """Cover points of an update's observed command and integrator
        against the limits that the model applied to it."""
        cfg = self.model.regs.applied
        bank = cfg.bank()
        duty, integ = observed
        at_clamp = None
        if bank.imin < bank.imax and integ is not None:
            if integ == bank.imax << 16:
                at_clamp = "imax"
            elif integ == bank.imin << 16:
                at_clamp = "imin"
        if at_clamp is not None:
            cover_points.sample("invariant.integrator_clamp", at_clamp)
            if e in (255, -256):
                cover_points.sample("corner.rail_clamped", "upper" if e == 255 else "lower")
        if cfg.dmin < cfg.dmax and duty in (cfg.dmin, cfg.dmax):
            cover_points.sample("invariant.command_clamp", "dmax" if duty == cfg.dmax else "dmin")

    def _sample_commit(self, transfer, edge):
        env = self.env
        if (env.has_tre and transfer.write and transfer.address == env.map.addr("COMMIT")
                and transfer.data & 1 and env.transient_at(edge - 1) == 1):
            cover_points.sample("corner.commit_override", "pending")

    @property
    def trimmed_updates(self):
        """Updates on which some phase command differs from the main one."""
        return sum(1 for _, duty, duties, _ in self.trim_results if any(value != duty for value in duties))

    @staticmethod
    def _strobe_note(strobes, edge, latency, name="pid_vld_s6"):
        """Where the strobe of this update was seen instead, for the report."""
        near = [clock - edge for clock in strobes if edge <= clock < edge + evr_model.FRAME]
        seen = f"seen {near[0]} edges after it" if near else "none within the frame"
        return f"no {name} strobe {latency} edges after edge 0, {seen}"

    def _transfer(self, transfer, edge):
        model = self.model
        address = transfer.address
        access = edge - 1
        if self.env.core_in_reset(access):
            if transfer.pslverr != 1 or transfer.prdata != 0:
                self.apb_mismatches.append((transfer, 0, True))
            return
        if self.env.bus_in_reset(access):
            if transfer.pslverr != 0 or transfer.prdata != 0:
                self.apb_mismatches.append((transfer, 0, False))
            return
        checked = self._checked(address)
        expected, error = model.apb(transfer.write, address, transfer.data, edge)
        if bool(transfer.pslverr) != error:
            self.apb_mismatches.append((transfer, expected, error))
            return
        if transfer.write or error or not checked or expected is None:
            return
        register = model.regs.registers[address]
        if model.live_ambiguous(register.name, edge):
            return
        if transfer.prdata != expected:
            self.apb_mismatches.append((transfer, expected, error))

    def report(self, limit=8):
        lines = []
        for edge, e, duty, observed, note in self.mismatches[:limit]:
            if e is None:
                lines.append(note)
            else:
                lines.append(f"update at edge {edge}: e={e} expected duty {duty}, seen {observed} ({note})")
        for transfer, expected, error in self.apb_mismatches[:limit]:
            lines.append(f"{transfer}: expected prdata {expected} pslverr {int(error)}")
        return "\n".join(lines)


MAX_SLEW = (1 << 18) - 1


async def commit(env, writes, limit=200):
    """Writes the shadow set, requests a commit and waits until it has landed."""
    for address, value in writes:
        await env.write_ok(address, value)
    await env.write_ok(env.map.addr("COMMIT"), 1)
    for _ in range(limit):
        if await env.read_ok(env.map.addr("COMMIT")) == 0:
            return
    raise AssertionError(f"commit still pending after {limit} reads")


async def bring_up(env, writes=(), limit=40000):
    """Commits a fast soft start with the given writes, enables the rail and
    waits for REGULATE."""
    m = env.map
    await commit(env, [(m.addr("SS_SLEW"), MAX_SLEW)] + list(writes))
    await env.write_ok(m.addr("CTRL"), 1)
    env.set("en_pin_i", 1)
    await env.until(lambda: env.run_state == evr_model.RUN_REGULATE, limit, "REGULATE")
