import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from regmap import shadow_word
from supervisor_model import (
    BANK_OUTPUTS,
    CFG_OUTPUTS,
    CONTROL_OUTPUTS,
    DERIVED_WORDS,
    INPUTS,
    LIVE_OUTPUTS,
    NEXT_OUTPUTS,
    SHADOW_COEF_STRIDE,
    SHADOW_OUTPUTS,
    RegisterBlock,
    ones,
)

CLOCK_NS = 3


def bench_parameters():
    values = {"PHASES": 8, "HAS_RPR": 1, "HAS_TRE": 1}
    for item in os.environ.get("EVR_BENCH_PARAMS", "").split():
        name, value = item.split("=", 1)
        values[name] = int(value, 0)
    return values


PARAMS = bench_parameters()
OUTPUTS = (CONTROL_OUTPUTS + tuple(CFG_OUTPUTS) + tuple(BANK_OUTPUTS) + tuple(SHADOW_OUTPUTS) + NEXT_OUTPUTS
           + LIVE_OUTPUTS)


class Bench:
    """Clock, reset, idle inputs and a model that is checked every clock.

    At each falling edge the monitor samples the inputs that the next rising
    edge will see, compares the access-phase response and every registered
    output against the model, then steps the model over that edge.
    """

    def __init__(self, dut):
        self.dut = dut
        self.model = RegisterBlock(PARAMS["PHASES"], PARAMS["HAS_RPR"], PARAMS["HAS_TRE"])
        self.inputs = {name: getattr(dut, name) for name in INPUTS}
        self.outputs = {name: getattr(dut, name) for name in OUTPUTS}
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.cycle = 0
        self.reads_checked = 0
        self.tmr_upset = False
        self.deposits = []
        self.widths = {name: len(handle) for name, handle in self.inputs.items()}

    async def start(self):
        dut = self.dut
        for name, handle in self.inputs.items():
            handle.value = 0
        dut.bus_rst_n.value = 1
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def read_inputs(self):
        values = {}
        for name, handle in self.inputs.items():
            value = handle.value
            assert value.is_resolvable, f"input {name} is {value} at cycle {self.cycle}"
            values[name] = int(value)
        return values

    async def monitor(self):
        model = self.model
        while True:
            await FallingEdge(self.dut.clk)
            # deposits land after the falling edge, in the DUT and in the model alike
            if self.deposits:
                for handle, value, apply in self.deposits:
                    handle.value = value
                    apply()
                self.deposits = []
                await Timer(100, unit="ps")
            inputs = self.read_inputs()
            if not inputs["rst_n"]:
                model.reset()
            expected = dict(zip(("pready", "pslverr", "prdata"), model.response(inputs)))
            expected.update(model.outputs(inputs))
            for name in ("pready", "pslverr", "prdata"):
                self.check(name, getattr(self.dut, name), expected[name], inputs)
            for name, handle in self.outputs.items():
                self.check(name, handle, expected[name], inputs)
            if inputs["psel"] and inputs["penable"] and not inputs["pwrite"]:
                self.reads_checked += 1
            model.step(inputs, tmr_upset=self.tmr_upset)
            self.tmr_upset = False
            self.cycle += 1

    def check(self, name, handle, expected, inputs):
        value = handle.value
        seen = int(value) if value.is_resolvable else str(value)
        if seen != expected:
            transfer = {k: hex(inputs[k]) for k in ("psel", "penable", "pwrite", "paddr", "pwdata")}
            raise AssertionError(
                f"cycle {self.cycle}: {name} is {seen if isinstance(seen, str) else hex(seen)}, "
                f"model {hex(expected)}; bus {transfer}"
            )

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def settle(self):
        """Wait until the model has stepped over every edge seen so far."""
        await FallingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)

    async def deposit(self, handle, value, apply):
        """Flip a state bit after the next falling edge, in the DUT and the model."""
        self.deposits.append((handle, value, apply))
        await FallingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)

    def pulse_after_edge(self, name, value):
        """Drive an input for exactly the next clock."""

        async def run():
            self.inputs[name].value = value
            await RisingEdge(self.dut.clk)
            self.inputs[name].value = 0

        return cocotb.start_soon(run())

    async def access(self, address, write=False, data=0, during_access=None):
        """One transfer that starts at the current clock; returns (prdata, pslverr).

        during_access is called when the access phase begins, to line other
        inputs up with the edge that completes the transfer."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.paddr.value = address
        dut.pwrite.value = int(write)
        dut.pwdata.value = data
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        if during_access is not None:
            during_access()
        await FallingEdge(dut.clk)
        prdata = int(dut.prdata.value)
        error = int(dut.pslverr.value)
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        return prdata, error

    async def write(self, address, data, expect_error=False, during_access=None):
        _, error = await self.access(address, True, data, during_access)
        assert error == int(expect_error), f"write {address:#05x}: pslverr {error}, expected {int(expect_error)}"

    async def read(self, address, expect_error=False):
        data, error = await self.access(address)
        assert error == int(expect_error), f"read {address:#05x}: pslverr {error}, expected {int(expect_error)}"
        return data

    async def frame(self, length=16):
        """One update boundary followed by the rest of a frame."""
        await self.update()
        await self.clocks(length - 1)

    async def update(self):
        """One update boundary: adc_upd_i high for the next clock."""
        self.dut.adc_upd_i.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.adc_upd_i.value = 0

    def out(self, name):
        return int(self.outputs[name].value)


def apb_master(dut):
    master = ApbMaster(ApbBus.from_entity(dut), dut.clk)
    master.return_int = True
    master.log.setLevel(logging.WARNING)
    return master


def unmapped_addresses(model, rng, count=60):
    """Holes of the map, the ends of each region, and random unmapped words."""
    candidates = [
        0x02C,
        model.addr("IPH") + 4 * model.phases,
        model.addr("HICCUP_COUNT") + 4,
        model.addr("LOCKS") + 4,
        0x0FC,
        model.addr("PH_THRESH") + 4 * 8,
        0x3FC,
        model.addr("BANK_BASE") + 0x24,
        model.addr("BANK_BASE") + 0x3C,
        model.addr("BANK_BASE") + 9 * 0x40,
        0x6FC,
        model.addr("SHADOW_COEF") + 0x14,
        model.addr("SHADOW_COEF") + 0x1C,
        model.addr("LOG_BASE") + 16 * 8,
        0xFFC,
    ]
    # the word after the last phase is HICCUP_COUNT in an eight-phase build
    candidates = [address for address in candidates if not model.is_mapped(address)]
    while len(candidates) < count:
        address = rng.randrange(0, 0x1000, 4)
        if not model.is_mapped(address):
            candidates.append(address)
    return candidates


def write_value(model, address, rng):
    value = rng.getrandbits(32)
    if address == model.addr("COMMIT"):
        value &= ~1
    return value


@cocotb.test()
async def test_reset_values(dut):
    """Every mapped register reads its reset value after reset."""
    bench = Bench(dut)
    await bench.start()
    master = apb_master(dut)
    model = bench.model
    idle = {name: 0 for name in INPUTS}
    idle.update(rst_n=1, bus_rst_n=1)
    for address in model.readable_addresses():
        value = await master.read(address)
        assert value == model.read(address, idle), f"{address:#05x} reads {value:#x}"
    for address, (_, _, reset) in model.global_words.items():
        assert (await master.read(address)) == reset
    expected = model.outputs()
    for name, handle in bench.outputs.items():
        if name in expected:
            assert int(handle.value) == expected[name], name
    assert int(dut.cfg_vid_o.value) == model.k("VID_RESET")
    assert int(dut.cfg_kp_o.value) == model.k("BANK0_KP_RESET")
    await bench.settle()


@cocotb.test()
async def test_access_types(dut):
    """Random writes to every mapped register read back through its field mask."""
    bench = Bench(dut)
    await bench.start()
    master = apb_master(dut)
    model = bench.model
    rng = bench.rng
    k = model.k
    idle = {name: 0 for name in INPUTS}
    addresses = model.readable_addresses()
    rw_masks = {
        model.addr("CTRL"): 1 << k("CTRL_EN_LSB"),
        model.addr("IRQ_FAULT_EN"): ones(k("FAULT_W")),
        model.addr("IRQ_WARN_EN"): ones(k("WARN_W")),
        model.addr("TLM_CTRL"): ones(k("TLM_CTRL_WINDOW_W")) << k("TLM_CTRL_WINDOW_LSB"),
    }
    for _ in range(2):
        rng.shuffle(addresses)
        for address in addresses:
            data = write_value(model, address, rng)
            await master.write(address, data)
            await bench.settle()
            value = await master.read(address)
            if address in model.committed:
                mask = model.committed[address][1]
                assert value == data & mask, f"{address:#05x}: wrote {data:#x}, read {value:#x}, mask {mask:#x}"
            elif address in rw_masks:
                assert value == data & rw_masks[address], f"{address:#05x}: wrote {data:#x}, read {value:#x}"
            else:
                assert value == model.read(address, idle), f"{address:#05x} changed to {value:#x}"
    # the enable bit is the only stored bit of CTRL
    await master.write(model.addr("CTRL"), 0xFFFF_FFFF)
    assert (await master.read(model.addr("CTRL"))) == 1 << model.k("CTRL_EN_LSB")
    assert int(dut.regs_en_o.value) == 1
    await master.write(model.addr("CTRL"), 0)
    assert (await master.read(model.addr("CTRL"))) == 0
    await bench.settle()
    assert bench.reads_checked > 2 * len(addresses)


@cocotb.test()
async def test_errors(dut):
    """Unmapped and misaligned addresses answer with pslverr, read 0 and change nothing."""
    bench = Bench(dut)
    await bench.start()
    master = apb_master(dut)
    model = bench.model
    rng = bench.rng
    for address in unmapped_addresses(model, rng):
        assert (await master.read(address, error_expected=True)) == 0
        await master.write(address, rng.getrandbits(32), error_expected=True)
    for address in rng.sample(model.readable_addresses(), 40) + [model.addr("CTRL"), model.addr("VID")]:
        offset = rng.randrange(1, 4)
        assert (await master.read(address + offset, error_expected=True)) == 0
        await master.write(address + offset, 0xFFFF_FFFF, error_expected=True)
    await bench.settle()
    assert int(dut.regs_en_o.value) == 0
    assert (await master.read(model.addr("VID"))) == model.k("VID_RESET")
    await bench.settle()


@cocotb.test()
async def test_commit(dut):
    """Pending, refusal, landing at the update strobe, applied one update later."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    vid = model.addr("VID")
    kp0 = model.addr("BANK_BASE") + model.k("BANK_KP_OFS")
    status_pending = 1 << model.k("STATUS_PENDING_LSB")
    old_vid = model.k("VID_RESET")

    await bench.write(vid, 1234)
    await bench.write(kp0, 0x2_1234)
    assert await bench.read(vid) == 1234
    await bench.update()
    await bench.clocks(2)
    assert bench.out("cfg_vid_o") == old_vid, "a shadow write reached the loop without a commit"

    await bench.write(model.addr("COMMIT"), 1)
    assert await bench.read(model.addr("COMMIT")) == 1
    assert await bench.read(model.addr("STATUS")) & status_pending

    # refused while pending, reads of the shadow still work
    await bench.write(vid, 999, expect_error=True)
    await bench.write(model.addr("BANK_BASE") + 0x40 * 8, 5, expect_error=True)
    await bench.write(model.addr("COMMIT"), 1)
    assert await bench.read(vid) == 1234
    await bench.clocks(5)
    assert bench.out("regs_commit_o") == 0

    # a shadow write whose access phase meets the landing edge is refused too
    await bench.write(vid, 777, expect_error=True, during_access=lambda: bench.pulse_after_edge("adc_upd_i", 1))
    await FallingEdge(dut.clk)
    assert bench.out("regs_commit_o") == 1
    assert bench.out("cfg_vid_o") == old_vid, "applied registers must take the old active set at the landing edge"
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert bench.out("regs_commit_o") == 0
    await RisingEdge(dut.clk)
    assert await bench.read(model.addr("COMMIT")) == 0
    assert not await bench.read(model.addr("STATUS")) & status_pending
    assert await bench.read(vid) == 1234

    await bench.clocks(3)
    assert bench.out("cfg_vid_o") == old_vid
    await bench.update()
    await FallingEdge(dut.clk)
    assert bench.out("cfg_vid_o") == 1234
    assert bench.out("cfg_kp_o") == 0x2_1234

    # a commit requested in the clock of an update lands at the next one
    await RisingEdge(dut.clk)
    await bench.write(vid, 100)
    await bench.write(model.addr("COMMIT"), 1, during_access=lambda: bench.pulse_after_edge("adc_upd_i", 1))
    await FallingEdge(dut.clk)
    assert bench.out("regs_commit_o") == 0
    await RisingEdge(dut.clk)
    assert await bench.read(model.addr("COMMIT")) == 1
    await bench.update()
    await bench.update()
    await FallingEdge(dut.clk)
    assert bench.out("cfg_vid_o") == 100
    await bench.settle()


@cocotb.test()
async def test_shadow_coefficients(dut):
    """The derived shadow coefficients change at the landing edge, from the committed words."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    coef_w = model.k("COEF_W")
    edges = [0, 1, 0xFF, 0x100, 0x1FF00, 0x1FF01, 0x1FFFF, 0x20000, 0x20001, 0x3FFFF, 0x3FF00]
    derated = model.k("DERATED_SET")
    expected_before = {}
    expected_after = {}
    for bank in range(model.k("BANK_SETS")):
        for index, word in enumerate(DERIVED_WORDS):
            value = edges.pop() if edges else rng.getrandbits(coef_w)
            main = model.addr("BANK_BASE") + model.k("BANK_STRIDE") * bank + model.k(f"BANK_{word}_OFS")
            await bench.write(main, value)
            # the derated set's words share their addresses with the fault log
            if bank == derated:
                continue
            address = model.addr("SHADOW_COEF") + SHADOW_COEF_STRIDE * bank + 4 * index
            reset = model.k(f"BANK{bank}_{word}_RESET")
            expected_before[address] = shadow_word(reset)
            expected_after[address] = shadow_word(value)
            if not PARAMS["HAS_RPR"]:
                expected_before[address] = expected_after[address] = 0
    await bench.write(model.addr("COMMIT"), 1)
    for address, pair in expected_before.items():
        assert await bench.read(address) == pair, f"{address:#05x} before the landing"
    await bench.update()
    for address, pair in expected_after.items():
        assert await bench.read(address) == pair, f"{address:#05x}"
    # a write to a derived word is ignored
    address = model.addr("SHADOW_COEF")
    await bench.write(address, 0)
    assert await bench.read(address) == expected_after[address]
    await bench.settle()


@cocotb.test()
async def test_bank_select(dut):
    """The set chosen at edge 1 from the count, or set 8 in lock, is applied at the next edge 0."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    base = model.addr("BANK_BASE")
    stride = model.k("BANK_STRIDE")
    values = {}
    for bank in range(model.k("BANK_SETS")):
        values[bank] = 1000 * (bank + 1) + 7
        await bench.write(base + stride * bank + model.k("BANK_KP_OFS"), values[bank])
        await bench.write(base + stride * bank + model.k("BANK_UMAX_OFS"), 0xFFFF - bank)
    await bench.write(model.addr("COMMIT"), 1)
    await bench.frame()
    for count, lock in [(1, 0), (2, 0), (3, 0), (4, 0), (5, 0), (6, 0), (7, 0), (8, 0), (0, 0), (9, 0),
                        (15, 0), (3, 1), (0, 1), (8, 0), (2, 1)]:
        dut.bank_count_i.value = count
        dut.rpr_lock_i.value = lock
        await bench.frame()
        await bench.frame()
        await FallingEdge(dut.clk)
        bank = model.k("DERATED_SET") if lock else (0 if count == 0 else min(count, model.k("BANKS")) - 1)
        assert bench.out("cfg_kp_o") == values[bank], f"count {count}, lock {lock}"
        assert bench.out("cfg_umax_o") == 0xFFFF - bank
        await RisingEdge(dut.clk)
    dut.rpr_lock_i.value = 0
    await bench.settle()


@cocotb.test()
async def test_status_bits(dut):
    """Write-one-to-clear against same-clock events, clear pulses, ADC causes, interrupt."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    warn = model.addr("WARN")
    tag = 1 << model.k("WARN_TAG_LSB")
    ot = 1 << model.k("WARN_OT_LSB")
    tmr = 1 << model.k("WARN_TMR_LSB")

    bench.pulse_after_edge("adc_warn_i", tag >> model.k("WARN_ERR_REPEAT_LSB"))
    await RisingEdge(dut.clk)
    bench.pulse_after_edge("prot_warn_i", 1)
    await RisingEdge(dut.clk)
    bench.pulse_after_edge("phmgr_tmr_err_i", 1)
    await bench.clocks(2)
    assert await bench.read(warn) == tag | ot | tmr

    # clear with a new tag event in the same clock: the tag bit stays
    await bench.write(warn, tag | ot, during_access=lambda: bench.pulse_after_edge("adc_warn_i", tag))
    assert await bench.read(warn) == tag | tmr
    await bench.write(warn, 0xFFFF_FFFF)
    assert await bench.read(warn) == 0

    # fault clears are one-clock pulses of the written ones
    fault_bits = ones(model.k("FAULT_W"))
    await bench.write(model.addr("FAULT"), 0x5A5 & fault_bits)
    await FallingEdge(dut.clk)
    assert bench.out("regs_fault_clr_o") == 0x5A5 & fault_bits
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert bench.out("regs_fault_clr_o") == 0
    await RisingEdge(dut.clk)
    await bench.write(model.addr("PHASE_FAULT"), 0xFFFF_FFFF)
    await FallingEdge(dut.clk)
    assert bench.out("regs_phase_fault_clr_o") == ones(model.phases)
    await RisingEdge(dut.clk)

    # adc causes stay until the adc fault goes away
    adc_fault = 1 << model.k("FAULT_ADC_LSB")
    dut.prot_fault_i.value = adc_fault
    bench.pulse_after_edge("adc_cause_i", 0x21)
    await bench.clocks(3)
    assert await bench.read(model.addr("ADC_CAUSE")) == 0x21
    assert await bench.read(model.addr("FAULT")) == adc_fault
    dut.prot_fault_i.value = 0
    await RisingEdge(dut.clk)
    assert await bench.read(model.addr("ADC_CAUSE")) == 0
    dut.prot_fault_i.value = adc_fault
    bench.pulse_after_edge("adc_cause_i", 0x04)
    await bench.clocks(2)
    # a cause in the clearing clock is kept
    dut.prot_fault_i.value = 0
    bench.pulse_after_edge("adc_cause_i", 0x40)
    await bench.clocks(2)
    assert await bench.read(model.addr("ADC_CAUSE")) == 0x40

    # interrupt, registered one clock behind the status
    await bench.write(model.addr("IRQ_WARN_EN"), tag)
    await bench.write(model.addr("IRQ_FAULT_EN"), 1 << model.k("FAULT_OT_LSB"))
    assert bench.out("irq_o") == 0
    bench.pulse_after_edge("adc_warn_i", tag)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert bench.out("irq_o") == 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert bench.out("irq_o") == 1
    await RisingEdge(dut.clk)
    await bench.write(warn, tag)
    await bench.clocks(1)
    await FallingEdge(dut.clk)
    assert bench.out("irq_o") == 0
    await RisingEdge(dut.clk)
    dut.prot_fault_i.value = 1 << model.k("FAULT_OT_LSB")
    await bench.clocks(2)
    await FallingEdge(dut.clk)
    assert bench.out("irq_o") == 1
    await RisingEdge(dut.clk)
    dut.prot_fault_i.value = 1 << model.k("FAULT_OVP_LSB")
    await bench.clocks(2)
    await FallingEdge(dut.clk)
    assert bench.out("irq_o") == 0
    await bench.settle()


@cocotb.test()
async def test_live_values(dut):
    """Live samples, sign extension and the latest duty word."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    for _ in range(40):
        for name in ("adc_err_i", "adc_vout_i", "adc_vin_i", "adc_itot_i", "adc_temp_i", "adc_iph_i",
                     "ref_dac_i", "ref_value_i", "prot_run_i", "prot_pgood_i", "prot_enable_i",
                     "prot_uvlo_i", "prot_discharge_i", "phmgr_count_i", "phmgr_mask_i",
                     "prot_fault_i", "prot_phase_fault_i"):
            bench.inputs[name].value = rng.getrandbits(bench.widths[name])
        duty = rng.getrandbits(16)
        dut.pid_duty_i.value = duty
        dut.pid_vld_i.value = int(rng.random() < 0.5)
        await RisingEdge(dut.clk)
        dut.pid_vld_i.value = 0
        dut.pid_duty_i.value = rng.getrandbits(16)
        for name in ("ERR", "IOUT", "STATUS", "DUTY", "REF", "FAULT", "PHASE_FAULT"):
            await bench.read(model.addr(name))
        await bench.read(model.addr("IPH") + 4 * rng.randrange(model.phases))
    err = model.addr("ERR")
    dut.adc_err_i.value = 0x100
    await RisingEdge(dut.clk)
    assert await bench.read(err) == 0xFFFF_FF00
    dut.adc_itot_i.value = 0x1001
    assert await bench.read(model.addr("IOUT")) == 0xFFFF_F001
    await bench.settle()


@cocotb.test()
async def test_bus_reset(dut):
    """presetn in mid-transfer drops it; the first access after the reset is served."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    ctrl = model.addr("CTRL")
    vid = model.addr("VID")

    # bus reset meets the access phase of a write
    def enter_reset():
        dut.bus_rst_n.value = 0

    data, error = await bench.access(ctrl, True, 1, during_access=enter_reset)
    assert (data, error) == (0, 0)
    data, error = await bench.access(vid, True, 5)
    assert (data, error) == (0, 0)
    data, error = await bench.access(model.addr("ID"))
    assert (data, error) == (0, 0)
    data, error = await bench.access(0x3FC)
    assert (data, error) == (0, 0), "no error answer while the bus side is in reset"
    assert bench.out("regs_en_o") == 0

    # setup in reset, access phase in the first clock after it
    dut.psel.value = 1
    dut.paddr.value = ctrl
    dut.pwrite.value = 1
    dut.pwdata.value = 1
    await RisingEdge(dut.clk)
    dut.bus_rst_n.value = 1
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.pslverr.value) == 0
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    await FallingEdge(dut.clk)
    assert bench.out("regs_en_o") == 1
    await RisingEdge(dut.clk)
    assert await bench.read(vid) == model.k("VID_RESET")
    assert await bench.read(ctrl) == 1

    # a read dropped in mid-transfer, then a transfer whose setup is the first clock after reset
    data, error = await bench.access(model.addr("ID"), during_access=enter_reset)
    assert (data, error) == (0, 0)
    await bench.clocks(3)
    dut.bus_rst_n.value = 1
    assert await bench.read(model.addr("ID")) == model.k("ID_VALUE")
    await bench.settle()


@cocotb.test()
async def test_core_reset(dut):
    """Core reset in mid-traffic answers with pslverr; the first access after it is served."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    ctrl = model.addr("CTRL")
    vid = model.addr("VID")
    await bench.write(ctrl, 1)
    await bench.write(vid, 42)
    await bench.write(model.addr("COMMIT"), 1)

    # reset asserted in the access phase of a write
    def enter_reset():
        dut.rst_n.value = 0

    data, error = await bench.access(vid, True, 7, during_access=enter_reset)
    assert (data, error) == (0, 1)
    for address, write in ((ctrl, True), (model.addr("ID"), False), (vid, False), (0x3FC, False)):
        data, error = await bench.access(address, write, 1)
        assert (data, error) == (0, 1), f"{address:#05x} during core reset"
    assert bench.out("regs_en_o") == 0

    # setup in reset, access phase in the first clock after release
    dut.psel.value = 1
    dut.paddr.value = ctrl
    dut.pwrite.value = 1
    dut.pwdata.value = 1
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.pslverr.value) == 0
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    assert await bench.read(ctrl) == 1
    assert await bench.read(vid) == model.k("VID_RESET")
    assert await bench.read(model.addr("COMMIT")) == 0

    # reset asserted between clock edges in mid-traffic, then a setup in the first clock after it
    traffic = cocotb.start_soon(random_traffic(bench, 200))
    await bench.clocks(37)
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await bench.clocks(9)
    dut.rst_n.value = 1
    await traffic
    dut.rst_n.value = 0
    await bench.clocks(2)
    dut.rst_n.value = 1
    assert await bench.read(model.addr("ID")) == model.k("ID_VALUE")
    await bench.settle()


async def random_traffic(bench, transfers, commit_weight=1):
    """Transfers of every kind, back to back or with idle clocks between them."""
    model = bench.model
    rng = bench.rng
    committed = sorted(model.committed)
    live_rw = [model.addr(n) for n in ("CTRL", "IRQ_FAULT_EN", "IRQ_WARN_EN", "TLM_CTRL")]
    w1c = [model.addr(n) for n in ("WARN", "FAULT", "PHASE_FAULT")]
    readable = model.readable_addresses()
    unmapped = unmapped_addresses(model, rng, 30)
    for _ in range(transfers):
        kind = rng.choices(
            ("committed", "live_rw", "w1c", "commit", "read", "unmapped", "misaligned"),
            (8, 2, 2, commit_weight, 6, 1, 1),
        )[0]
        write = rng.random() < 0.5
        data = rng.getrandbits(32)
        if kind == "committed":
            address = rng.choice(committed)
        elif kind == "live_rw":
            address = rng.choice(live_rw)
        elif kind == "w1c":
            address = rng.choice(w1c)
        elif kind == "commit":
            address, write, data = model.addr("COMMIT"), True, 1
        elif kind == "read":
            address, write = rng.choice(readable), False
        elif kind == "unmapped":
            address = rng.choice(unmapped)
        else:
            address = rng.choice(readable) + rng.randrange(1, 4)
        await bench.access(address, write, data)
        for _ in range(rng.choice((0, 0, 0, 1, 2))):
            await RisingEdge(bench.dut.clk)


async def random_status(bench, stop):
    """Status inputs, update strobes and bank counts that change under the traffic."""
    dut = bench.dut
    rng = bench.rng
    events = ("adc_cause_i", "adc_warn_i", "prot_warn_i", "prot_tmr_err_i", "phmgr_tmr_err_i",
              "ref_tmr_err_i", "pid_state_err_i")
    levels = ("prot_run_i", "prot_pgood_i", "prot_enable_i", "prot_uvlo_i", "prot_discharge_i",
              "phmgr_count_i", "phmgr_mask_i", "prot_phase_fault_i", "adc_err_i", "adc_vout_i",
              "adc_vin_i", "adc_itot_i", "adc_temp_i", "adc_iph_i", "ref_dac_i", "ref_value_i")
    frame = rng.randrange(16)
    cycle = 0
    while not stop():
        await RisingEdge(dut.clk)
        cycle += 1
        dut.adc_upd_i.value = int((cycle + frame) % 16 == 0)
        for name in events:
            value = 0
            if rng.random() < 0.03:
                value = 1 << rng.randrange(bench.widths[name])
            bench.inputs[name].value = value
        if rng.random() < 0.1:
            name = rng.choice(levels)
            bench.inputs[name].value = rng.getrandbits(bench.widths[name])
        if rng.random() < 0.02:
            dut.prot_fault_i.value = rng.getrandbits(bench.widths["prot_fault_i"]) & rng.getrandbits(11)
        if rng.random() < 0.02:
            dut.bank_count_i.value = rng.randrange(16)
        dut.pid_vld_i.value = int(rng.random() < 0.06)
        dut.pid_duty_i.value = rng.getrandbits(16)


@cocotb.test()
async def test_random_traffic(dut):
    """Random transfers against random status, update strobes and resets, checked by the model."""
    bench = Bench(dut)
    await bench.start()
    done = False
    status = cocotb.start_soon(random_status(bench, lambda: done))
    for round_index in range(4):
        await random_traffic(bench, 500, commit_weight=2)
        await bench.write(bench.model.addr("IRQ_WARN_EN"), ones(bench.model.k("WARN_W")))
        await bench.write(bench.model.addr("IRQ_FAULT_EN"), 0x7FF)
        if round_index == 1:
            dut.bus_rst_n.value = 0
            await random_traffic(bench, 20)
            dut.bus_rst_n.value = 1
        if round_index == 2:
            dut.rst_n.value = 0
            await random_traffic(bench, 20)
            dut.rst_n.value = 1
    done = True
    await status
    await bench.settle()
    assert bench.reads_checked > 500


@cocotb.test()
async def test_upsets(dut):
    """A single TMR copy upset is outvoted and flagged in WARN.TMR.

    A shadow upset while a write waits is in test_dr28_shadow_upset_refuses_commit."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model

    # one copy of the enable flag flips: the vote holds and WARN.TMR sets
    for copy in ("u_copy0", "u_copy1", "u_copy2"):
        getattr(dut.u_en, copy).q.value = 1
        bench.tmr_upset = True
        await RisingEdge(dut.clk)
        assert bench.out("regs_en_o") == 0
        assert await bench.read(model.addr("WARN")) == 1 << model.k("WARN_TMR_LSB")
        await bench.write(model.addr("WARN"), 0xFFFF_FFFF)

    # one copy of the pending flag flips: no commit starts
    dut.u_pending.u_copy1.q.value = 1
    bench.tmr_upset = True
    await RisingEdge(dut.clk)
    await bench.update()
    await FallingEdge(dut.clk)
    assert bench.out("regs_commit_o") == 0
    await bench.settle()


# handles of the storage behind a set word

def word_scope(dut, model, key):
    number = model.set_of[key]
    if number == 0:
        return dut.u_cfg.g_global[sorted(model.global_words).index(key)]
    return dut.u_cfg.g_set[number - 1].g_word[model.sets[number].index(key)]


def copy_handle(dut, model, key, copy):
    word = word_scope(dut, model, key).u_word
    return (word.u_copy_a if copy == "a" else word.u_copy_b).q


def signature_handle(dut, number):
    return dut.u_cfg.u_sig.g_set[number].u_sig.q


def word_mask(model, key):
    if isinstance(key, tuple):
        scoef = ones(model.k("SCOEF_W"))
        return scoef | (scoef << 16)
    return model.committed[key][1]


def flip(model, key, value, rng):
    bits = [bit for bit in range(32) if word_mask(model, key) >> bit & 1]
    return value ^ (1 << rng.choice(bits))


def copy_keys(model):
    """Every word that has a mask, in pass order."""
    return [key for key in model.pass_words if word_mask(model, key)]


async def wait_for(bench, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(bench.dut.clk)
    raise AssertionError(f"{what} not seen within {limit} clocks")


async def frames_until(bench, condition, limit, what):
    """Updates every 16 clocks until the condition holds."""
    for _ in range(limit):
        if condition():
            return
        await bench.frame()
    raise AssertionError(f"{what} not seen within {limit} frames")


def pass_frames(model):
    """Frames that cover two passes: an upset in a word that the walk has just read is found at
    the end of the next pass of its set."""
    return (2 * len(model.pass_words) + 8) // 16 + 2


@cocotb.test()
async def test_scrub_single_copy(dut):
    """An upset in one copy of any word of any set is rewritten from the other copy and counted,
    and the applied registers keep their values meanwhile."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    await bench.write(model.addr("IRQ_WARN_EN"), 1 << model.k("WARN_SCRUB_LSB"))
    applied_vid = bench.out("cfg_vid_o")
    by_set = [[key for key in words if word_mask(model, key)] for words in model.sets]
    rounds = max(len(words) for words in by_set)
    checked = 0
    for round_index in range(rounds):
        targets = []
        for number, words in enumerate(by_set):
            if round_index >= len(words):
                continue
            key = words[round_index]
            copy = "a" if (round_index + number) % 2 == 0 else "b"
            old = (model.copy_a if copy == "a" else model.copy_b)[key]
            value = flip(model, key, old, rng)
            bench.deposits.append(
                (copy_handle(dut, model, key, copy), value,
                 lambda key=key, copy=copy, value=value: model.upset_copy(key, copy, value)))
            targets.append(key)
        before = model.repairs
        await frames_until(bench, lambda: model.repairs - before >= len(targets), pass_frames(model),
                           f"repair of round {round_index}")
        await bench.clocks(4)
        assert model.repairs - before == len(targets), "a repair was counted twice"
        for key in targets:
            handle_a = int(copy_handle(dut, model, key, "a").value)
            handle_b = int(copy_handle(dut, model, key, "b").value)
            assert handle_a == handle_b == model.copy_a[key], f"{key} not repaired"
            checked += 1
    assert checked == len(copy_keys(model))
    assert bench.out("cfg_vid_o") == applied_vid
    assert await bench.read(model.addr("WARN")) & (1 << model.k("WARN_SCRUB_LSB"))
    assert bench.out("irq_o") == 1
    await bench.settle()


@cocotb.test()
async def test_scrub_signature(dut):
    """An upset in a stored signature is rewritten, one repair per set; a second pass finds
    nothing."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    # committed values different from reset
    for address in rng.sample(sorted(model.committed), 30):
        await bench.write(address, rng.getrandbits(32))
    await bench.write(model.addr("COMMIT"), 1)
    await bench.frame()
    for number in range(len(model.sets)):
        assert int(signature_handle(dut, number).value) == model.sig[number], f"signature of set {number}"
    before = model.repairs
    for number in range(len(model.sets)):
        value = model.sig[number] ^ (1 << rng.randrange(32))
        bench.deposits.append((signature_handle(dut, number), value,
                               lambda number=number, value=value: model.upset_signature(number, value)))
    await frames_until(bench, lambda: model.repairs - before >= len(model.sets), pass_frames(model),
                       "signature rewrites")
    await bench.frame()
    for number in range(len(model.sets)):
        assert int(signature_handle(dut, number).value) == model.sig[number]
    before = model.repairs
    await bench.clocks(2 * len(model.pass_words))
    assert model.repairs == before, "a clean pass counted a repair"
    await bench.settle()


@cocotb.test()
async def test_scrub_fault(dut):
    """Both copies upset differently raise the configuration fault every pass and rewrite
    nothing; equal upsets in both copies rewrite the signature; a commit restores the set."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    keys = copy_keys(model)
    key = rng.choice([k for k in keys if model.set_of[k] == 0 and bin(word_mask(model, k)).count("1") > 1])
    good = model.copy_a[key]
    bits = [bit for bit in range(32) if word_mask(model, key) >> bit & 1]
    bit_a, bit_b = rng.sample(bits, 2)
    bench.deposits.append((copy_handle(dut, model, key, "a"), good ^ (1 << bit_a),
                           lambda: model.upset_copy(key, "a", good ^ (1 << bit_a))))
    bench.deposits.append((copy_handle(dut, model, key, "b"), good ^ (1 << bit_b),
                           lambda: model.upset_copy(key, "b", good ^ (1 << bit_b))))
    # a bank word with the same upset in both copies
    other = rng.choice([k for k in keys if model.set_of[k] == 5])
    same = flip(model, other, model.copy_a[other], rng)
    bench.deposits.append((copy_handle(dut, model, other, "a"), same,
                           lambda: model.upset_copy(other, "a", same)))
    bench.deposits.append((copy_handle(dut, model, other, "b"), same,
                           lambda: model.upset_copy(other, "b", same)))
    before_repairs = model.repairs
    await frames_until(bench, lambda: model.faults >= 2, 2 * pass_frames(model), "two fault pulses")
    assert model.repairs - before_repairs == 1, "only the signature of the bank set is rewritten"
    assert int(copy_handle(dut, model, key, "a").value) != int(copy_handle(dut, model, key, "b").value)

    # the clean shadow word kept the good value, so a commit restores the global set
    assert await bench.read(key) == good
    await bench.write(model.addr("COMMIT"), 1)
    await bench.frame()
    faults = model.faults
    await bench.clocks(2 * len(model.pass_words))
    assert model.faults == faults, "the fault stayed after the commit"
    assert int(copy_handle(dut, model, key, "a").value) == good
    await bench.settle()


@cocotb.test()
async def test_commit_restarts_pass(dut):
    """A landing restarts the pass, overwrites an upset that the walk had not reached, and wins
    over a rewrite at its own edge."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    last_set = model.sets[-1]
    key = rng.choice([k for k in last_set if word_mask(model, k)])
    await wait_for(bench, lambda: model.walk == 2, 2 * len(model.pass_words), "start of a pass")
    value = flip(model, key, model.copy_b[key], rng)
    bench.deposits.append((copy_handle(dut, model, key, "b"), value,
                           lambda: model.upset_copy(key, "b", value)))
    await bench.write(model.addr("COMMIT"), 1)
    before = model.repairs
    await bench.update()
    await bench.clocks(2)
    assert model.walk < 5, "the landing did not restart the pass"
    await bench.clocks(len(model.pass_words) + 8)
    assert model.repairs == before, "the landing did not restore the upset copy"
    assert int(copy_handle(dut, model, key, "b").value) == model.copy_a[key]

    # landing at the edge of a rewrite
    target = rng.choice([k for k in model.sets[0] if word_mask(model, k)])
    value = flip(model, target, model.copy_a[target], rng)
    await bench.deposit(copy_handle(dut, model, target, "a"), value,
                        lambda: model.upset_copy(target, "a", value))
    await bench.write(model.addr("COMMIT"), 1)
    before = model.repairs
    await wait_for(bench, lambda: model.decision is not None and model.decision[0] in ("a", "b", "sig"),
                   2 * len(model.pass_words), "a rewrite")
    dut.adc_upd_i.value = 1
    await RisingEdge(dut.clk)
    dut.adc_upd_i.value = 0
    await bench.clocks(2)
    assert model.repairs == before, "a rewrite at the landing edge was counted"
    assert model.pending == 0
    assert int(copy_handle(dut, model, target, "a").value) == int(copy_handle(dut, model, target, "b").value)
    await bench.settle()


@cocotb.test()
async def test_applied_keeps_value(dut):
    """An applied word whose copies differ keeps its value at edge 0 until the scrubber has
    rewritten the bad copy."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    vid = model.addr("VID")
    kp0 = model.addr("BANK_BASE") + model.k("BANK_KP_OFS")
    await bench.write(vid, 1111)
    await bench.write(kp0, 4321)
    await bench.write(model.addr("COMMIT"), 1)
    await bench.frame()
    await bench.frame()
    assert bench.out("cfg_vid_o") == 1111 and bench.out("cfg_kp_o") == 4321
    await wait_for(bench, lambda: model.walk == 50, 2 * len(model.pass_words), "the walk past the global set")
    await bench.deposit(copy_handle(dut, model, vid, "a"), 1112, lambda: model.upset_copy(vid, "a", 1112))
    await bench.deposit(copy_handle(dut, model, kp0, "b"), 4320, lambda: model.upset_copy(kp0, "b", 4320))
    for _ in range(4):
        await bench.frame()
        assert bench.out("cfg_vid_o") == 1111, "the applied word took a copy that differs"
        assert bench.out("cfg_kp_o") == 4321
    before = model.repairs
    await frames_until(bench, lambda: model.repairs - before >= 2, pass_frames(model), "both rewrites")
    await bench.frame()
    assert bench.out("cfg_vid_o") == 1111 and bench.out("cfg_kp_o") == 4321
    assert model.copy_a[vid] == model.copy_b[vid] == 1111
    await bench.settle()


@cocotb.test()
async def test_override_holds_commit(dut):
    """While tre_active is high at edge 0 a pending commit waits and lands at the first edge 0
    with it low, while a bank change still reaches the applied bank words."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    base = model.addr("BANK_BASE")
    stride = model.k("BANK_STRIDE")
    for bank in range(4):
        await bench.write(base + stride * bank + model.k("BANK_KP_OFS"), 100 + bank)
    await bench.write(model.addr("COMMIT"), 1)
    dut.bank_count_i.value = 1
    await bench.frame()
    await bench.frame()
    assert bench.out("cfg_kp_o") == 100
    await bench.write(model.addr("VID"), 700)
    await bench.write(base + model.k("BANK_KP_OFS"), 200)
    dut.tre_active_i.value = 1
    await bench.write(model.addr("COMMIT"), 1)
    dut.bank_count_i.value = 4
    for _ in range(5):
        await bench.frame()
        assert await bench.read(model.addr("COMMIT")) == 1, "the commit landed during the override"
        assert await bench.read(model.addr("STATUS")) & (1 << model.k("STATUS_OVERRIDE_LSB"))
    assert bench.out("cfg_kp_o") == 103, "the bank change waited for the end of the override"
    dut.tre_active_i.value = 0
    await bench.update()
    await FallingEdge(dut.clk)
    assert model.pending == 0, "the commit did not land at the first edge 0 after the override"
    assert bench.out("cfg_vid_o") != 700
    await RisingEdge(dut.clk)
    await bench.clocks(15)
    await bench.frame()
    assert bench.out("cfg_vid_o") == 700
    await bench.settle()


@cocotb.test()
async def test_recompute(dut):
    """regs_recompute rises at edge 2 before an edge 0 that changes the set or after a landing,
    with the next values of KP, IMAX, IMIN and the shadow pair of KP."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    base = model.addr("BANK_BASE")
    stride = model.k("BANK_STRIDE")
    kp = {}
    for bank in range(model.k("BANK_SETS")):
        kp[bank] = rng.getrandbits(18)
        await bench.write(base + stride * bank + model.k("BANK_KP_OFS"), kp[bank])
        await bench.write(base + stride * bank + model.k("BANK_IMAX_OFS"), 5000 + bank)
        await bench.write(base + stride * bank + model.k("BANK_IMIN_OFS"), 0x3FFFF - bank)
    await bench.write(model.addr("COMMIT"), 1)
    dut.bank_count_i.value = 1
    await bench.frame()
    await bench.frame()
    await bench.frame()
    seen = []
    for count in (1, 3, 3, 6, 6, 6):
        dut.bank_count_i.value = count
        await bench.update()
        flags = []
        for _ in range(15):
            await FallingEdge(dut.clk)
            flags.append(bench.out("regs_recompute_o"))
            await RisingEdge(dut.clk)
        changed = any(flags)
        seen.append(changed)
        if changed:
            assert flags[:2] == [0, 0] and all(flags[2:]), f"recompute timing {flags}"
            bank = count - 1
            assert bench.out("cfg_next_kp_o") == kp[bank]
            assert bench.out("cfg_next_imax_o") == 5000 + bank
            assert bench.out("cfg_next_imin_o") == 0x3FFFF - bank
            pair = shadow_word(kp[bank]) if PARAMS["HAS_RPR"] else 0
            assert bench.out("cfg_next_skp_lo_o") == pair & 0x3FF
            assert bench.out("cfg_next_skp_up_o") == pair >> 16
    assert seen == [False, True, False, True, False, False], seen
    # a landing with the set unchanged
    await bench.write(base + stride * 5 + model.k("BANK_KP_OFS"), 77)
    await bench.write(model.addr("COMMIT"), 1)
    await bench.update()
    await bench.clocks(3)
    await FallingEdge(dut.clk)
    assert bench.out("regs_recompute_o") == 1 and bench.out("cfg_next_kp_o") == 77
    await RisingEdge(dut.clk)
    await bench.clocks(12)
    await bench.update()
    await FallingEdge(dut.clk)
    assert bench.out("cfg_kp_o") == 77
    await bench.settle()


@cocotb.test()
async def test_telemetry_port(dut):
    """Telemetry reads pass tlm_rdata, the clear bit pulses, and the live status sources read back."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    for address in sorted(model.tlm_words):
        value = rng.getrandbits(32)
        dut.tlm_rdata_i.value = value
        assert await bench.read(address) == value, f"{address:#05x}"
    dut.tlm_rdata_i.value = 0xDEAD_BEEF
    assert await bench.read(model.addr("TLM_CTRL")) == model.k("TLM_CTRL_RESET")
    clear = 1 << model.k("TLM_CTRL_CLEAR_LSB")
    await bench.write(model.addr("TLM_CTRL"), clear | 5)
    await FallingEdge(dut.clk)
    assert bench.out("regs_tlm_clear_o") == 1 and bench.out("cfg_tlm_window_o") == 5
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert bench.out("regs_tlm_clear_o") == 0
    await RisingEdge(dut.clk)
    await bench.write(model.addr("TLM_CTRL"), 6)
    await FallingEdge(dut.clk)
    assert bench.out("regs_tlm_clear_o") == 0
    await RisingEdge(dut.clk)

    dut.prot_hiccup_count_i.value = 11
    dut.rpr_lock_i.value = 1
    dut.tre_active_i.value = 1
    assert await bench.read(model.addr("HICCUP_COUNT")) == 11
    status = await bench.read(model.addr("STATUS"))
    assert status & (1 << model.k("STATUS_LOCK_LSB")) and status & (1 << model.k("STATUS_OVERRIDE_LSB"))
    dut.rpr_lock_i.value = 0
    dut.tre_active_i.value = 0
    sources = {
        "rpr_violation_i": "VIOLATION", "rpr_reject_i": "REJECT", "rpr_rollback_evt_i": "ROLLBACK",
        "tre_warn_i": "TRANSIENT", "rpr_tmr_err_i": "TMR",
    }
    for name, bit in sources.items():
        await bench.write(model.addr("WARN"), 0xFFFF_FFFF)
        bench.pulse_after_edge(name, 1)
        await bench.clocks(2)
        assert await bench.read(model.addr("WARN")) == 1 << model.k(f"WARN_{bit}_LSB"), name
    await bench.write(model.addr("WARN"), 0xFFFF_FFFF)
    bench.pulse_after_edge("prot_warn_i", 4)
    await bench.clocks(2)
    assert await bench.read(model.addr("WARN")) == 1 << model.k("WARN_HICCUP_LSB")
    await bench.settle()


@cocotb.test()
async def test_shadow_refresh_deposit(dut):
    """An upset deposited into a clean shadow word is refreshed from copy A at the next edge."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    keys = [k for k in copy_keys(model) if not isinstance(k, tuple)]
    for key in rng.sample(keys, 12):
        value = flip(model, key, model.shadow[key], rng)
        shadow = word_scope(dut, model, key).u_word.g_shadow.shadow_q
        await bench.deposit(shadow, value, lambda key=key, value=value: model.upset_shadow(key, value))
        await FallingEdge(dut.clk)
        assert int(shadow.value) == model.copy_a[key], f"{key:#05x} not refreshed in one clock"
        await RisingEdge(dut.clk)
        assert await bench.read(key) == model.copy_a[key]
    await bench.settle()


@cocotb.test()
async def test_applied_limit_deposit(dut):
    """An upset deposited into an applied limit register (UV, OT, UVLO) lasts one update."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    cases = (("UV", "cfg_uv_limit_o", 0x000), ("OT", "cfg_ot_limit_o", 0x001), ("UVLO", "cfg_uvlo_off_o", 0x3FF))
    for register, port, upset in cases:
        address = model.addr(register)
        index = sorted(model.global_words).index(address)
        handle = dut.u_cfg.g_global[index].g_single.single_q
        good = model.applied_global[address]
        value = (good & ~ones(12)) | upset
        await bench.update()
        await bench.deposit(handle, value, lambda address=address, value=value: model.upset_applied(address, value))
        await FallingEdge(dut.clk)
        assert bench.out(port) == upset & ones(len(bench.outputs[port])), f"{register} deposit not seen"
        await RisingEdge(dut.clk)
        await bench.clocks(12)
        assert bench.out(port) == upset & ones(len(bench.outputs[port]))
        await bench.update()
        await FallingEdge(dut.clk)
        assert model.applied_global[address] == good
        assert bench.out(port) == (good >> 0) & ones(len(bench.outputs[port])), f"{register} not reloaded"
        await RisingEdge(dut.clk)
        await bench.clocks(14)
    await bench.settle()


@cocotb.test()
async def test_voted_applied_deposit(dut):
    """DR-23, DR-38: every stored bit of one copy of a triplicated applied word
    (OV, OCP, OCP_PHASE, ADC_CFG, OV_END, PHASE_CFG) flipped in the clock after
    edge 0 never reaches the
    outputs, which the monitor compares with the model in every clock. The copy
    is rewritten at the next edge and WARN.TMR sets."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    warn = model.addr("WARN")
    tmr = 1 << model.k("WARN_TMR_LSB")

    def flag_upset():
        bench.tmr_upset = True

    for register in ("OV", "OCP", "OCP_PHASE", "ADC_CFG", "OV_END", "PHASE_CFG"):
        index = sorted(model.global_words).index(model.addr(register))
        voted = dut.u_cfg.g_global[index].g_voted.u_applied
        for copy in ("u_copy0", "u_copy1", "u_copy2"):
            handle = getattr(voted, copy).q
            good = int(handle.value)
            await bench.update()
            await bench.deposit(handle, good ^ ones(len(handle)), flag_upset)
            await FallingEdge(dut.clk)
            assert int(handle.value) == good, f"{register} {copy} not rewritten at the next edge"
            await RisingEdge(dut.clk)
            await bench.clocks(12)
            assert await bench.read(warn) == tmr, f"{register} {copy}: WARN.TMR not set"
            await bench.write(warn, 0xFFFF_FFFF)
    await bench.settle()


def cfg_err(model):
    return 1 << model.k("WARN_CFG_ERR_LSB")


async def commit_and_land(bench):
    """COMMIT, then two update boundaries: the landing edge and the edge that applies it."""
    await bench.write(bench.model.addr("COMMIT"), 1)
    await bench.frame()
    await bench.frame()


@cocotb.test()
async def test_dr28_shadow_upset_refuses_commit(dut):
    """DR-28: an upset in a shadow word, or in its parity bit, while a write waits
    for its commit is not committed. The landing edge refuses the commit,
    COMMIT.PENDING clears, WARN.CFG_ERR sets, no copy or signature changes, the
    shadow writes are discarded, and no scrub repair follows."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    vid = model.addr("VID")
    uv = model.addr("UV")
    kp3 = model.addr("BANK_BASE") + 3 * model.k("BANK_STRIDE") + model.k("BANK_KP_OFS")
    warn = model.addr("WARN")
    await bench.write(model.addr("IRQ_WARN_EN"), cfg_err(model))

    for target, field in ((uv, "shadow"), (kp3, "shadow"), (uv, "parity")):
        sig_before = [int(signature_handle(dut, number).value) for number in range(len(model.sets))]
        a_before = dict(model.copy_a)
        repairs_before = model.repairs
        vid_before = bench.out("cfg_vid_o")
        uv_before = bench.out("cfg_uv_limit_o")

        # a waiting write, then the upset in another word
        await bench.write(vid, vid_before ^ 0x155)
        scope = word_scope(dut, model, target).u_word.g_shadow
        if field == "shadow":
            flipped = model.shadow[target] ^ (1 << 11)
            await bench.deposit(scope.shadow_q, flipped, lambda t=target, v=flipped: model.upset_shadow(t, v))
        else:
            good = int(scope.parity_q.value)
            await bench.deposit(scope.parity_q, good ^ 1, lambda t=target: model.upset_parity(t))
        await bench.write(model.addr("COMMIT"), 1)
        await bench.update()
        await FallingEdge(dut.clk)
        assert bench.out("regs_commit_o") == 0, f"{field} upset of {target:#05x}: the commit landed"
        await RisingEdge(dut.clk)
        assert await bench.read(model.addr("COMMIT")) == 0, "COMMIT.PENDING stayed set"
        assert await bench.read(warn) & cfg_err(model), "WARN.CFG_ERR not set"
        assert bench.out("irq_o") == 1
        # the shadow set reads the active set again, the writes are gone
        assert await bench.read(vid) == vid_before
        assert await bench.read(target) == a_before[target]
        await bench.frame()
        await bench.frame()
        assert bench.out("cfg_vid_o") == vid_before and bench.out("cfg_uv_limit_o") == uv_before
        assert model.copy_a == a_before and model.copy_b == a_before
        assert [int(signature_handle(dut, number).value) for number in range(len(model.sets))] == sig_before
        for _ in range(pass_frames(model)):
            await bench.frame()
        assert model.repairs == repairs_before, "a scrub repair followed the refused commit"
        await bench.write(warn, 0xFFFF_FFFF)

    # the same write commits once it is made again
    await bench.write(vid, 1357)
    await commit_and_land(bench)
    assert bench.out("cfg_vid_o") == 1357
    assert not await bench.read(warn) & cfg_err(model)
    await bench.settle()


@cocotb.test()
async def test_min_times_refuse_commit(dut):
    """A commit whose MIN_ON + MIN_OFF exceed the period, each as the PWM acts on it
    (period below 32 as 32, a minimum time of 0 as 1), is refused at its landing
    edge. A sum equal to the period lands."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    period_addr = model.addr("PWM_PERIOD")
    min_addr = model.addr("PWM_MIN")
    on_lsb = model.k("PWM_MIN_MIN_ON_LSB")
    off_lsb = model.k("PWM_MIN_MIN_OFF_LSB")
    warn = model.addr("WARN")
    cases = (
        (416, 200, 217, False),
        (416, 200, 216, True),
        (416, 255, 255, False),
        (100, 0, 99, True),
        (100, 1, 99, True),
        (100, 2, 99, False),
        (10, 16, 17, False),
        (10, 16, 16, True),
        (0, 0, 31, True),
        (0, 0, 32, False),
    )
    for period, on, off, lands in cases:
        applied_period = bench.out("cfg_period_o")
        await bench.write(period_addr, period)
        await bench.write(min_addr, (on << on_lsb) | (off << off_lsb))
        await bench.write(model.addr("COMMIT"), 1)
        await bench.update()
        await FallingEdge(dut.clk)
        landed = bench.out("regs_commit_o") == 1
        await RisingEdge(dut.clk)
        assert landed == lands, f"period {period}, MIN_ON {on}, MIN_OFF {off}: landed {landed}"
        flag = bool(await bench.read(warn) & cfg_err(model))
        assert flag == (not lands), f"period {period}, MIN_ON {on}, MIN_OFF {off}: WARN.CFG_ERR {flag}"
        assert await bench.read(model.addr("COMMIT")) == 0
        await bench.clocks(8)
        await bench.frame()
        if lands:
            assert bench.out("cfg_period_o") == period
            assert bench.out("cfg_min_on_o") == on and bench.out("cfg_min_off_o") == off
        else:
            assert bench.out("cfg_period_o") == applied_period
            period_mask = (1 << model.k("COARSE_W")) - 1
            assert await bench.read(period_addr) & period_mask == applied_period, "the refused writes were kept"
        await bench.write(warn, 0xFFFF_FFFF)
    await bench.settle()


@cocotb.test()
async def test_state_warning(dut):
    """A pulse on pid_state_err_i sets WARN.STATE at the next edge and raises irq_o when enabled."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    state = 1 << model.k("WARN_STATE_LSB")
    await bench.write(model.addr("IRQ_WARN_EN"), state)
    assert await bench.read(model.addr("IRQ_WARN_EN")) == state
    bench.pulse_after_edge("pid_state_err_i", 1)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert bench.out("irq_o") == 0
    await RisingEdge(dut.clk)
    assert await bench.read(model.addr("WARN")) == state
    assert bench.out("irq_o") == 1
    await bench.write(model.addr("WARN"), state)
    await bench.clocks(2)
    assert await bench.read(model.addr("WARN")) == 0
    assert bench.out("irq_o") == 0
    await bench.settle()


@cocotb.test()
async def test_dr26_bank_switch_waits_for_repair(dut):
    """DR-26 and DR-49: a bank switch to a set with one bad copy keeps every applied
    bank word, the derived pairs included, on the old set until the scrubber has
    repaired the new one, and regs_bank_hold is high from each edge 2 that puts
    the switch off. The switch then comes with regs_recompute and with
    regs_bank_hold low, and the main words and the pairs come from one set at
    every update. A bad copy in the set already applied raises no hold."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    base = model.addr("BANK_BASE")
    stride = model.k("BANK_STRIDE")
    kp_ofs = model.k("BANK_KP_OFS")
    ki_ofs = model.k("BANK_KI_OFS")
    old = {"KP": 3000, "KI": 5000}
    new = {"KP": 9000, "KI": 7000}
    for bank, values in ((0, old), (1, new)):
        await bench.write(base + stride * bank + kp_ofs, values["KP"])
        await bench.write(base + stride * bank + ki_ofs, values["KI"])
    dut.bank_count_i.value = 1
    await commit_and_land(bench)
    await bench.frame()
    assert bench.out("cfg_kp_o") == old["KP"]

    # one copy of KI of bank 1 differs, then the count moves to two phases
    ki1 = base + stride + ki_ofs
    await bench.deposit(copy_handle(dut, model, ki1, "b"), new["KI"] ^ 0x40, lambda: model.upset_copy(ki1, "b", new["KI"] ^ 0x40))
    dut.bank_count_i.value = 2
    held = 0
    switched = None
    for frame in range(pass_frames(model) + 2):
        flags = []
        holds = []
        await bench.update()
        for _ in range(15):
            await FallingEdge(dut.clk)
            flags.append(bench.out("regs_recompute_o"))
            holds.append(bench.out("regs_bank_hold_o"))
            await RisingEdge(dut.clk)
        kp = bench.out("cfg_kp_o")
        ki = bench.out("cfg_ki_o")
        # edge 2 is the second rising edge after the update strobe
        assert len(set(holds[2:])) == 1, f"frame {frame}: regs_bank_hold moved away from edge 2: {holds}"
        if PARAMS["HAS_RPR"]:
            pair = shadow_word(kp)
            assert bench.out("cfg_skp_lo_o") == pair & 0x3FF and bench.out("cfg_skp_up_o") == pair >> 16, \
                "the shadow pair and the main word come from different sets"
            pair = shadow_word(ki)
            assert bench.out("cfg_ski_lo_o") == pair & 0x3FF and bench.out("cfg_ski_up_o") == pair >> 16
        # the scrubber restarts at the put-off set, so the repair can come within the frame
        if holds[-1]:
            assert switched is None, f"frame {frame}: regs_bank_hold high after the switch"
            assert (kp, ki) == (old["KP"], old["KI"]), f"frame {frame}: switched to a set with a bad copy"
            assert not any(flags)
            held += 1
        elif switched is None and any(flags):
            switched = frame
            assert bench.out("cfg_next_kp_o") == new["KP"]
            assert holds[-1] == 0, f"frame {frame}: regs_bank_hold high at the switch"
        if switched is not None and frame > switched:
            assert (kp, ki) == (new["KP"], new["KI"])
            assert holds[-1] == 0
    assert held >= 1, "the bad copy was repaired before the switch was tried"
    assert switched is not None, "no switch with regs_recompute after the repair"

    # a bad copy in the applied set itself puts off no switch
    await bench.deposit(copy_handle(dut, model, ki1, "b"), new["KI"] ^ 0x80, lambda: model.upset_copy(ki1, "b", new["KI"] ^ 0x80))
    for _ in range(3):
        await bench.frame()
        assert bench.out("regs_bank_hold_o") == 0, "regs_bank_hold high with the applied set selected"
        assert (bench.out("cfg_kp_o"), bench.out("cfg_ki_o")) == (new["KP"], new["KI"])
    await bench.settle()


@cocotb.test()
async def test_put_off_switch_restarts_scrub(dut):
    """A switch put off by a bad copy restarts the scrub pass at the selected set.
    Copy B of KP of the new bank is upset just after the pass has read it, so the
    pass alone would find it only one pass later. From "Applied registers" and
    "Scrub": the rewrite comes 14 + 3 clocks (minimal build 9 + 3) after the edge
    2 that puts the switch off, and the switch is made at the first edge 2 that
    comes one clock or more after the rewrite. Update spacings of 16, of the
    rewrite time plus one and of 9 clocks are run."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    base = model.addr("BANK_BASE")
    stride = model.k("BANK_STRIDE")
    kp_ofs = model.k("BANK_KP_OFS")
    set_words = 14 if PARAMS["HAS_RPR"] else 9
    rewrite = set_words + 3
    kp = {bank: 2000 + 1000 * bank for bank in range(3)}
    for bank, value in kp.items():
        await bench.write(base + stride * bank + kp_ofs, value)
    dut.bank_count_i.value = 1
    await commit_and_land(bench)
    await bench.frame()

    for bank, spacing in ((1, 16), (2, rewrite + 1), (0, 9)):
        address = base + stride * bank + kp_ofs
        first = model.pass_words.index(address)
        await wait_for(bench, lambda: int(dut.u_scrub.index_q.value) == first + 1, 2 * len(model.pass_words),
                       f"the scrub read of bank {bank}")
        await bench.deposit(copy_handle(dut, model, address, "b"), kp[bank] ^ 0x10,
                            lambda: model.upset_copy(address, "b", kp[bank] ^ 0x10))
        dut.bank_count_i.value = bank + 1
        await bench.update()
        await bench.clocks(2)
        await FallingEdge(dut.clk)
        assert bench.out("regs_bank_hold_o") == 1, f"bank {bank}: the switch was not put off"

        # updates at the given spacing, counted in clocks from the put-off edge 2
        repaired = None
        switched = None
        for clock in range(1, 4 * spacing + 1):
            # the strobe for the next edge is driven after this one, as the monitor reads it
            await RisingEdge(dut.clk)
            dut.adc_upd_i.value = int((clock + 1) % spacing == spacing - 2)
            await FallingEdge(dut.clk)
            # the repair pulse is high in the clock that ends with the rewrite edge
            if bench.out("regs_scrub_repair_o") and repaired is None:
                repaired = clock + 1
            if clock % spacing == 0 and switched is None:
                if bench.out("regs_recompute_o"):
                    switched = clock
                    assert bench.out("regs_bank_hold_o") == 0
                else:
                    assert bench.out("regs_bank_hold_o") == 1, f"bank {bank}: hold low without a switch"
        dut.adc_upd_i.value = 0
        expected = -(-(rewrite + 1) // spacing) * spacing
        assert repaired == rewrite, f"bank {bank}: rewrite {repaired} clocks after the put-off edge 2, not {rewrite}"
        assert switched == expected, f"bank {bank}, spacing {spacing}: switch at {switched} clocks, not {expected}"
        assert bench.out("cfg_kp_o") == kp[bank], f"the switch to bank {bank} did not land"
        await bench.frame()
    await bench.settle()


SHARED_GLOBAL = (("DUTY_LIMIT", (31, 15)), ("FF", (9, 10)), ("INTEG_START", (17, 16)))
SHARED_BANK = (("IMAX", 5, (17, 16)), ("IMIN", 6, (17, 16)), ("UMAX", 7, (15, 14)), ("UMIN", 8, (15, 14)))


@cocotb.test()
async def test_shared_words_voted(dut):
    """DR-25: the applied words that the main compensator and the shadow channels both
    read (DUTY_LIMIT, FF, INTEG_START, and IMAX, IMIN, UMAX, UMIN in the applied and
    next bank registers) and the bank-select state hold three copies. A deposit into
    the sign bit or a high bit of one copy never reaches the outputs, which the monitor
    compares with the model in every clock, and sets WARN.TMR."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    warn = model.addr("WARN")
    tmr = 1 << model.k("WARN_TMR_LSB")
    await bench.write(model.addr("INTEG_START"), 0x2_0123)
    await bench.write(model.addr("BANK_BASE") + model.k("BANK_IMIN_OFS"), 0x3_F000)
    await commit_and_land(bench)

    def flag_upset():
        bench.tmr_upset = True

    handles = []
    for register, bits in SHARED_GLOBAL:
        index = sorted(model.global_words).index(model.addr(register))
        handles.append((register, dut.u_cfg.g_global[index].g_voted.u_applied, bits))
    for register, word, bits in SHARED_BANK:
        scope = dut.u_cfg.g_applied[word].g_voted
        handles.append((f"{register} applied", scope.u_applied, bits))
        handles.append((f"{register} next", scope.u_next, bits))
    handles.append(("bank state", dut.u_cfg.u_bank_state, tuple(range(4, 16))))
    for name, voted, bits in handles:
        for bit in bits:
            copy = ("u_copy0", "u_copy1", "u_copy2")[bit % 3]
            handle = getattr(voted, copy).q
            await bench.clocks(bench.rng.randrange(16))
            good = int(handle.value)
            await bench.deposit(handle, good ^ (1 << bit), flag_upset)
            await FallingEdge(dut.clk)
            assert int(handle.value) == good, f"{name} {copy} bit {bit} not rewritten at the next edge"
            await RisingEdge(dut.clk)
            assert await bench.read(warn) == tmr, f"{name} {copy} bit {bit}: WARN.TMR not set"
            await bench.write(warn, 0xFFFF_FFFF)
    await bench.settle()


@cocotb.test()
async def test_refused_commit_with_bank_change(dut):
    """A refused commit and a bank change on one update: the switch goes ahead, with
    regs_recompute, from the unchanged active set."""
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    base = model.addr("BANK_BASE")
    stride = model.k("BANK_STRIDE")
    kp_ofs = model.k("BANK_KP_OFS")
    await bench.write(base + 2 * stride + kp_ofs, 6000)
    dut.bank_count_i.value = 1
    await commit_and_land(bench)
    assert bench.out("cfg_kp_o") == model.k("BANK0_KP_RESET")

    # a min-time error with a waiting write to the same bank, and a count of three
    await bench.write(base + 2 * stride + kp_ofs, 1234)
    await bench.write(model.addr("PWM_MIN"), (200 << model.k("PWM_MIN_MIN_OFF_LSB")) | 220)
    await bench.write(model.addr("COMMIT"), 1)
    dut.bank_count_i.value = 3
    await bench.update()
    await FallingEdge(dut.clk)
    assert bench.out("regs_commit_o") == 0
    await RisingEdge(dut.clk)
    flags = []
    for _ in range(14):
        await FallingEdge(dut.clk)
        flags.append(bench.out("regs_recompute_o"))
        await RisingEdge(dut.clk)
    assert any(flags) and bench.out("cfg_next_kp_o") == 6000
    await bench.update()
    await FallingEdge(dut.clk)
    assert bench.out("cfg_kp_o") == 6000, "the switch did not take the unchanged active set"
    await RisingEdge(dut.clk)
    assert await bench.read(model.addr("WARN")) & cfg_err(model)
    assert await bench.read(base + 2 * stride + kp_ofs) == 6000
    await bench.settle()
