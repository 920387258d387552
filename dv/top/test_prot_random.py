import random

import cocotb

import evr_model
import tlm_model
from evr_env import MAX_SLEW, Env, commit

FRAME = 16
SEEDS = (5, 17, 29)
EPISODES = 16
RUNNING = evr_model.RUNNING
FAULT_ALL = (1 << len(evr_model.FAULT_BITS)) - 1
FAULT_NAMES = {lsb: name for name, lsb in evr_model.FAULT_BITS.items()}
HICCUP_CAPABLE = tuple(evr_model.HICCUP_MODE_BITS)
KINDS = ("OVP", "UVP", "OCP", "PHASE_OCP", "OT", "UVLO", "ADC")
ADC_DROPS = ("vout", "vin", "temp", "err")

# a low VID keeps soft start short, with the voltage levels placed around it
VID = 400
OV_LIMIT = 520
UV_LIMIT = 300
BASE_CURRENT = 40
# a timeout cause is raised in the clock after its edge, and FAULT.ADC may
# latch at that edge or at the next one
ADC_LATCH_WINDOW = 1
# power good and the kill follow their cause within two clocks, and are
# checked once the model has held still that long
PIN_SETTLE = 2


class Recorder:
    """Pins and event nets of every clock, kept by clock."""

    def __init__(self, env):
        self.env = env
        self.run = {}
        self.pwm = {}
        self.pwm_en = {}
        self.fault_n = {}
        self.pgood = {}
        self.dac = {}
        self.fault_evt = {}
        self.phase_evt = {}
        self.warn = {}
        self.count = {}
        env.hooks.append(self)

    def __call__(self, env, clock):
        self.run[clock] = env.run_state
        self.pwm[clock] = env.pwm
        self.pwm_en[clock] = env.pwm_en
        self.fault_n[clock] = env.fault_n
        self.pgood[clock] = env.pgood
        self.dac[clock] = env.dac_code
        fault = env.read_net("prot_fault_evt")
        phase = env.read_net("prot_phase_fault_evt")
        if fault:
            self.fault_evt[clock] = fault
        if phase:
            self.phase_evt[clock] = phase
        warn = env.read_net("prot_warn")
        if warn:
            self.warn[clock] = warn
        self.count[clock] = env.read_net("prot_hiccup_count")


class Stimulus:
    """Converter codes around the configured levels, one fault kind at a time,
    drawn per conversion so that runs of samples over a level are broken at
    random."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.kind = None
        self.density = 1.0
        self.phase = 0
        self.paused = False
        env.vout_source = self.vout
        env.temp_code = self.temp
        env.vin_code = self.vin
        env.iph_source = self.current
        env.err_default = lambda env: 0

    def over(self):
        return not self.paused and self.rng.random() < self.density

    def vout(self, env):
        if self.kind == "OVP" and self.over():
            return OV_LIMIT + self.rng.randint(1, 60)
        if self.kind == "UVP" and env.run_state == evr_model.RUN_REGULATE and self.over():
            return UV_LIMIT - self.rng.randint(1, 60)
        return env.dac_code + self.rng.randint(-20, 20)

    def temp(self, env):
        limit = self.env.map.get("OT", "LIMIT", self.env.map.reset("OT"))
        if self.kind == "OT" and self.over():
            return limit + self.rng.randint(1, 30)
        return 260

    def vin(self, env):
        off = self.env.map.get("UVLO", "OFF", self.env.map.reset("UVLO"))
        if self.kind == "UVLO" and self.over():
            return off - self.rng.randint(1, 40)
        return 600

    def current(self, env, phase):
        m = self.env.map
        if self.kind == "OCP" and self.over():
            # eight phases over the total level, each under its own level
            return m.get("OCP", "LIMIT", m.reset("OCP")) // 8 + 20
        if self.kind == "PHASE_OCP" and phase == self.phase and self.over():
            return m.get("OCP_PHASE", "LIMIT", m.reset("OCP_PHASE")) + self.rng.randint(1, 30)
        return BASE_CURRENT

    def quiet(self):
        self.kind = None
        self.paused = False


def random_config(env, rng):
    """Fault modes, hiccup wait and retries, and the detection counts."""
    m = env.map
    mode = 0
    for name in HICCUP_CAPABLE:
        if rng.random() < 0.5:
            mode |= 1 << evr_model.HICCUP_MODE_BITS[name]
    retries = m.put("HICCUP", "RETRIES", rng.choice((0, 1, 2, 3, 3)), m.reset("HICCUP"))
    hiccup = m.put("HICCUP", "WAIT", rng.randint(0, 6), retries)
    words = [
        ("FAULT_MODE", mode),
        ("HICCUP", hiccup),
        ("OV", m.put("OV", "COUNT", rng.randint(0, 4), m.put("OV", "LIMIT", OV_LIMIT, m.reset("OV")))),
        ("UV", m.put("UV", "COUNT", rng.randint(0, 4), m.put("UV", "LIMIT", UV_LIMIT, m.reset("UV")))),
        ("OCP", m.put("OCP", "COUNT", rng.randint(0, 3), m.reset("OCP"))),
        ("OCP_PHASE", m.put("OCP_PHASE", "COUNT", rng.randint(0, 4), m.reset("OCP_PHASE"))),
        ("OT", m.put("OT", "COUNT", rng.randint(0, 4), m.reset("OT"))),
        ("UVLO", m.put("UVLO", "COUNT", rng.randint(0, 4), m.reset("UVLO"))),
        ("PGOOD", m.put("PGOOD", "DELAY", rng.randint(0, 6), m.reset("PGOOD"))),
        ("ADC_CFG", m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))),
        ("VID", VID),
        ("SS_SLEW", MAX_SLEW),
        ("SD_SLEW", MAX_SLEW),
    ]
    return [(m.addr(name), value) for name, value in words]


def applied(writes):
    """The applied set that the given committed writes give, from the model's
    register file."""
    regs = evr_model.RegisterFile()
    for address, value in writes:
        regs.shadow_write(address, value)
    regs.pending = True
    # the commit lands at one edge 0 and is applied at the next
    regs.edge0(0)
    regs.edge0(0)
    return regs.applied


class Segment:
    """The clocks from one release of the core reset to the next reset."""

    def __init__(self, start):
        self.start = start
        self.end = None
        self.configs = [(start, applied(()))]
        self.log_reads = []

    def config_at(self, clock):
        cfg = self.configs[0][1]
        for since, value in self.configs:
            if since <= clock:
                cfg = value
        return cfg


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.env = Env(dut)
        # each build draws its own traffic from the seed
        self.rng = random.Random(seed if self.env.has_rpr else seed + 1000)
        self.recorder = Recorder(self.env)
        self.stimulus = Stimulus(self.env, self.rng)
        self.segments = []
        self.config = []
        self.kinds_seen = set()
        self.modes_seen = set()

    @property
    def segment(self):
        return self.segments[-1]

    async def start(self):
        env = self.env
        await env.start()
        await env.release_resets()
        self.segments.append(Segment(self.first_free_clock(1)))
        await self.configure()
        await self.enable(True, True)
        await self.wait_regulate()

    def first_free_clock(self, since):
        clock = since
        while self.env.core_in_reset(clock):
            clock += 1
        return clock

    async def configure(self):
        writes = random_config(self.env, self.rng)
        await commit(self.env, writes)
        # the applied set loads at the edge 0 after the landing, and nothing
        # is over a level until then
        await self.env.clocks(2 * FRAME)
        self.segment.configs.append((self.env.clock, applied(writes)))
        self.config = writes

    async def enable(self, ctrl, pin):
        await self.env.write_ok(self.env.map.addr("CTRL"), int(ctrl))
        self.env.set("en_pin_i", int(pin))
        await self.env.clocks(1)

    async def wait_regulate(self, limit=FRAME * 160):
        for _ in range(limit):
            await self.env.clocks(1)
            if self.env.run_state == evr_model.RUN_REGULATE:
                return True
        return False

    async def random_action(self):
        env = self.env
        m = env.map
        roll = self.rng.random()
        if roll < 0.3:
            name = self.rng.choice(("FAULT", "PHASE_FAULT", "STATUS", "HICCUP_COUNT"))
            await env.read(m.addr(name))
        elif roll < 0.45:
            await env.write(m.addr("FAULT"), self.rng.choice((FAULT_ALL, self.rng.getrandbits(11))))
        elif roll < 0.5:
            await env.write(m.addr("PHASE_FAULT"), 0xFF)
        elif roll < 0.6:
            await env.write(m.addr("CTRL"), int(self.rng.random() < 0.6))
        elif roll < 0.7:
            env.set("en_pin_i", int(self.rng.random() < 0.6))
            await env.clocks(1)
        elif roll < 0.8:
            # a pause lets a hiccup wait end and the rail restart into the fault again
            self.stimulus.paused = not self.stimulus.paused
            await env.clocks(self.rng.randint(1, 8 * FRAME))
        else:
            await env.clocks(self.rng.randint(1, 3 * FRAME))

    async def episode(self, reset_here):
        env = self.env
        rng = self.rng
        kind = rng.choice(KINDS)
        self.kinds_seen.add(kind)
        self.stimulus.kind = kind
        self.stimulus.density = rng.choice((1.0, 1.0, 0.8, 0.5))
        self.stimulus.phase = rng.randrange(env.phases)
        if kind == "ADC":
            adc = getattr(env, rng.choice(ADC_DROPS))
            adc.drop_next = 1
        mode = self.segment.config_at(env.clock).word("FAULT_MODE")
        if kind in HICCUP_CAPABLE:
            self.modes_seen.add((kind, bool(mode >> evr_model.HICCUP_MODE_BITS[kind] & 1)))
        end = env.clock + FRAME * rng.randint(4, 60)
        reset_clock = rng.randint(env.clock + FRAME, end) if reset_here else None
        while env.clock < end:
            if reset_clock is not None and env.clock >= reset_clock:
                await self.reset()
                reset_clock = None
                break
            await self.random_action()
        self.stimulus.quiet()
        await env.clocks(FRAME * rng.randint(1, 12))
        await self.recover()

    async def reset(self):
        env = self.env
        self.segment.end = env.clock
        asserted, released = await env.core_reset(self.rng.randint(2, 5))
        self.dut._log.info(f"core reset from clock {asserted} to {released}")
        self.segments.append(Segment(self.first_free_clock(released)))
        await env.clocks(4)
        await self.configure()
        await self.enable(True, True)
        await self.wait_regulate()

    async def recover(self):
        """Enable low, every bit cleared, the log read while nothing latches,
        sometimes a new configuration, and the rail enabled again."""
        env = self.env
        m = env.map
        rng = self.rng
        ctrl = rng.random() < 0.5
        await self.enable(not ctrl, ctrl)
        for _ in range(FRAME * 160):
            if env.run_state not in RUNNING:
                break
            await env.clocks(1)
        await env.clocks(rng.randint(0, FRAME))
        if rng.random() < 0.85:
            await env.write_ok(m.addr("FAULT"), FAULT_ALL)
            await env.write_ok(m.addr("PHASE_FAULT"), 0xFF)
        await env.clocks(4)
        await self.read_log()
        if rng.random() < 0.4 and await env.read_ok(m.addr("FAULT")) == 0:
            await self.configure()
        await self.enable(True, True)
        await self.wait_regulate(FRAME * rng.randint(10, 160))

    async def read_log(self):
        env = self.env
        m = env.map
        status = await env.read_ok(m.addr("LOG_STATUS"))
        first = env.apb.log[-1].edge - 1
        entries = []
        for index in range(tlm_model.LOG_ENTRIES):
            time = await env.read_ok(m.log_addr(index))
            cause = await env.read_ok(m.log_addr(index, cause=True))
            entries.append((time, cause))
        last = env.apb.log[-1].edge - 1
        self.segment.log_reads.append((first, last, status, entries))


def enable_timeline(env, segment, end):
    """Enable per clock: CTRL.EN from the writes of the segment and the pin
    after its two-flop synchronizer."""
    ctrl_address = env.map.addr("CTRL")
    ctrl_writes = {transfer.edge: transfer.data & 1 for transfer in env.apb.log
                   if transfer.write and transfer.address == ctrl_address and transfer.pslverr == 0
                   and transfer.edge is not None and segment.start <= transfer.edge <= end}
    ctrl = 0
    enabled = {}
    for clock in range(segment.start - 3, end + 1):
        ctrl = ctrl_writes.get(clock, ctrl)
        enabled[clock] = bool(ctrl and env.input_at("en_pin_i", clock - 2))
    return enabled


def clear_writes(env, segment, end):
    """FAULT and PHASE_FAULT writes by the edge at which they act, with the
    clock whose enable judges them."""
    fault = env.map.addr("FAULT")
    phase = env.map.addr("PHASE_FAULT")
    clears = {}
    for transfer in env.apb.log:
        if not transfer.write or transfer.pslverr != 0 or transfer.edge is None:
            continue
        if transfer.address not in (fault, phase) or not segment.start <= transfer.edge < end:
            continue
        bits = transfer.data & FAULT_ALL if transfer.address == fault else 0
        phase_bits = transfer.data & 0xFF if transfer.address == phase else 0
        clears.setdefault(transfer.edge + 1, []).append((bits, phase_bits, transfer.edge))
    return clears


def adc_timeouts(env, segment, end):
    """Edges at which the model raises a timeout cause of the error, Vout, Vin
    or temperature converter."""
    edges = set()
    for adc in (env.err, env.vout, env.vin, env.temp):
        checks = evr_model.AdcChecks()
        starts = {}
        for edge, phase in adc.starts:
            if segment.start <= edge <= end:
                starts.setdefault(edge, []).append(phase)
        valids = {}
        for edge, code, tag, asked in adc.valids:
            if segment.start <= edge <= end:
                valids.setdefault(edge, []).append((code, tag))
        for edge in range(segment.start, end + 1):
            cfg = segment.config_at(edge)
            for code, tag in valids.get(edge, ()):
                checks.valid(adc.name, edge, code, cfg, tag)
            if checks.expire(edge, cfg):
                edges.add(edge)
            for phase in starts.get(edge, ()):
                checks.start(adc.name, edge, phase)
    return edges


def by_edge(adc, segment, end, signed_width=None):
    samples = {}
    for edge, code, tag, asked in adc.valids:
        if asked is None or not segment.start <= edge <= end:
            continue
        if signed_width and code >> (signed_width - 1):
            code -= 1 << signed_width
        samples.setdefault(edge, []).append((tag, code))
    return samples


class Replay:
    """The segment run through the model edge by edge, with every difference
    from the recorded pins and nets."""

    def __init__(self, bench, segment):
        self.bench = bench
        self.env = bench.env
        self.segment = segment
        self.differences = []
        self.model_events = []
        self.history = {}
        self.status = {}
        self.inputs = {}
        self.clock = None
        self.first = None

    def differ(self, text):
        if not self.differences:
            self.first = self.clock
        if len(self.differences) < 40:
            self.differences.append(text)

    def context(self, before=48, after=4):
        """The clocks around the first difference, for the failure message."""
        rec = self.bench.recorder
        lines = []
        for clock in range(self.first - before, self.first + after):
            if clock not in self.history:
                continue
            inputs = self.inputs.get(clock, {})
            lines.append(f"  clock {clock}: run {rec.run.get(clock)} model {self.history[clock][0]}, "
                         f"FAULT model {self.history[clock][1]:#x}, evt {rec.fault_evt.get(clock, 0):#x}, "
                         f"count {rec.count.get(clock)}, pgood {rec.pgood.get(clock)}, {inputs}")
        return lines

    def run(self):
        env = self.env
        rec = self.bench.recorder
        segment = self.segment
        end = segment.end if segment.end is not None else env.clock
        enabled = enable_timeline(env, segment, end)
        clears = clear_writes(env, segment, end)
        timeouts = adc_timeouts(env, segment, end)
        vout = by_edge(env.vout, segment, end)
        vin = by_edge(env.vin, segment, end)
        temp = by_edge(env.temp, segment, end)
        iph = by_edge(env.iph, segment, end, signed_width=10)
        update_set = {edge for edge in env.updates if segment.start < edge <= end}
        model = evr_model.ProtectionEdges(segment.config_at(segment.start))
        latest = [0] * env.phases
        totals = {}
        adc_due = set()
        start_waits = 0
        config_index = 0

        for edge in range(segment.start + 1, end + 1):
            while config_index + 1 < len(segment.configs) and segment.configs[config_index + 1][0] <= edge:
                config_index += 1
                model.set_config(segment.configs[config_index][1])

            # itot loads at edge 0 from the samples held before it
            for tag, code in iph.get(edge - 1, ()):
                latest[tag] = code
            if edge in update_set:
                mask = 0xFF & ~model.phase_faults
                totals[edge] = max(-4096, min(4095, sum(latest[k] for k in range(env.phases) if mask >> k & 1)))

            judged = {}
            for _, code in vout.get(edge - 1, ()):
                judged["vout"] = (code, rec.dac.get(edge - 2, 0))
            for _, code in vin.get(edge - 1, ()):
                judged["vin"] = code
            for _, code in temp.get(edge - 1, ()):
                judged["temp"] = code
            if iph.get(edge - 1):
                judged["currents"] = iph[edge - 1]
            if edge - 3 in totals:
                judged["itot"] = totals.pop(edge - 3)
            adc_bit = 1 << evr_model.FAULT_BITS["ADC"]
            if edge in timeouts:
                if rec.fault_evt.get(edge, 0) & adc_bit or model.faults & adc_bit:
                    judged["adc"] = True
                else:
                    adc_due.add(edge + ADC_LATCH_WINDOW)
            if edge in adc_due:
                judged["adc"] = True
                adc_due.discard(edge)
            registered = {}
            for _, code in vout.get(edge, ()):
                registered["vout"] = code
            for _, code in temp.get(edge, ()):
                registered["temp"] = code
            edge_clears = [(bits, phase_bits, enabled.get(clock, False))
                           for bits, phase_bits, clock in clears.get(edge, ())]
            self.clock = edge
            noted = dict(judged, enable=enabled.get(edge - 1, False), strobe=edge in update_set)
            if edge_clears:
                noted["clears"] = edge_clears
            self.inputs[edge] = noted
            new_faults, new_phases = model.edge(judged, registered, edge_clears, enabled.get(edge - 1, False),
                                                edge in update_set)
            if new_faults or new_phases:
                self.model_events.append((edge, new_faults, new_phases))

            seen = rec.run.get(edge)
            if not model.follow(seen, enabled.get(edge - 1, False)):
                self.differ(f"clock {edge}: run {seen}, model {model.run}")
                # carry on from the state seen, so one difference is reported once
                model.hiccup.run = seen
                model.prot.run = seen
            start_waits = start_waits + 1 if model.may_start(enabled.get(edge - 1, False)) else 0
            if start_waits > 2:
                self.differ(f"clock {edge}: still {seen} with enable high, no UVLO and no shutdown bit")
                start_waits = -10**9

            self.check_clock(edge, model)
        return self.model_events

    def check_clock(self, clock, model):
        rec = self.bench.recorder
        active = 0xFF & ~model.phase_faults
        snapshot = (model.run, model.faults, model.prot.pgood, model.pwm_enable_mask(active))
        self.history[clock] = snapshot
        self.status[clock] = (model.count, int(model.prot.uvlo))
        settled = all(self.history.get(clock - back) == snapshot for back in range(1, PIN_SETTLE + 1))
        run, faults, pgood, lowside = snapshot

        evt = rec.fault_evt.get(clock, 0)
        phase_evt = rec.phase_evt.get(clock, 0)
        expected = [(f, p) for edge, f, p in self.model_events if edge == clock]
        expected_fault, expected_phase = expected[0] if expected else (0, 0)
        if (evt, phase_evt) != (expected_fault, expected_phase):
            names = [FAULT_NAMES[lsb] for lsb in FAULT_NAMES if (evt ^ expected_fault) >> lsb & 1]
            self.differ(f"clock {clock}: prot_fault_evt {evt:#x} prot_phase_fault_evt {phase_evt:#x}, "
                        f"model {expected_fault:#x} {expected_phase:#x} ({', '.join(names)})")
        if rec.warn.get(clock, 0) != model.warn_pulse:
            self.differ(f"clock {clock}: prot_warn {rec.warn.get(clock, 0):#x}, model {model.warn_pulse:#x}")
        if rec.count.get(clock) != model.count:
            self.differ(f"clock {clock}: prot_hiccup_count {rec.count.get(clock)}, model {model.count}")
        if rec.fault_n.get(clock) != int(model.fault_n):
            self.differ(f"clock {clock}: fault_n_o {rec.fault_n.get(clock)}, model {int(model.fault_n)} "
                        f"(FAULT {faults:#x})")
        if not settled:
            return
        if rec.pgood.get(clock) != int(pgood):
            self.differ(f"clock {clock}: pgood_o {rec.pgood.get(clock)}, model {int(pgood)}")
        if run not in RUNNING and rec.pwm.get(clock):
            self.differ(f"clock {clock}: pwm_o {rec.pwm.get(clock):#x} in run state {run}")
        if run in (evr_model.RUN_FAULT, evr_model.RUN_HICCUP) and rec.pwm_en.get(clock) != lowside:
            self.differ(f"clock {clock}: pwm_en_o {rec.pwm_en.get(clock):#x} in run state {run}, model {lowside:#x}")

    @staticmethod
    def stable(record, clock, index):
        """True when the model value has not moved within a few clocks of a read."""
        values = {record[c][index] for c in range(clock - 3, clock + 2) if c in record}
        return len(values) == 1

    def check_reads(self):
        env = self.env
        m = env.map
        segment = self.segment
        end = segment.end if segment.end is not None else env.clock
        names = {m.addr(name): name for name in ("FAULT", "STATUS", "HICCUP_COUNT")}
        checked = 0
        for transfer in env.apb.log:
            if transfer.write or transfer.pslverr != 0 or transfer.edge is None:
                continue
            clock = transfer.edge - 1
            if transfer.address not in names or not segment.start + 4 < clock < end - 2:
                continue
            name = names[transfer.address]
            if name == "FAULT" and self.stable(self.history, clock, 1):
                expected = self.history[clock][1]
                if transfer.prdata != expected:
                    self.differ(f"{transfer}: FAULT, model {expected:#x}")
                checked += 1
            elif name == "STATUS" and self.stable(self.history, clock, 0) and self.stable(self.status, clock, 1):
                seen = (m.get("STATUS", "RUN", transfer.prdata), m.get("STATUS", "UVLO", transfer.prdata))
                expected = (self.history[clock][0], self.status[clock][1])
                if seen != expected:
                    self.differ(f"{transfer}: STATUS.RUN and UVLO {seen}, model {expected}")
                checked += 1
            elif name == "HICCUP_COUNT" and self.stable(self.status, clock, 0):
                seen = m.get("HICCUP_COUNT", "HICCUP_COUNT", transfer.prdata)
                if seen != self.status[clock][0]:
                    self.differ(f"{transfer}: HICCUP_COUNT {seen}, model {self.status[clock][0]}")
                checked += 1
        return checked

    def check_log(self):
        env = self.env
        segment = self.segment
        telemetry = tlm_model.Telemetry(lambda clock: 0)
        end = segment.end if segment.end is not None else env.clock
        for edge in env.updates:
            if segment.start < edge <= end:
                telemetry.add_update(edge, 0, 0)
        for clock, fault, phase in self.model_events:
            telemetry.add_fault_latch(clock, fault, phase)
        telemetry.run()
        for first, last, status, entries in segment.log_reads:
            slot, written, expected = telemetry.log(first)
            later = telemetry.log(last)
            if later != (slot, written, expected):
                self.differ(f"log read from clock {first} to {last}: the model log moved during the read")
                continue
            if (status & 0xF, status >> 4 & 0x1F) != (slot, written):
                self.differ(f"LOG_STATUS {status:#x} at clock {first}, model slot {slot} written {written}")
            for index, (entry, wanted) in enumerate(zip(entries, expected)):
                if entry != wanted:
                    self.differ(f"log entry {index} at clock {first}: {entry}, model {wanted}")
        return len(segment.log_reads)


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_random_protection(dut, seed):
    """Random protection traffic on a fixed seed: OVP, UVP, total and phase
    OCP, over-temperature, UVLO and converter timeouts, each fault in latch
    or hiccup mode with random retries, waits and counts, clears with enable
    high and low, enable toggles on the pin and in CTRL, and one core reset
    in mid-sequence. The run state, the fault and warning events,
    HICCUP_COUNT, power good, fault_n_o, the kill and the OVP low sides of
    every clock, the FAULT, STATUS and HICCUP_COUNT reads and the fault log
    are checked against the model."""
    bench = Bench(dut, seed)
    await bench.start()
    reset_at = bench.rng.randrange(2, EPISODES - 2)
    for index in range(EPISODES):
        await bench.episode(index == reset_at)
    await bench.env.clocks(FRAME)
    bench.segment.end = bench.env.clock

    differences = []
    events = 0
    reads = 0
    logs = 0
    for segment in bench.segments:
        replay = Replay(bench, segment)
        events += len(replay.run())
        reads += replay.check_reads()
        logs += replay.check_log()
        differences += replay.differences
        if replay.differences:
            differences += ["around the first difference:"] + replay.context()
    observed = len(bench.recorder.fault_evt)
    retries = sum(1 for value in bench.recorder.fault_evt.values() if value >> evr_model.FAULT_BITS["RETRY"] & 1)
    restarts = sum(1 for clock, count in bench.recorder.count.items() if count and bench.recorder.count.get(clock - 1) == count - 1)
    dut._log.info(f"seed {seed}: {len(bench.segments)} segments to clock {bench.env.clock}, kinds "
                  f"{sorted(bench.kinds_seen)}, modes {sorted(bench.modes_seen)}, {events} model fault events, "
                  f"{observed} seen, {restarts} hiccup restarts, {retries} retry latches, "
                  f"{len(bench.recorder.warn)} warning pulses, {reads} reads and {logs} log reads checked")
    assert not bench.env.unknown, f"outputs unknown from clock {bench.env.unknown[0][0]}: {bench.env.unknown[0][1]}"
    assert len(bench.segments) == 2, "no core reset in the sequence"
    assert events >= EPISODES // 2, f"only {events} fault events in {EPISODES} episodes"
    assert not differences, "\n".join(differences)
