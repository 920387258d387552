import os
import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from adc_if_model import (
    CAUSE_ERR_TMO,
    CAUSE_IPH_TMO,
    CAUSE_TAG,
    CAUSE_TEMP_TMO,
    CAUSE_VIN_TMO,
    CAUSE_VOUT_TMO,
    CAUSE_XCHECK,
    FRAME_LEN,
    WARN_ERR_RAIL,
    WARN_ERR_REPEAT,
    WARN_TAG,
    AdcIfModel,
    Inputs,
    effective_timeout,
)

CLOCK_NS = 3
IPH_LATENCY = 3


def bench_parameters():
    values = {}
    for item in os.environ.get("EVR_BENCH_PARAMS", "").split():
        name, value = item.split("=", 1)
        values[name] = int(value, 0)
    return values


PHASES = bench_parameters().get("PHASES", 8)
ALL_PHASES = (1 << PHASES) - 1


def read(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._path} is {value}"
    return int(value)


def clamp(value, low, high):
    return max(low, min(high, value))


class Converter:
    """An ADC that answers in order, with a latency drawn per conversion."""

    def __init__(self, name, latency, low, high):
        self.name = name
        self.latency = latency
        self.low = low
        self.high = high
        self.drop = 0.0
        self.late = 0.0
        self.tag_error = 0.0
        self.tag_offset = 0
        self.unsolicited = 0.0
        self.lose = 0
        self.wrong_tag = None
        self.lost_edges = []
        self.wrong_edges = []
        self.returns = {}
        self.last_return = 0

    def clear(self):
        self.returns = {}
        self.last_return = 0

    def start(self, edge, code, tag=0):
        """The next lose starts are left unanswered, and wrong_tag, when set,
        maps the requested channel to the tag of the next answer."""
        if self.lose:
            self.lose -= 1
            self.lost_edges.append(edge)
            return
        if random.random() < self.drop:
            return
        if random.random() < self.late:
            latency = random.randint(1, 40)
        else:
            latency = self.latency()
        due = max(edge + latency, self.last_return + 1)
        self.last_return = due
        if random.random() < self.tag_error:
            tag = (tag + random.randint(1, 7)) % 8
        tag = (tag + self.tag_offset) % 8
        if self.wrong_tag is not None:
            tag = self.wrong_tag(tag)
            self.wrong_tag = None
            self.wrong_edges.append(due)
        self.returns[due] = (code, tag)

    def result(self, edge):
        if edge in self.returns:
            code, tag = self.returns.pop(edge)
            return 1, code, tag
        if random.random() < self.unsolicited:
            return 1, random.randint(self.low, self.high), random.randrange(8)
        return 0, 0, 0


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = AdcIfModel(PHASES)
        self.inputs = Inputs(mask=ALL_PHASES, regulate=1, dac=1500)
        self.edge = 0
        self.adcs = {
            "err": Converter("err", lambda: 4, -256, 255),
            "vout": Converter("vout", lambda: 4, 0, 4095),
            "vin": Converter("vin", lambda: 4, 0, 1023),
            "temp": Converter("temp", lambda: 4, 0, 1023),
            "iph": Converter("iph", lambda: IPH_LATENCY, -512, 511),
        }
        self.vout_level = 1500.0
        self.vin_level = 600
        self.temp_level = 400
        self.currents = [40] * PHASES
        self.error_offset = 0
        self.code_pool = None
        self.rail_rate = 0.0
        self.mask_rate = 0.0
        self.dac_rate = 0.0
        self.regulate_rate = 0.0
        self.cause_log = []
        self.warn_log = []
        self.iph_returns = []
        self.iph_accepted = []
        self.release = False

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self.drive(Inputs(mask=ALL_PHASES, regulate=1, dac=1500))
        self.dut.rst_n.value = 0
        await Timer(2 * CLOCK_NS, unit="ns")
        self.release = True

    async def reset(self, clocks):
        """Assert reset at a falling edge for the given number of rising edges.

        Reset is released at the next falling edge, which is the first step of
        the next run(), so the model and the bench restart together.
        """
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ReadOnly()
        self.model.reset()
        self.compare()
        for _ in range(clocks):
            await RisingEdge(self.dut.clk)
        self.release = True

    def drive(self, inputs):
        dut = self.dut
        dut.adc_err_valid_i.value = inputs.err_valid
        dut.adc_err_code_i.value = inputs.err_code & 0x1FF
        dut.adc_vout_valid_i.value = inputs.vout_valid
        dut.adc_vout_code_i.value = inputs.vout_code
        dut.adc_vin_valid_i.value = inputs.vin_valid
        dut.adc_vin_code_i.value = inputs.vin_code
        dut.adc_temp_valid_i.value = inputs.temp_valid
        dut.adc_temp_code_i.value = inputs.temp_code
        dut.adc_iph_valid_i.value = inputs.iph_valid
        dut.adc_iph_code_i.value = inputs.iph_code & 0x3FF
        dut.adc_iph_tag_i.value = inputs.iph_tag
        dut.dac_code_i.value = inputs.dac
        dut.phase_mask_i.value = inputs.mask
        dut.regulate_i.value = inputs.regulate
        dut.cfg_timeout_i.value = inputs.timeout
        dut.cfg_tag_limit_i.value = inputs.tag_limit
        dut.cfg_xchk_tol_i.value = inputs.xchk_tol
        dut.cfg_xchk_count_i.value = inputs.xchk_count
        dut.cfg_repeat_i.value = inputs.repeat

    def analog_codes(self, dac):
        """Codes an ideal set of converters would give for the present levels."""
        self.vout_level += random.uniform(-3, 3)
        self.vout_level = clamp(self.vout_level, 0, 4095)
        vout = clamp(round(self.vout_level), 0, 4095)
        error = clamp(round((dac - self.vout_level) * 0.4) + self.error_offset, -256, 255)
        if self.code_pool is not None:
            vout = random.choice(self.code_pool)
            error = clamp(round((dac - vout) * 0.4), -256, 255)
        if random.random() < self.rail_rate:
            error = random.choice((-256, 255))
            vout = random.choice((0, 4095, vout))
        vin = self.vin_level if random.random() < 0.7 else random.randint(0, 1023)
        temp = self.temp_level if random.random() < 0.7 else random.choice((0, 1023, 400, 401))
        return error, vout, vin, temp

    def current_code(self, channel):
        if random.random() < self.rail_rate:
            return random.choice((-512, 511))
        if random.random() < 0.5:
            self.currents[channel] = clamp(self.currents[channel] + random.randint(-3, 3), -512, 511)
        return self.currents[channel]

    def next_inputs(self):
        """Inputs for the coming rising edge, which is edge self.edge + 1."""
        dut = self.dut
        edge = self.edge + 1
        inputs = replace(self.inputs)
        if random.random() < self.dac_rate:
            inputs.dac = clamp(inputs.dac + random.randint(-20, 20), 0, 4095)
        if random.random() < self.mask_rate:
            inputs.mask = random.choice((0, ALL_PHASES, random.getrandbits(PHASES), 1 << random.randrange(PHASES)))
        if random.random() < self.regulate_rate:
            inputs.regulate ^= 1

        # the adc samples at this edge when its start is high in the clock before it
        if read(dut.adc_err_start_o):
            error, vout, vin, temp = self.analog_codes(inputs.dac)
            self.adcs["err"].start(edge, error)
            self.adcs["vout"].start(edge, vout)
            self.adcs["vin"].start(edge, vin)
            self.adcs["temp"].start(edge, temp)
        if read(dut.adc_iph_start_o):
            channel = read(dut.adc_iph_sel_o)
            self.adcs["iph"].start(edge, self.current_code(channel), channel)

        inputs.err_valid, inputs.err_code, _ = self.adcs["err"].result(edge)
        inputs.vout_valid, inputs.vout_code, _ = self.adcs["vout"].result(edge)
        inputs.vin_valid, inputs.vin_code, _ = self.adcs["vin"].result(edge)
        inputs.temp_valid, inputs.temp_code, _ = self.adcs["temp"].result(edge)
        inputs.iph_valid, inputs.iph_code, inputs.iph_tag = self.adcs["iph"].result(edge)
        self.inputs = inputs
        return inputs

    def compare(self):
        dut = self.dut
        model = self.model
        where = f"after edge {self.edge}"
        expected = {
            "adc_err_start_o": model.frame_start,
            "adc_vout_start_o": model.frame_start,
            "adc_vin_start_o": model.frame_start,
            "adc_temp_start_o": model.frame_start,
            "adc_iph_start_o": model.iph_start,
            "adc_iph_sel_o": model.iph_sel,
            "adc_upd_s0_o": model.upd_s0,
            "adc_err_s0_o": model.err_s0,
            "adc_vout_o": model.vout,
            "adc_vout_vld_o": model.vout_vld,
            "adc_vin_o": model.vin,
            "adc_vin_vld_o": model.vin_vld,
            "adc_temp_o": model.temp,
            "adc_temp_vld_o": model.temp_vld,
            "adc_iph_vld_o": model.iph_vld,
            "adc_iph_tag_o": model.iph_tag,
            "adc_itot_o": model.itot_field(),
            "adc_cause_o": model.cause,
            "adc_warn_o": model.warn,
        }
        for name, value in expected.items():
            seen = read(getattr(dut, name))
            assert seen == value, f"{name} = {seen:#x}, expected {value:#x} {where}"
        packed = read(dut.adc_iph_o)
        for phase in range(PHASES):
            seen = (packed >> (10 * phase)) & 0x3FF
            value = model.iph[phase] & 0x3FF
            assert seen == value, f"adc_iph_o phase {phase} = {seen:#x}, expected {value:#x} {where}"
        if read(dut.adc_iph_vld_o):
            self.iph_accepted.append((self.edge, read(dut.adc_iph_tag_o)))
        if model.cause:
            self.cause_log.append((self.edge, model.cause))
        if model.warn:
            self.warn_log.append((self.edge, model.warn))

    async def run(self, clocks, hook=None):
        for _ in range(clocks):
            await FallingEdge(self.dut.clk)
            if self.release:
                self.release = False
                self.dut.rst_n.value = 1
                self.model.reset()
                self.edge = 0
                for adc in self.adcs.values():
                    adc.clear()
            inputs = self.next_inputs()
            if hook is not None:
                hook(self, inputs)
            self.drive(inputs)
            await ReadOnly()
            upd = read(self.dut.adc_upd_o)
            assert upd == self.model.upd(inputs), f"adc_upd_o = {upd} before edge {self.edge + 1}"
            if inputs.iph_valid:
                self.iph_returns.append((self.edge + 1, inputs.iph_tag))
            await RisingEdge(self.dut.clk)
            self.model.edge(inputs)
            self.edge += 1
            await ReadOnly()
            self.compare()


def causes(log, bit):
    return [edge for edge, value in log if (value >> bit) & 1]


@cocotb.test()
async def test_frame_and_round_robin(dut):
    """Start timing and channel order for fixed and changing phase masks."""
    random.seed(101)
    bench = Bench(dut)
    await bench.start()
    starts = []
    selections = []

    def record(bench, inputs):
        if read(dut.adc_err_start_o):
            starts.append(bench.edge)
        if read(dut.adc_iph_start_o):
            selections.append(read(dut.adc_iph_sel_o))

    await bench.run(8 * FRAME_LEN, record)
    assert starts[0] == 1, "the frame starts must be high in the clock after the first edge"
    assert all(b - a == FRAME_LEN for a, b in zip(starts, starts[1:]))
    assert selections[: 2 * PHASES] == list(range(PHASES)) * 2

    bench.mask_rate = 0.05
    await bench.run(40 * FRAME_LEN)
    bench.inputs.mask = 0
    bench.mask_rate = 0.0
    count = len(selections)
    await bench.run(4 * FRAME_LEN, record)
    assert len(selections) == count, "a current start was issued with no active phase"
    assert not bench.cause_log, f"unexpected causes {bench.cause_log[:4]}"


@cocotb.test()
async def test_nominal_traffic(dut):
    """Bench latencies, consistent codes, regulating: no cause, model match."""
    random.seed(202)
    bench = Bench(dut)
    await bench.start()
    bench.dac_rate = 0.1
    await bench.run(300 * FRAME_LEN)
    assert not bench.cause_log, f"unexpected causes {bench.cause_log[:4]}"
    assert bench.model.edge_count == 300 * FRAME_LEN


@cocotb.test()
async def test_timeouts(dut):
    """A missing result raises its own timeout exactly at start edge + timeout."""
    random.seed(303)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.timeout = 9
    await bench.run(4 * FRAME_LEN)
    assert not bench.cause_log
    cases = (
        ("err", CAUSE_ERR_TMO),
        ("vout", CAUSE_VOUT_TMO),
        ("vin", CAUSE_VIN_TMO),
        ("temp", CAUSE_TEMP_TMO),
    )
    for name, bit in cases:
        for timeout in (0, 1, 5, 12, 31):
            bench.inputs.timeout = timeout
            # every other result comes back exactly at the limit, which is still in time
            for adc in bench.adcs.values():
                adc.latency = (lambda reach=effective_timeout(timeout): reach)
            await bench.run(2 * FRAME_LEN)
            bench.adcs[name].drop = 1.0
            frame_edges = []

            def record(bench, inputs):
                if read(dut.adc_err_start_o):
                    frame_edges.append(bench.edge + 1)

            bench.cause_log.clear()
            await bench.run(FRAME_LEN, record)
            bench.adcs[name].drop = 0.0
            await bench.run(2 * FRAME_LEN + 2, record)
            seen = causes(bench.cause_log, bit)
            expected = frame_edges[0] + effective_timeout(timeout)
            assert seen and seen[0] == expected, f"{name} timeout {timeout}: cause at {seen}, expected {expected}"
    bench.cause_log.clear()
    bench.adcs["iph"].drop = 0.3
    await bench.run(20 * FRAME_LEN)
    assert causes(bench.cause_log, CAUSE_IPH_TMO), "dropped current results raised no timeout"
    bench.adcs["iph"].drop = 0.0
    bench.adcs["iph"].late = 0.3
    await bench.run(40 * FRAME_LEN)


@cocotb.test()
async def test_tag_mismatch(dut):
    """Consecutive wrong tags raise the tag cause at the limit."""
    random.seed(404)
    bench = Bench(dut)
    await bench.start()
    await bench.run(2 * FRAME_LEN)
    # at a timeout of the latency plus 1 only the two newest starts are
    # outstanding when a sample comes back
    bench.inputs.timeout = IPH_LATENCY + 1
    for limit in (0, 1, 3, 15):
        bench.inputs.tag_limit = limit
        bench.cause_log.clear()
        bench.warn_log.clear()
        # a tag four phases on names no outstanding start, so every sample is
        # discarded
        bench.adcs["iph"].tag_offset = 4
        await bench.run(max(limit, 1) * 2 + 1)
        bench.adcs["iph"].tag_offset = 0
        await bench.run(12)
        assert causes(bench.cause_log, CAUSE_TAG), f"limit {limit}: no tag cause"
        assert causes(bench.warn_log, WARN_TAG)
    bench.inputs.timeout = 12
    bench.adcs["iph"].tag_error = 0.3
    await bench.run(60 * FRAME_LEN)


def tag_events(bench, mark):
    """Tag warnings, tag causes and current timeouts seen after edge mark."""
    warned = [edge for edge in causes(bench.warn_log, WARN_TAG) if edge > mark]
    faults = [edge for edge in causes(bench.cause_log, CAUSE_TAG) if edge > mark]
    timeouts = [edge for edge in causes(bench.cause_log, CAUSE_IPH_TMO) if edge > mark]
    return warned, faults, timeouts


def taken_after(bench, mark, skip=()):
    """Current returns after edge mark, less those in skip, and the samples taken.

    A sample is taken in the clock after the edge that samples its valid strobe,
    with its own tag, so both lists hold (edge, tag) pairs on the same edges.
    """
    returned = [(edge, tag) for edge, tag in bench.iph_returns if edge > mark and edge not in skip]
    taken = [(edge, tag) for edge, tag in bench.iph_accepted if edge > mark]
    return returned, taken


async def restart(bench):
    """Reset, and drop the logs, whose edges restart from zero."""
    await bench.reset(2)
    for log in (bench.cause_log, bench.warn_log, bench.iph_returns, bench.iph_accepted):
        log.clear()


async def quiet_bench(dut, seed):
    bench = Bench(dut)
    random.seed(seed)
    await bench.start()
    bench.inputs.regulate = 0
    await bench.run(4 * FRAME_LEN)
    return bench


@cocotb.test()
async def test_lost_conversion(dut):
    """One unanswered current start: one tag warning, no timeout, later samples taken."""
    bench = await quiet_bench(dut, 414)
    adc = bench.adcs["iph"]
    for limit in (4, 2, 1, 0, 15):
        bench.inputs.tag_limit = limit
        await bench.run(random.randrange(2, 2 * FRAME_LEN))
        mark = bench.edge
        adc.lose = 1
        await bench.run(3 * FRAME_LEN)
        lost = adc.lost_edges[-1] + IPH_LATENCY
        returned, taken = taken_after(bench, lost)
        warned, faults, timeouts = tag_events(bench, mark)
        # the next start answers two clocks after the lost one and names the start after it
        assert returned[0][0] == lost + 2
        assert warned == [returned[0][0] + 1], f"limit {limit}: tag warnings at {warned}, returns {returned[:2]}"
        assert len(faults) == (1 if max(limit, 1) == 1 else 0), f"limit {limit}: TAG cause at {faults}"
        assert not timeouts, f"limit {limit}: the lost start timed out at {timeouts}"
        assert taken == returned, f"limit {limit}: taken {taken[:4]}, returned {returned[:4]}"
    assert not causes(bench.cause_log, CAUSE_IPH_TMO)


@cocotb.test()
async def test_lost_in_a_row(dut):
    """Two and three unanswered current starts in a row, each case from reset.

    The next sample comes at the learnt latency of its own start, so it is
    matched by time and passes over every lost start, whatever the phase count.
    """
    bench = await quiet_bench(dut, 424)
    adc = bench.adcs["iph"]
    for run, limit in ((2, 4), (2, 2), (2, 1), (3, 4), (3, 3), (3, 2), (3, 0)):
        await restart(bench)
        bench.inputs.tag_limit = limit
        await bench.run(2 * FRAME_LEN + random.randrange(8))
        mark = bench.edge
        adc.lose = run
        await bench.run(4 * FRAME_LEN)
        lost_edges = adc.lost_edges[-run:]
        assert all(b - a == 2 for a, b in zip(lost_edges, lost_edges[1:]))
        returned, taken = taken_after(bench, lost_edges[-1] + IPH_LATENCY)
        warned, faults, timeouts = tag_events(bench, mark)
        passed_over = run
        case = f"{run} lost, limit {limit}"
        assert returned[0][0] == lost_edges[-1] + IPH_LATENCY + 2
        assert not timeouts, f"{case}: timeouts at {timeouts}"
        if passed_over:
            assert warned == [returned[0][0] + 1], f"{case}: tag warnings at {warned}, returns {returned[:2]}"
        else:
            assert not warned, f"{case}: tag warnings at {warned}"
        expect_fault = passed_over > 0 and passed_over >= max(limit, 1)
        assert len(faults) == int(expect_fault), f"{case}: TAG cause at {faults}"
        assert taken == returned, f"{case}: taken {taken[:4]}, returned {returned[:4]}"

    # a timeout of the latency plus 3 expires the oldest of two lost starts one
    # clock before the next sample, which then passes over the second
    await restart(bench)
    bench.inputs.timeout = 6
    bench.inputs.tag_limit = 1
    await bench.run(2 * FRAME_LEN + random.randrange(8))
    mark = bench.edge
    adc.lose = 2
    await bench.run(3 * FRAME_LEN)
    first, second = adc.lost_edges[-2:]
    returned, taken = taken_after(bench, second + IPH_LATENCY)
    warned, faults, timeouts = tag_events(bench, mark)
    assert timeouts == [first + 6], f"timeouts at {timeouts}, first lost start at {first}"
    assert warned == [returned[0][0] + 1], f"tag warnings at {warned}, returns {returned[:2]}"
    assert faults == warned, f"TAG cause at {faults}"
    assert taken == returned, f"taken {taken[:4]}, returned {returned[:4]}"


@cocotb.test()
async def test_wrong_tag_next_phase(dut):
    """A tag equal to the next phase comes at the learnt latency of its own start,
    which it consumes as one wrong conversion; the true sample of the next start
    then matches normally."""
    bench = await quiet_bench(dut, 434)
    adc = bench.adcs["iph"]
    for limit in (4, 2, 1):
        bench.inputs.tag_limit = limit
        await bench.run(random.randrange(2, 2 * FRAME_LEN))
        mark = bench.edge
        lost, discarded, wrongs = bench.model.lost, bench.model.discarded, bench.model.wrong
        adc.wrong_tag = lambda tag: (tag + 1) % PHASES
        await bench.run(3 * FRAME_LEN)
        wrong = adc.wrong_edges[-1]
        returned, taken = taken_after(bench, mark, skip=(wrong,))
        warned, faults, timeouts = tag_events(bench, mark)
        assert warned == [wrong + 1], f"limit {limit}: tag warnings at {warned}, wrong tag at {wrong}"
        assert len(faults) == (1 if limit == 1 else 0), f"limit {limit}: TAG cause at {faults}"
        assert not timeouts, f"limit {limit}: timeouts at {timeouts}"
        assert taken == returned, f"limit {limit}: taken {taken[:4]}, returned {returned[:4]}"
        assert bench.model.lost == lost and bench.model.discarded == discarded
        assert bench.model.wrong - wrongs == 1


@cocotb.test()
async def test_wrong_tag_no_start(dut):
    """A tag of a phase with no outstanding start, at the learnt latency of its own
    start, consumes that start as one wrong conversion; the next sample matches
    normally."""
    bench = await quiet_bench(dut, 444)
    adc = bench.adcs["iph"]
    for limit in (4, 2, 1):
        bench.inputs.tag_limit = limit
        await bench.run(random.randrange(2, 2 * FRAME_LEN))
        mark = bench.edge
        # four phases on is neither outstanding phase at eight phases, and out of
        # range at two
        adc.wrong_tag = lambda tag: (tag + 4) % 8
        await bench.run(3 * FRAME_LEN)
        wrong = adc.wrong_edges[-1]
        returned, taken = taken_after(bench, mark, skip=(wrong,))
        warned, faults, timeouts = tag_events(bench, mark)
        assert warned == [wrong + 1], f"limit {limit}: tag warnings at {warned}, wrong tag at {wrong}"
        expected = {1: [wrong + 1], 2: [], 4: []}[limit]
        assert faults == expected, f"limit {limit}: TAG cause at {faults}"
        assert not timeouts, f"limit {limit}: timeouts at {timeouts}"
        assert taken == returned, f"limit {limit}: taken {taken[:4]}, returned {returned[:4]}"
    assert bench.model.wrong == 3 and bench.model.discarded == 0 and bench.model.lost == 0


@cocotb.test()
async def test_single_phase_lost(dut):
    """One active phase and one lost conversion. Every start has the same phase, so
    the next sample is matched by its latency: the lost start expires first at a
    timeout of the latency plus 1, and is passed over with one tag warning at a
    longer timeout."""
    bench = await quiet_bench(dut, 454)
    adc = bench.adcs["iph"]
    phase = random.randrange(PHASES)

    # timeout of the latency plus 1: the lost start expires before the next sample
    bench.inputs.mask = 1 << phase
    bench.inputs.timeout = IPH_LATENCY + 1
    await bench.run(2 * FRAME_LEN + random.randrange(8))
    mark = bench.edge
    adc.lose = 1
    await bench.run(3 * FRAME_LEN)
    lost = adc.lost_edges[-1]
    returned, taken = taken_after(bench, mark)
    warned, faults, timeouts = tag_events(bench, mark)
    assert timeouts == [lost + IPH_LATENCY + 1], f"timeouts at {timeouts}, lost start at {lost}"
    assert not warned and not faults, f"tag warnings at {warned}, causes at {faults}"
    assert taken == returned, f"taken {taken[:4]}, returned {returned[:4]}"

    # at the reset timeout the next sample passes over the lost start with one
    # warning, and no start is left over once the phase is switched off
    await restart(bench)
    bench.inputs.mask = 1 << phase
    bench.inputs.timeout = 12
    bench.inputs.tag_limit = 4
    await bench.run(2 * FRAME_LEN + random.randrange(8))
    mark = bench.edge
    adc.lose = 1
    await bench.run(3 * FRAME_LEN)
    lost = adc.lost_edges[-1]
    returned, taken = taken_after(bench, mark)
    warned, faults, timeouts = tag_events(bench, mark)
    assert warned == [lost + IPH_LATENCY + 3], f"tag warnings at {warned}, lost start at {lost}"
    assert not faults and not timeouts, f"causes {faults}, timeouts {timeouts}"
    assert taken == returned, f"taken {taken[:4]}, returned {returned[:4]}"
    bench.inputs.mask = 0
    await bench.run(2 * FRAME_LEN)
    warned, faults, timeouts = tag_events(bench, mark)
    assert not timeouts and len(warned) == 1, f"timeouts at {timeouts}, tag warnings at {warned}"


@cocotb.test()
async def test_random_tag_faults(dut):
    """Random lost runs and wrong tags at random limits and timeouts. The unit must
    recover from each: the last frame of every window has no tag warning, and
    every sample in it is taken."""
    bench = await quiet_bench(dut, 464)
    adc = bench.adcs["iph"]
    kinds = ("lose", "next", "none")
    for event in range(40):
        bench.inputs.mask = ALL_PHASES
        bench.inputs.tag_limit = random.randrange(16)
        bench.inputs.timeout = random.choice((6, 8, 12, 20, 31))
        await bench.run(random.randrange(2, 2 * FRAME_LEN))
        kind = random.choice(kinds)
        if kind == "lose":
            adc.lose = random.randint(1, 3)
        elif kind == "next":
            adc.wrong_tag = lambda tag: (tag + 1) % PHASES
        else:
            adc.wrong_tag = lambda tag: (tag + 4) % 8
        await bench.run(3 * FRAME_LEN)
        mark = bench.edge - FRAME_LEN
        returned, taken = taken_after(bench, mark)
        warned, _, _ = tag_events(bench, mark)
        assert returned, f"event {event} ({kind}): no current sample in the last frame"
        assert not warned, f"event {event} ({kind}): tag warnings at {warned} in the last frame"
        assert taken == returned, f"event {event} ({kind}): taken {taken[:4]}, returned {returned[:4]}"
        # no phase active, so starts left over by a run of one phase expire
        bench.inputs.mask = 0
        await bench.run(2 * FRAME_LEN)
    assert bench.model.lost and bench.model.wrong


@cocotb.test()
async def test_cross_check(dut):
    """An error-ADC offset raises XCHECK after the set count, rails skip, passes clear."""
    random.seed(505)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.xchk_count = 3
    bench.inputs.xchk_tol = 8
    await bench.run(4 * FRAME_LEN)
    for offset in (40, -40):
        bench.cause_log.clear()
        bench.error_offset = offset
        await bench.run(10 * FRAME_LEN)
        fired = causes(bench.cause_log, CAUSE_XCHECK)
        assert len(fired) >= 2, f"offset of {offset} codes raised XCHECK at {fired}"
    bench.error_offset = 0
    bench.cause_log.clear()
    bench.inputs.regulate = 0
    bench.error_offset = 40
    await bench.run(10 * FRAME_LEN)
    assert not causes(bench.cause_log, CAUSE_XCHECK), "cross-check ran while not regulating"
    bench.inputs.regulate = 1
    bench.rail_rate = 0.5
    await bench.run(20 * FRAME_LEN)
    bench.rail_rate = 0.0
    bench.error_offset = 0
    for tolerance in (0, 1, 255):
        bench.inputs.xchk_tol = tolerance
        bench.error_offset = random.choice((0, 2, -2, 7, -7))
        await bench.run(10 * FRAME_LEN)
    bench.regulate_rate = 0.02
    await bench.run(40 * FRAME_LEN)


@cocotb.test()
async def test_cross_check_pairing(dut):
    """A lost error result never pairs the next frames with the wrong Vout code."""
    random.seed(515)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.xchk_count = 1
    bench.adcs["err"].latency = lambda: 2
    bench.adcs["vout"].latency = lambda: 6
    bench.code_pool = list(range(1300, 1700))
    await bench.run(4 * FRAME_LEN)
    for lost in ("err", "vout"):
        bench.adcs[lost].drop = 1.0
        await bench.run(FRAME_LEN)
        bench.adcs[lost].drop = 0.0
        await bench.run(12 * FRAME_LEN)
    assert not causes(bench.cause_log, CAUSE_XCHECK), f"XCHECK at {causes(bench.cause_log, CAUSE_XCHECK)}"
    assert causes(bench.cause_log, CAUSE_ERR_TMO) and causes(bench.cause_log, CAUSE_VOUT_TMO)


@cocotb.test()
async def test_repeat_and_range(dut):
    """Repeated codes warn once per run, rails and range codes warn, never a cause."""
    random.seed(606)
    bench = Bench(dut)
    await bench.start()
    bench.inputs.repeat = 3
    bench.code_pool = [1500]
    await bench.run(12 * FRAME_LEN)
    repeats = [edge for edge, value in bench.warn_log if value & (1 << WARN_ERR_REPEAT)]
    assert len(repeats) == 1, f"error repeat warned at {repeats}"
    for limit in (0, 1, 2, 65535):
        bench.inputs.repeat = limit
        bench.code_pool = [1500, 1501]
        await bench.run(20 * FRAME_LEN)
    bench.inputs.repeat = 2
    bench.code_pool = None
    bench.rail_rate = 0.3
    bench.warn_log.clear()
    await bench.run(30 * FRAME_LEN)
    assert causes(bench.warn_log, WARN_ERR_RAIL)
    assert not [c for c in bench.cause_log if c[1] & ~(1 << CAUSE_XCHECK)]


@cocotb.test()
async def test_random_traffic(dut):
    """Random latencies, losses, wrong tags, stray results, masks and settings."""
    random.seed(707)
    bench = Bench(dut)
    await bench.start()
    for segment in range(8):
        bench.inputs.timeout = random.choice((0, 2, 4, 7, 12, 20, 31))
        bench.inputs.tag_limit = random.randrange(16)
        bench.inputs.xchk_tol = random.choice((0, 4, 8, 30, 255))
        bench.inputs.xchk_count = random.randrange(16)
        bench.inputs.repeat = random.choice((0, 1, 2, 5))
        for name, adc in bench.adcs.items():
            reach = max(effective_timeout(bench.inputs.timeout), 1)
            adc.latency = (lambda reach=reach: random.randint(1, reach))
            adc.drop = random.choice((0.0, 0.0, 0.05))
            adc.late = random.choice((0.0, 0.05))
            adc.unsolicited = random.choice((0.0, 0.02))
        bench.adcs["iph"].tag_error = random.choice((0.0, 0.1))
        bench.error_offset = random.choice((0, 0, 10, -10))
        bench.rail_rate = random.choice((0.0, 0.05))
        bench.code_pool = random.choice((None, None, [1500, 1501]))
        bench.mask_rate = 0.02
        bench.dac_rate = 0.2
        bench.regulate_rate = 0.01
        await bench.run(40 * FRAME_LEN)
    assert bench.cause_log and bench.warn_log
    assert bench.model.lost and bench.model.discarded, "no lost current start or discarded sample was drawn"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in the middle of conversions, then traffic resumes from reset values."""
    random.seed(808)
    bench = Bench(dut)
    await bench.start()
    # codes equal to the reset values are no repeat on the first sample after reset
    bench.inputs.repeat = 1
    bench.currents = [0] * PHASES
    bench.temp_level = 0
    bench.code_pool = [1500]
    for clocks in (1, 3, 7):
        await bench.run(5 * FRAME_LEN + random.randrange(FRAME_LEN))
        await bench.reset(clocks)
        await bench.run(6 * FRAME_LEN)
    assert not bench.cause_log, f"unexpected causes {bench.cause_log[:4]}"
