import random

import cocotb

import supervisor_model
import tlm_model
from evr_env import Env, bench_parameters, bring_up, commit, read_int
from pins import CURRENT_LSB, DAC_LSB, ERROR_LSB, VOUT_LSB, quantize
from plant import BuckPlant

PARAMS = bench_parameters()
HAS_RPR = bool(PARAMS.get("EVR_HAS_RPR", 1))
HAS_TRE = bool(PARAMS.get("EVR_HAS_TRE", 1))
FRAME = 16
UPDATE_SECONDS = FRAME * 3e-9
# one power code is 0.5 mV x 0.125 A
POWER_LSB_WATTS = VOUT_LSB * CURRENT_LSB
ENERGY_LSB_JOULES = (1 << tlm_model.PRE_BITS) * POWER_LSB_WATTS * UPDATE_SECONDS

MEASURED = ("VOUT_AVG", "IOUT_AVG", "POUT_AVG", "VOUT_PEAK", "IOUT_PEAK", "POUT_PEAK", "ENERGY_LO", "ENERGY_HI",
            "TIMESTAMP")
SIGNED = ("IOUT_AVG", "IOUT_PEAK")
ZERO_IN_MINIMAL = ("UPSET_RPR", "VIOLATIONS", "REJECTIONS", "ROLLBACKS", "LOCKS")


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


def samples_per_update(env):
    """(edge 0, Vout code, total current) of every update: the Vout code held
    in the clock after edge 0 and the sum of the latest accepted current
    samples captured before edge 0."""
    vout = sorted((edge, code) for edge, code, _, asked in env.vout.valids if asked is not None)
    currents = sorted((edge, code - 1024 if code >= 512 else code, tag)
                      for edge, code, tag, asked in env.iph.valids if asked is not None and tag == asked)
    latest_v = 0
    latest_i = [0] * env.phases
    v_index = i_index = 0
    result = []
    for edge0 in env.updates:
        while v_index < len(vout) and vout[v_index][0] <= edge0:
            latest_v = vout[v_index][1]
            v_index += 1
        while i_index < len(currents) and currents[i_index][0] < edge0:
            _, code, tag = currents[i_index]
            latest_i[tag] = code
            i_index += 1
        result.append((edge0, latest_v, sum(latest_i)))
    return result


def window_setting(env):
    """TLM_CTRL.WINDOW as held in a clock, from the writes made."""
    address = env.map.addr("TLM_CTRL")
    writes = [(transfer.edge, transfer.data & 0xF) for transfer in env.apb.log
              if transfer.write and transfer.address == address and transfer.pslverr == 0]
    reset = env.map.reset("TLM_CTRL") & 0xF

    def window_at(clock):
        value = reset
        for edge, window in writes:
            if edge <= clock:
                value = window
        return value
    return window_at


def clear_edges(env):
    address = env.map.addr("TLM_CTRL")
    clear = 1 << env.map.lsb("TLM_CTRL", "CLEAR")
    return [transfer.edge for transfer in env.apb.log
            if transfer.write and transfer.address == address and transfer.data & clear and transfer.pslverr == 0]


def build_model(env, since_edge=0):
    model = tlm_model.Telemetry(window_setting(env))
    for edge0, vout, itot in samples_per_update(env):
        model.add_update(edge0, vout, itot)
    for edge in clear_edges(env):
        model.add_clear(edge)
    lo = env.map.addr("ENERGY_LO")
    for transfer in env.apb.log:
        if not transfer.write and transfer.address == lo and transfer.pslverr == 0:
            model.add_energy_lo_read(transfer.edge - 1)
    model.run()
    return model


def compare_reads(env, model, names, since=0):
    """Every read of the named registers against the model in its access clock."""
    addresses = {env.map.addr(name): name for name in names}
    mismatches = []
    checked = 0
    for transfer in env.apb.log:
        name = addresses.get(transfer.address)
        if transfer.write or name is None or transfer.edge <= since:
            continue
        clock = transfer.edge - 1
        expected = model.value(name, clock)
        seen = signed32(transfer.prdata) if name in SIGNED else transfer.prdata
        if name in ("VOUT_AVG", "VOUT_PEAK"):
            seen &= 0xFFF
        checked += 1
        if transfer.pslverr or seen != expected:
            mismatches.append(f"{name} read in clock {clock}: {seen} (pslverr {transfer.pslverr}), model {expected}")
    return checked, mismatches


async def read_round(env, names, rounds):
    for _ in range(rounds):
        for name in names:
            await env.read(env.map.addr(name))


class RandomSamples:
    """New Vout and phase-current codes for every conversion, some negative
    totals among them, from a fixed seed."""

    def __init__(self, env, seed):
        self.random = random.Random(seed)
        self.negative = 0.15
        env.vout_source = self.vout
        env.hooks.append(self)

    def vout(self, env):
        return self.random.randrange(0, 4096)

    def __call__(self, env, clock):
        if env.updates and env.updates[-1] == clock + 1:
            low = -511 if self.random.random() < self.negative else -40
            env.iph_codes = [self.random.randrange(low, 512) for _ in range(env.phases)]


async def started(dut):
    env = Env(dut)
    await env.start()
    await env.release_resets()
    return env


@cocotb.test()
async def test_averages_peaks_and_clear(dut):
    """Averages for windows of 1, 4, 32 and 8 updates, the peaks and the
    energy, read continuously in the OFF state with random Vout and current
    codes, across a window change and two clears, each read compared with
    the model in its access clock."""
    env = await started(dut)
    m = env.map
    RandomSamples(env, cocotb.RANDOM_SEED)
    control = m.addr("TLM_CTRL")
    clear = 1 << m.lsb("TLM_CTRL", "CLEAR")
    await env.write_ok(control, 0 | clear)
    for window, rounds in ((0, 6), (2, 8), (5, 24), (3, 10)):
        await env.write_ok(control, window)
        await read_round(env, MEASURED, rounds)
        if window == 2:
            # a clear at an edge 0 is the case of test_clear_at_update_edge, so this one avoids it
            access = env.clock + 3
            if (access + 1 - env.updates[-1]) % FRAME == 0:
                access += 1
            go = env.apb.submit(True, control, window | clear, access_clock=access)
            await go.done.wait()
    model = build_model(env)
    checked, mismatches = compare_reads(env, model, MEASURED)
    dut._log.info(f"{checked} reads compared over {len(env.updates)} updates")
    assert not mismatches, "\n".join(mismatches[:12])
    assert checked > 400
    averages = {model.value("VOUT_AVG", env.clock), model.value("IOUT_AVG", env.clock)}
    assert averages != {0}, "the stimulus closed no window"
    assert model.value("ENERGY", env.clock) > 0, "the stimulus carried nothing into the energy register"
    assert model.value("IOUT_PEAK", env.clock) > 0


@cocotb.test()
async def test_read_in_clock_of_change(dut):
    """A read in the clock in which TIMESTAMP, a peak or an average changes
    returns the value before the change, and one a clock after it the new
    value, for windows of one update."""
    env = await started(dut)
    m = env.map
    RandomSamples(env, cocotb.RANDOM_SEED + 1)
    await env.write_ok(m.addr("TLM_CTRL"), 0)
    await env.clocks(FRAME * 4)
    schedule = []
    # each name: the edge of the update at which it loads, counted from edge 0
    loads = (("TIMESTAMP", 0), ("VOUT_PEAK", tlm_model.PEAK_EDGE), ("VOUT_AVG", tlm_model.AVERAGE_EDGE),
             ("POUT_AVG", tlm_model.POWER_AVERAGE_EDGE))
    for name, offset in loads:
        await env.until(lambda: env.updates[-1] == env.clock + 1, FRAME * 2, "an update strobe")
        edge0 = env.clock + 1 + FRAME
        # an access phase needs a setup clock before it, so the second read is two clocks later
        for clock in (edge0 + offset - 1, edge0 + offset + 1):
            schedule.append((name, clock, env.apb.submit(False, m.addr(name), 0, access_clock=clock)))
        await schedule[-1][2].done.wait()
    await env.clocks(FRAME * 2)
    model = build_model(env)
    errors = []
    for name, clock, transfer in schedule:
        expected = model.value(name, clock)
        if transfer.edge - 1 != clock or transfer.prdata != expected:
            errors.append(f"{name} read in clock {transfer.edge - 1} (asked {clock}): {transfer.prdata}, "
                          f"model {expected}")
    assert not errors, "\n".join(errors)
    for name, _ in loads:
        pair = [transfer.prdata for item, _, transfer in schedule if item == name]
        assert pair[0] != pair[1] or name != "TIMESTAMP", f"{name} read {pair}: the stimulus did not change it"


@cocotb.test()
async def test_energy_latch(dut):
    """ENERGY_HI reads 0 until the first read of ENERGY_LO, then holds the
    high half latched by the last such read; a clear zeroes both. Every read
    is compared with the model."""
    env = await started(dut)
    m = env.map
    RandomSamples(env, cocotb.RANDOM_SEED + 2)
    await env.clocks(FRAME * 40)
    first = await env.read_ok(m.addr("ENERGY_HI"))
    assert first == 0
    for _ in range(20):
        await env.read(m.addr("ENERGY_LO"))
        await env.read(m.addr("ENERGY_HI"))
        await env.clocks(FRAME * 3)
    await env.write_ok(m.addr("TLM_CTRL"), 1 << m.lsb("TLM_CTRL", "CLEAR") | 8)
    for _ in range(4):
        await env.read(m.addr("ENERGY_HI"))
        await env.read(m.addr("ENERGY_LO"))
    model = build_model(env)
    checked, mismatches = compare_reads(env, model, ("ENERGY_LO", "ENERGY_HI"))
    assert not mismatches, "\n".join(mismatches[:12])
    assert checked == 49
    lows = [transfer.prdata for transfer in env.apb.log if transfer.address == m.addr("ENERGY_LO")]
    assert len(set(lows)) > 5, f"ENERGY_LO reads {lows}: too few carries to test"


class PlantLink:
    """The buck plant behind the converters: stepped once per clock from the
    power-stage pins, with the integral of Vout times the inductor currents."""

    def __init__(self, env, plant):
        self.plant = plant
        self.fine = env.dut.fine_o
        self.fine_word = 0
        self.energy = 0.0
        self.integrating = False
        env.err_default = lambda env: quantize((env.dac_code * DAC_LSB - plant.vout) / ERROR_LSB, -256, 255)
        env.vout_source = lambda env: quantize(plant.vout / VOUT_LSB, 0, 4095)
        env.vin_code = lambda env: quantize(plant.vin / 20e-3, 0, 1023)
        env.hooks.append(self)
        self.env = env

    def __call__(self, env, clock):
        if env.pwm:
            self.fine_word = read_int(self.fine) or 0
        for phase in range(env.phases):
            env.iph_codes[phase] = quantize(self.plant.current[phase] / CURRENT_LSB, -512, 511)
        before = self.plant.vout * self.plant.total_current
        self.plant.step(env.pwm, env.pwm_en, self.fine_word)
        if self.integrating:
            self.energy += 0.5 * (before + self.plant.vout * self.plant.total_current) * self.plant.dt


@cocotb.test()
async def test_energy_on_plant(dut):
    """Energy at constant power on the plant (0.75 V, 120 A resistive load):
    the register follows the model of the sampled codes exactly, and over
    the run its change matches the plant's integral of Vout times the
    inductor currents within two register LSBs plus 1.5%. The two LSBs are
    the truncation of the register at both ends; the 1.5% covers the code
    rounding and the ripple seen by round-robin current samples, which fall
    on 26 points of each switching period."""
    env = Env(dut)
    plant = BuckPlant(phases=env.phases, load_conductance=120.0 / 0.75)
    link = PlantLink(env, plant)
    await env.start()
    await env.release_resets()
    m = env.map
    await bring_up(env)
    await env.clocks(FRAME * 400)
    start = await env.read(m.addr("ENERGY_LO"))
    link.integrating = True
    await env.clocks(FRAME * 1400)
    end = await env.read(m.addr("ENERGY_LO"))
    link.integrating = False
    model = build_model(env)
    delta = (end.prdata - start.prdata) & 0xFFFFFFFF
    model_delta = model.value("ENERGY_LO", end.edge - 1) - model.value("ENERGY_LO", start.edge - 1)
    # the integral runs from the clock after the first read to the clock of the last
    expected = link.energy / ENERGY_LSB_JOULES
    dut._log.info(f"energy: register {delta} LSB, model {model_delta} LSB, plant {expected:.2f} LSB "
                  f"({link.energy * 1e3:.4f} mJ), Vout {plant.vout:.4f} V, load {plant.total_current:.1f} A, "
                  f"LSB {ENERGY_LSB_JOULES * 1e6:.2f} uJ")
    assert model_delta > 50, "too few register steps for the comparison"
    assert abs(model_delta - expected) <= 2 + 0.015 * expected, \
        f"the model of the sampled codes gives {model_delta} LSB, the plant {expected:.2f} LSB"
    checked, mismatches = compare_reads(env, model, ("ENERGY_LO",))
    assert not mismatches, "\n".join(mismatches)
    assert abs(delta - expected) <= 2 + 0.015 * expected, f"register {delta} LSB, plant {expected:.2f} LSB"


def find_tmr_registers(scope, depth=0):
    """evr_tmr_reg instances under a scope, found by their three copies."""
    found = []
    for handle in scope:
        name = getattr(handle, "_name", "")
        if not name.startswith("u_") and not name.startswith("g_"):
            continue
        try:
            if hasattr(handle, "u_copy0") and hasattr(handle, "u_copy1") and hasattr(handle, "u_copy2"):
                found.append(handle)
            elif depth < 3:
                found += find_tmr_registers(handle, depth + 1)
        except (AttributeError, TypeError):
            continue
    return found


class FaultEvents:
    def __init__(self, env):
        self.events = []
        self.fault = env.dut.prot_fault_evt
        self.phase = env.dut.prot_phase_fault_evt
        env.hooks.append(self)

    def __call__(self, env, clock):
        fault = read_int(self.fault) or 0
        phase = read_int(self.phase) or 0
        if fault or phase:
            self.events.append((clock, fault, phase))


def log_model(env, events):
    model = tlm_model.Telemetry(window_setting(env))
    for edge0, vout, itot in samples_per_update(env):
        model.add_update(edge0, vout, itot)
    for clock, fault, phase in events:
        model.add_fault_latch(clock, fault, phase)
    model.run()
    return model


async def read_log(env):
    m = env.map
    status = await env.read_ok(m.addr("LOG_STATUS"))
    clock = env.apb.log[-1].edge - 1
    entries = []
    for index in range(tlm_model.LOG_ENTRIES):
        time = await env.read_ok(m.log_addr(index))
        cause = await env.read_ok(m.log_addr(index, cause=True))
        entries.append((time, cause))
    return clock, status, entries


@cocotb.test()
async def test_fault_log(dut):
    """The fault log in the OFF state: over-temperature trips cleared with
    enable low, some together with an ADC timeout in one clock, fill the 16
    slots in order and wrap, and a phase OCP with fixed phases logs its
    FAULT and PHASE_FAULT bits in one entry. Entries and LOG_STATUS match the
    model built from the fault events."""
    env = await started(dut)
    m = env.map
    events = FaultEvents(env)
    limit = m.get("OT", "LIMIT", m.reset("OT"))
    fault_reg = m.addr("FAULT")
    ot_bit = 1 << m.lsb("FAULT", "OT")
    adc_bit = 1 << m.lsb("FAULT", "ADC")
    cycles = 0
    paired = 0
    timeout = 5
    while cycles < 19:
        aimed = cycles % 3 == 2
        if aimed:
            # a Vin timeout aimed at the clock of the over-temperature latch
            await commit(env, [(m.addr("ADC_CFG"), m.put("ADC_CFG", "TIMEOUT", timeout, m.reset("ADC_CFG")))])
        env.temp_code = limit + 1
        await env.until(lambda: env.temp.valids and env.temp.valids[-1][1] == limit + 1, FRAME * 2,
                        "a temperature sample over the limit")
        if aimed:
            env.vin.drop_next = 1
        await env.until(lambda: env.fault_n == 0, FRAME * 6, "over-temperature")
        env.temp_code = 260
        await env.clocks(FRAME * 2)
        if aimed:
            together = [fault for _, fault, _ in events.events[-3:] if fault & ot_bit and fault & adc_bit]
            if together:
                paired += 1
            else:
                timeout = timeout + 1 if timeout < 12 else 5
        await env.write_ok(fault_reg, ot_bit | adc_bit)
        await env.clocks(4)
        assert await env.read_ok(fault_reg) == 0, "the clear with enable low was not taken"
        cycles += 1

    # phase OCP while regulating: FAULT.PHASE_OCP and PHASE_FAULT[3] in one clock
    adc_cfg = m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))
    env.vout_source = lambda env: env.dac_code
    await bring_up(env, [(m.addr("ADC_CFG"), adc_cfg)])
    env.iph_codes[3] = m.get("OCP_PHASE", "LIMIT", m.reset("OCP_PHASE")) + 30
    await env.until(lambda: env.fault_n == 0, FRAME * 8, "phase OCP")
    env.iph_codes[3] = 40
    await env.clocks(FRAME * 2)

    clock, status, entries = await read_log(env)
    model = log_model(env, events.events)
    slot, written, expected = model.log(clock)
    dut._log.info(f"{len(events.events)} fault events, {paired} with two bits from OT and ADC")
    assert paired > 0, "no over-temperature latch met an ADC timeout in one clock"
    assert written == tlm_model.LOG_ENTRIES and len(events.events) > tlm_model.LOG_ENTRIES, "the log did not wrap"
    assert (status & 0xF, status >> 4 & 0x1F) == (slot, written), \
        f"LOG_STATUS {status:#x}, model slot {slot} written {written}"
    wrong = [f"entry {index}: {entries[index]}, model {expected[index]}" for index in range(tlm_model.LOG_ENTRIES)
             if entries[index] != expected[index]]
    assert not wrong, "\n".join(wrong)
    phase_entry = [cause for _, cause in expected if cause >> 16]
    assert phase_entry and phase_entry[-1] == (1 << m.lsb("FAULT", "PHASE_OCP")) | (1 << 3) << 16


@cocotb.test()
async def test_upset_counters(dut):
    """A deposit into one copy of a triplicated register of evr_prot counts one
    in UPSET_PROT, one of evr_phmgr one in UPSET_PHMGR and, in the default
    build, one of the shadow voter one in UPSET_RPR, each with WARN.TMR. A scrub repair counts in SCRUB_REPAIRS, and reads in the clock
    of its increment and a clock later return the old and the new count. The
    shadow counters read 0 in the minimal build."""
    env = await started(dut)
    m = env.map
    await env.clocks(FRAME * 4)
    units = [(dut.u_prot, "UPSET_PROT"), (dut.u_phmgr, "UPSET_PHMGR")]
    if HAS_RPR:
        # the shadow voter sits in the generate block of the default build
        units.append((dut.g_rpr.u_rpr, "UPSET_RPR"))
    for scope, counter in units:
        unit = scope._name
        registers = find_tmr_registers(scope)
        assert registers, f"no triplicated register found under {unit}"
        before = await env.read_ok(m.addr(counter))
        for count, register in enumerate(registers[:3], start=1):
            await env.write_ok(m.addr("WARN"), 0x3FFFF)
            copy = register.u_copy1.q
            value = read_int(copy) or 0

            def deposit(env, copy=copy, value=value):
                copy.value = value ^ 1
            env.at(env.clock + 2, deposit)
            await env.clocks(8)
            seen = await env.read_ok(m.addr(counter))
            assert seen == before + count, f"{counter} {seen} after {count} deposits from {before}, " \
                                           f"last into {register._path}"
            assert (await env.read_ok(m.addr("WARN"))) & (1 << m.lsb("WARN", "TMR")), "WARN.TMR not set"

    # a scrub repair and reads around its increment
    image = supervisor_model.ConfigImage(HAS_RPR, HAS_TRE)
    address = m.addr("DE")
    number, index = image.locate(address)
    await commit(env, [])
    go = [transfer for transfer in env.apb.log if transfer.write and transfer.address == m.addr("COMMIT")][-1]
    landed = [edge for edge in env.updates if edge > go.edge][0]
    scrubber = supervisor_model.Scrubber(image, landed)
    clock = env.clock + 4
    while any(abs(clock + 1 - scrubber.read_edge(number, index, p)) <= 1 for p in range(4)):
        clock += 1
    handle = env.dut.u_regs.u_cfg.g_global[index].u_word.u_copy_a.q

    def upset(env):
        handle.value = image.copy_a[number][index] ^ 4
    env.at(clock, upset)
    _, edge = scrubber.first_catch(number, index, clock + 1)
    before = await env.read_ok(m.addr("SCRUB_REPAIRS"))
    reads = [env.apb.submit(False, m.addr("SCRUB_REPAIRS"), 0, access_clock=edge - 1),
             env.apb.submit(False, m.addr("SCRUB_REPAIRS"), 0, access_clock=edge + 1)]
    await reads[-1].done.wait()
    assert [read.prdata for read in reads] == [before, before + 1], \
        f"SCRUB_REPAIRS around the increment at edge {edge}: {[read.prdata for read in reads]}, before {before}"

    if not HAS_RPR:
        for name in ZERO_IN_MINIMAL:
            assert await env.read_ok(m.addr(name)) == 0, f"{name} is not 0 in the minimal build"


@cocotb.test()
async def test_clear_at_update_edge(dut):
    """A clear whose access edge is an edge 0 keeps the update started there,
    and a clear one edge later drops it: the peaks, the first window and
    the energy follow the model in both cases."""
    env = await started(dut)
    m = env.map
    RandomSamples(env, cocotb.RANDOM_SEED + 3)
    control = m.addr("TLM_CTRL")
    clear = 1 << m.lsb("TLM_CTRL", "CLEAR")
    await env.write_ok(control, 1)
    await env.clocks(FRAME * 4)
    edges = []
    for shift in (0, 1):
        await env.until(lambda: env.updates[-1] == env.clock + 1, FRAME * 2, "an update strobe")
        edge0 = env.clock + 1 + FRAME
        go = env.apb.submit(True, control, 1 | clear, access_clock=edge0 - 1 + shift)
        await go.done.wait()
        edges.append((edge0, go.edge))
        await read_round(env, ("VOUT_PEAK", "IOUT_PEAK", "POUT_PEAK", "VOUT_AVG", "ENERGY_LO"), 6)
    model = build_model(env)
    checked, mismatches = compare_reads(env, model, ("VOUT_PEAK", "IOUT_PEAK", "POUT_PEAK", "VOUT_AVG", "ENERGY_LO"))
    dut._log.info(f"clears at edges {[edge for _, edge in edges]}, with edges 0 at {[edge for edge, _ in edges]}")
    assert edges[0][1] == edges[0][0] and edges[1][1] == edges[1][0] + 1, f"clear edges {edges}"
    assert not mismatches, "\n".join(mismatches[:12])
