import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

# set from the unit's ports when a bench starts
PHASES = 8

# run states and reference ramp modes
RUN_OFF = 0
RUN_SOFT_START = 1
RUN_REGULATE = 2
RUN_SOFT_STOP = 3
RUN_HICCUP = 4
RUN_FAULT = 5
RUNNING = (RUN_SOFT_START, RUN_REGULATE, RUN_SOFT_STOP)

RAMP_ZERO = 0
RAMP_START = 1
RAMP_TRACK = 2
RAMP_STOP = 3
RAMP_OF_STATE = {RUN_SOFT_START: RAMP_START, RUN_REGULATE: RAMP_TRACK, RUN_SOFT_STOP: RAMP_STOP}

# fault register bits, all but RPR shut the rail down
OVP = 1 << 0
UVP = 1 << 1
OCP = 1 << 2
PHASE_OCP = 1 << 3
OT = 1 << 4
ADC = 1 << 5
CFG = 1 << 6
RPR = 1 << 7
RPR_STOP = 1 << 8
NO_PHASE = 1 << 9
RETRY = 1 << 10
FAULT_ALL = (1 << 11) - 1
SHUTDOWN = FAULT_ALL & ~RPR
# bits that may retry in hiccup, and the clears that reset the restart count
HICCUP_ABLE = OVP | UVP | OCP | OT
COUNT_CLEAR = HICCUP_ABLE | RETRY
WAIT_MAX = (1 << 16) - 1

WARN_OT = 1
WARN_UVLO = 2
WARN_HICCUP = 4

# smallest run of samples that trips, per detector
MIN_OV = 1
MIN_UV = 2
MIN_OCP = 1
MIN_PHASE = 1
MIN_OT = 2
MIN_UVLO = 2
MIN_PG = 1
COUNT_MAX = 15
PG_COUNT_MAX = 4095

# the total current is judged three clocks after the update strobe
OCP_JUDGE_DELAY = 3

TMR_INSTANCES = (
    "u_sequencer.u_run",
    "u_sequencer.u_seq",
    "u_fault",
    "u_phase_fault",
    "u_count",
    "u_phase_count",
    "u_uvlo",
    "u_pgood",
    "u_discharge",
    "u_status",
    "u_upd",
    "u_event",
    "u_hiccup.u_wait",
    "u_hiccup.u_state",
)

DEFAULT_CONFIG = {
    "ov_limit": 1800,
    "ov_count": 2,
    "ov_end": 200,
    "uv_limit": 1200,
    "uv_count": 2,
    "ocp_limit": 2800,
    "ocp_count": 2,
    "ocp_phase_limit": 400,
    "ocp_phase_count": 3,
    "ocp_neg": 200,
    "ot_limit": 660,
    "ot_warn": 620,
    "ot_count": 2,
    "uvlo_off": 400,
    "uvlo_on": 450,
    "uvlo_count": 2,
    "pg_window": 60,
    "pg_delay": 104,
    "manage": 0,
    "fault_mode": 0,
    "hiccup_wait": 3,
    "hiccup_retries": 3,
}

# inputs that are one-clock strobes and fall back to zero after each clock
PULSES = {
    "upd": 0,
    "vout_vld": 0,
    "vin_vld": 0,
    "temp_vld": 0,
    "iph_vld": 0,
    "adc_cause": 0,
    "fault_clr": 0,
    "phase_fault_clr": 0,
    "cfg_fault": 0,
    "lock_evt": 0,
    "rpr_stop": 0,
}


def default_inputs(phases):
    inputs = {
        "en_pin": 0,
        "sw_en": 0,
        "vout": 0,
        "vin": 0,
        "temp": 200,
        "iph": [0] * phases,
        "iph_tag": 0,
        "itot": 0,
        "dac": 0,
        "ref_at_target": 0,
        "ref_at_zero": 1,
        "phase_mask": (1 << phases) - 1,
        "no_phase": 0,
    }
    inputs.update(PULSES)
    inputs.update(DEFAULT_CONFIG)
    return inputs


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class ProtModel:
    """Clock-level model of the protection unit, one step per rising edge."""

    def __init__(self, phases):
        self.phases = phases
        self.reset()

    def reset(self):
        self.run = RUN_OFF
        self.fault = 0
        self.phase_fault = 0
        self.count = {"ov": 0, "uv": 0, "ocp": 0, "ot": 0, "uvlo": 0}
        self.phase_count = [0] * self.phases
        self.uvlo = 1
        self.pg_count = 0
        self.pgood = 0
        self.discharge = 0
        self.lowside_ok = [1] * self.phases
        self.ot_above = 0
        self.enable = 0
        self.warn = 0
        self.upd_history = [0] * OCP_JUDGE_DELAY
        self.tmr_err = 0
        self.upset = False
        self.hiccup_wait = 0
        self.hiccup_count = 0
        self.vout_over = 0
        self.temp_over = 0
        self.fault_evt = 0
        self.phase_fault_evt = 0

    def outputs(self, x):
        running = self.run in RUNNING
        lowside = 0
        if self.discharge:
            for k in range(self.phases):
                if self.lowside_ok[k] and (x["phase_mask"] >> k) & 1:
                    lowside |= 1 << k
        return {
            "run": self.run,
            "ramp": RAMP_OF_STATE.get(self.run, RAMP_ZERO),
            "loop_run": int(running),
            "regulate": int(self.run == RUN_REGULATE),
            "switch": int(running),
            "kill": int((self.fault & SHUTDOWN) != 0),
            "lowside": lowside,
            "pgood": self.pgood,
            "enable": self.enable,
            "uvlo": self.uvlo,
            "discharge": self.discharge,
            "fault": self.fault,
            "phase_fault": self.phase_fault,
            "warn": self.warn,
            "tmr_err": self.tmr_err,
            "fault_evt": self.fault_evt,
            "phase_fault_evt": self.phase_fault_evt,
            "hiccup_count": self.hiccup_count,
        }

    @staticmethod
    def _run(count, hit):
        return min(count + 1, COUNT_MAX) if hit else 0

    def step(self, x):
        enable = x["en_pin"] and x["sw_en"]
        running = self.run in RUNNING
        regulating = self.run == RUN_REGULATE
        events = 0
        count = dict(self.count)

        # output over-voltage
        need = max(x["ov_count"], MIN_OV)
        if not running:
            count["ov"] = 0
        elif x["vout_vld"]:
            hit = x["vout"] > x["ov_limit"]
            if hit and self.count["ov"] + 1 >= need:
                events |= OVP
            count["ov"] = self._run(self.count["ov"], hit)

        # output under-voltage, regulation only
        need = max(x["uv_count"], MIN_UV)
        if not regulating:
            count["uv"] = 0
        elif x["vout_vld"]:
            hit = x["vout"] < x["uv_limit"]
            if hit and self.count["uv"] + 1 >= need:
                events |= UVP
            count["uv"] = self._run(self.count["uv"], hit)

        # total current, judged once per update
        judge = self.upd_history[-1]
        need = max(x["ocp_count"], MIN_OCP)
        if not running:
            count["ocp"] = 0
        elif judge:
            hit = to_signed(x["itot"], 13) > to_signed(x["ocp_limit"], 13)
            if hit and self.count["ocp"] + 1 >= need:
                events |= OCP
            count["ocp"] = self._run(self.count["ocp"], hit)

        # over-temperature and its warning, always armed
        need = max(x["ot_count"], MIN_OT)
        warn = 0
        ot_above = self.ot_above
        if x["temp_vld"]:
            hit = x["temp"] > x["ot_limit"]
            if hit and self.count["ot"] + 1 >= need:
                events |= OT
            count["ot"] = self._run(self.count["ot"], hit)
            warm = x["temp"] > x["ot_warn"]
            if warm and not self.ot_above:
                warn |= 1
            ot_above = int(warm)

        # input under-voltage lockout with hysteresis
        need = max(x["uvlo_count"], MIN_UVLO)
        uvlo = self.uvlo
        if x["vin_vld"]:
            hit = x["vin"] > x["uvlo_on"] if self.uvlo else x["vin"] < x["uvlo_off"]
            if hit and self.count["uvlo"] + 1 >= need:
                uvlo = 1 - self.uvlo
                count["uvlo"] = 0
                if uvlo:
                    warn |= 2
            else:
                count["uvlo"] = self._run(self.count["uvlo"], hit)

        # per-phase current
        phase_trip = 0
        phase_count = list(self.phase_count)
        lowside_ok = list(self.lowside_ok)
        need = max(x["ocp_phase_count"], MIN_PHASE)
        limit = to_signed(x["ocp_phase_limit"], 10)
        negative = -x["ocp_neg"]
        rearm = negative >> 1
        for k in range(self.phases):
            valid = x["iph_vld"] and x["iph_tag"] == k
            sample = to_signed(x["iph"][k], 10)
            if not running:
                phase_count[k] = 0
            elif valid:
                hit = sample > limit
                if hit and self.phase_count[k] + 1 >= need:
                    phase_trip |= 1 << k
                phase_count[k] = self._run(self.phase_count[k], hit)
            if valid:
                if sample < negative:
                    lowside_ok[k] = 0
                elif sample > rearm:
                    lowside_ok[k] = 1
        # a managed phase is only removed
        if phase_trip and not x["manage"]:
            events |= PHASE_OCP

        if x["adc_cause"]:
            events |= ADC
        if x["cfg_fault"]:
            events |= CFG
        if x["lock_evt"]:
            events |= RPR
        if x["rpr_stop"]:
            events |= RPR_STOP
        if x["no_phase"] and running:
            events |= NO_PHASE

        # hiccup: a trip at the retry limit latches FAULT.RETRY
        hiccup_mask = x["fault_mode"] & HICCUP_ABLE
        if events & hiccup_mask and self.hiccup_count >= x["hiccup_retries"]:
            events |= RETRY
        vout_over = (x["vout"] > x["ov_limit"]) if x["vout_vld"] else self.vout_over
        temp_over = (x["temp"] > x["ot_limit"]) if x["temp_vld"] else self.temp_over
        in_hiccup = self.run == RUN_HICCUP
        wait_end = in_hiccup and self.hiccup_wait >= x["hiccup_wait"] and not vout_over and not temp_over

        # latches: shutdown bits clear only with enable low, a same-clock event wins
        clearable = RPR if enable else FAULT_ALL
        accepted = x["fault_clr"] & clearable
        fault = (self.fault & ~accepted & ~(hiccup_mask if wait_end else 0)) | events
        phase_clear = 0 if enable else x["phase_fault_clr"]
        phase_fault = (self.phase_fault & ~phase_clear) | phase_trip

        # sequencer, decided by the bits first
        run = self.run
        if fault & SHUTDOWN & ~hiccup_mask:
            run = RUN_FAULT
        elif fault & hiccup_mask:
            run = RUN_HICCUP
        elif wait_end:
            run = RUN_SOFT_START if enable and not uvlo else RUN_OFF
        elif self.run == RUN_OFF:
            if enable and not uvlo:
                run = RUN_SOFT_START
        elif self.run == RUN_SOFT_START:
            if uvlo:
                run = RUN_OFF
            elif not enable:
                run = RUN_SOFT_STOP
            elif x["ref_at_target"]:
                run = RUN_REGULATE
        elif self.run == RUN_REGULATE:
            if uvlo:
                run = RUN_OFF
            elif not enable:
                run = RUN_SOFT_STOP
        elif self.run == RUN_SOFT_STOP:
            if uvlo or x["ref_at_zero"]:
                run = RUN_OFF
        else:
            run = RUN_OFF

        # power good
        pg_count = self.pg_count
        pgood = self.pgood
        if self.run != RUN_REGULATE or run != RUN_REGULATE:
            pg_count = 0
            pgood = 0
        elif x["vout_vld"]:
            if abs(x["vout"] - x["dac"]) <= x["pg_window"]:
                if self.pg_count + 1 >= max(x["pg_delay"], MIN_PG):
                    pgood = 1
                pg_count = min(self.pg_count + 1, PG_COUNT_MAX)
            else:
                pg_count = 0
                pgood = 0

        restart = wait_end and run == RUN_SOFT_START
        if restart:
            warn |= WARN_HICCUP
        hiccup_count = self.hiccup_count
        if accepted & COUNT_CLEAR:
            hiccup_count = 0
        elif restart:
            hiccup_count = min(hiccup_count + 1, COUNT_MAX)
        hiccup_wait = min(self.hiccup_wait + x["upd"], WAIT_MAX) if in_hiccup else 0

        # ovp discharge, ended by vout below the end level or by any other shutdown fault but RETRY
        discharge = 0
        if (fault & OVP) and not (fault & SHUTDOWN & ~OVP & ~RETRY):
            if (self.discharge or (events & OVP)) and x["vout"] >= x["ov_end"]:
                discharge = 1

        self.fault_evt = fault & ~self.fault
        self.phase_fault_evt = phase_fault & ~self.phase_fault
        self.hiccup_wait = hiccup_wait
        self.hiccup_count = hiccup_count
        self.vout_over = int(vout_over)
        self.temp_over = int(temp_over)
        self.run = run
        self.fault = fault
        self.phase_fault = phase_fault
        self.count = count
        self.phase_count = phase_count
        self.uvlo = uvlo
        self.pg_count = pg_count
        self.pgood = pgood
        self.discharge = discharge
        self.lowside_ok = lowside_ok
        self.ot_above = ot_above
        self.enable = int(bool(enable))
        self.warn = warn
        self.upd_history = [x["upd"]] + self.upd_history[:-1]
        self.tmr_err = int(self.upset)
        self.upset = False
        return events


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.phases = len(dut.prot_phase_fault_o)
        self.model = ProtModel(self.phases)
        self.x = default_inputs(self.phases)
        self.out = None
        self.cycle = 0
        self.rng = random.Random(seed)
        self.tmr_pulses = 0
        self.upsets = 0
        self.seen_states = set()
        self.seen_faults = 0
        self.seen = {"pgood": 0, "discharge": 0, "partial_lowside": 0, "warn_ot": 0, "warn_uvlo": 0}
        self.at_falling_edge = False

    async def start(self):
        self.dut.rst_n.value = 0
        self._drive()
        cocotb.start_soon(Clock(self.dut.clk, 3, unit="ns").start())
        await self.reset()

    async def fresh(self, seed):
        """Reset the unit and the model and return every input to its default."""
        self.x = default_inputs(self.phases)
        self.rng = random.Random(seed)
        await self.reset()
        await self.idle(2)

    async def reset(self, cycles=3):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self._drive()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        # the first clock out of reset is driven and checked from this edge
        self.dut.rst_n.value = 1
        self.model.reset()
        self.at_falling_edge = True

    def _drive(self):
        d = self.dut
        x = self.x
        d.en_pin_i.value = x["en_pin"]
        d.sw_en_i.value = x["sw_en"]
        d.upd_i.value = x["upd"]
        d.vout_i.value = x["vout"]
        d.vout_vld_i.value = x["vout_vld"]
        d.vin_i.value = x["vin"]
        d.vin_vld_i.value = x["vin_vld"]
        d.temp_i.value = x["temp"]
        d.temp_vld_i.value = x["temp_vld"]
        packed = 0
        for k, sample in enumerate(x["iph"]):
            packed |= (sample & 0x3FF) << (10 * k)
        d.iph_i.value = packed
        d.iph_vld_i.value = x["iph_vld"]
        d.iph_tag_i.value = x["iph_tag"]
        d.itot_i.value = x["itot"] & 0x1FFF
        d.adc_cause_i.value = x["adc_cause"]
        d.dac_i.value = x["dac"]
        d.ref_at_target_i.value = x["ref_at_target"]
        d.ref_at_zero_i.value = x["ref_at_zero"]
        d.phase_mask_i.value = x["phase_mask"]
        d.fault_clr_i.value = x["fault_clr"]
        d.phase_fault_clr_i.value = x["phase_fault_clr"]
        d.cfg_ov_limit_i.value = x["ov_limit"]
        d.cfg_ov_count_i.value = x["ov_count"]
        d.cfg_ov_end_i.value = x["ov_end"]
        d.cfg_uv_limit_i.value = x["uv_limit"]
        d.cfg_uv_count_i.value = x["uv_count"]
        d.cfg_ocp_limit_i.value = x["ocp_limit"] & 0x1FFF
        d.cfg_ocp_count_i.value = x["ocp_count"]
        d.cfg_ocp_phase_limit_i.value = x["ocp_phase_limit"] & 0x3FF
        d.cfg_ocp_phase_count_i.value = x["ocp_phase_count"]
        d.cfg_ocp_neg_i.value = x["ocp_neg"]
        d.cfg_ot_limit_i.value = x["ot_limit"]
        d.cfg_ot_warn_i.value = x["ot_warn"]
        d.cfg_ot_count_i.value = x["ot_count"]
        d.cfg_uvlo_off_i.value = x["uvlo_off"]
        d.cfg_uvlo_on_i.value = x["uvlo_on"]
        d.cfg_uvlo_count_i.value = x["uvlo_count"]
        d.cfg_pg_window_i.value = x["pg_window"]
        d.cfg_pg_delay_i.value = x["pg_delay"]
        d.regs_cfg_fault_i.value = x["cfg_fault"]
        d.rpr_lock_evt_i.value = x["lock_evt"]
        d.rpr_stop_i.value = x["rpr_stop"]
        d.phmgr_no_phase_i.value = x["no_phase"]
        d.cfg_manage_i.value = x["manage"]
        d.cfg_fault_mode_i.value = x["fault_mode"]
        d.cfg_hiccup_wait_i.value = x["hiccup_wait"]
        d.cfg_hiccup_retries_i.value = x["hiccup_retries"]

    def _read(self):
        d = self.dut
        return {
            "run": int(d.prot_run_o.value),
            "ramp": int(d.prot_ramp_o.value),
            "loop_run": int(d.prot_loop_run_o.value),
            "regulate": int(d.prot_regulate_o.value),
            "switch": int(d.prot_switch_o.value),
            "kill": int(d.prot_kill_o.value),
            "lowside": int(d.prot_lowside_o.value),
            "pgood": int(d.prot_pgood_o.value),
            "enable": int(d.prot_enable_o.value),
            "uvlo": int(d.prot_uvlo_o.value),
            "discharge": int(d.prot_discharge_o.value),
            "fault": int(d.prot_fault_o.value),
            "phase_fault": int(d.prot_phase_fault_o.value),
            "warn": int(d.prot_warn_o.value),
            "tmr_err": int(d.prot_tmr_err_o.value),
            "fault_evt": int(d.prot_fault_evt_o.value),
            "phase_fault_evt": int(d.prot_phase_fault_evt_o.value),
            "hiccup_count": int(d.prot_hiccup_count_o.value),
        }

    async def step(self, upsets=(), **changes):
        """One clock: apply the inputs, compare every output, advance the model."""
        if not self.at_falling_edge:
            await FallingEdge(self.dut.clk)
        self.at_falling_edge = False
        self.x.update(changes)
        self._drive()
        for name, copy, bit in upsets:
            self._flip(name, copy, bit)
        await ReadOnly()
        expected = self.model.outputs(self.x)
        self.out = self._read()
        wrong = {k: (expected[k], self.out[k]) for k in expected if expected[k] != self.out[k]}
        assert not wrong, f"clock {self.cycle}: (expected, seen) {wrong}"
        self.tmr_pulses += self.out["tmr_err"]
        self.seen_states.add(self.out["run"])
        self.seen_faults |= self.out["fault"]
        self.seen["pgood"] += self.out["pgood"]
        self.seen["discharge"] += self.out["discharge"]
        self.seen["partial_lowside"] += int(self.out["discharge"] and self.out["lowside"] != self.x["phase_mask"])
        self.seen["warn_ot"] += self.out["warn"] & WARN_OT
        self.seen["warn_uvlo"] += (self.out["warn"] & WARN_UVLO) >> 1
        events = self.model.step(self.x)
        self.x.update(PULSES)
        self.cycle += 1
        return events

    async def idle(self, cycles, **changes):
        for _ in range(cycles):
            await self.step(**changes)

    def _flip(self, name, copy, bit):
        handle = self.dut
        for part in name.split("."):
            handle = getattr(handle, part)
        handle = getattr(handle, f"u_copy{copy}").q
        width = len(handle)
        bit %= width
        value = int(handle.value)
        handle.value = value ^ (1 << bit)
        self.model.upset = True
        self.upsets += 1

    # sample helpers, each sample followed by idle clocks
    async def vout(self, code, gap=2):
        await self.step(vout=code, vout_vld=1)
        await self.idle(gap)

    async def vin(self, code, gap=2):
        await self.step(vin=code, vin_vld=1)
        await self.idle(gap)

    async def temp(self, code, gap=2):
        await self.step(temp=code, temp_vld=1)
        await self.idle(gap)

    async def current(self, phase, code, gap=1):
        iph = list(self.x["iph"])
        iph[phase] = code
        await self.step(iph=iph, iph_vld=1, iph_tag=phase)
        await self.idle(gap)

    async def update(self, itot, gap=OCP_JUDGE_DELAY + 1):
        await self.step(upd=1, itot=itot)
        await self.idle(gap)

    async def clear_uvlo(self):
        for _ in range(max(self.x["uvlo_count"], MIN_UVLO)):
            await self.vin(self.x["uvlo_on"] + 50)
        assert self.out["uvlo"] == 0, self.out

    async def power_up(self, regulate=True):
        """Leave UVLO, enable, and run the sequencer into soft start or regulation."""
        await self.clear_uvlo()
        await self.step(en_pin=1, sw_en=1, ref_at_zero=1, ref_at_target=0, vout=1500, dac=1500)
        await self.idle(2)
        assert self.out["run"] == RUN_SOFT_START, self.out
        await self.step(ref_at_zero=0)
        if regulate:
            await self.step(ref_at_target=1)
            await self.idle(2)
            assert self.out["run"] == RUN_REGULATE, self.out


async def new_bench(dut, seed=1):
    global PHASES
    bench = Bench(dut, seed=seed)
    PHASES = bench.phases
    dut._log.info("%d phases", PHASES)
    await bench.start()
    await bench.idle(2)
    return bench


def expect(condition, text):
    assert condition, text


@cocotb.test()
async def test_sequence(dut):
    """Run states through soft start, regulation, soft stop and UVLO."""
    b = await new_bench(dut)
    expect(b.out["run"] == RUN_OFF and b.out["uvlo"] == 1, "reset state")

    # enable with uvlo set does not start
    await b.step(en_pin=1, sw_en=1)
    await b.idle(3)
    expect(b.out["run"] == RUN_OFF, "started in uvlo")

    # uvlo clears, soft start begins in the same clock
    await b.clear_uvlo()
    await b.idle(1)
    expect(b.out["run"] == RUN_SOFT_START and b.out["ramp"] == RAMP_START, "soft start")
    await b.step(ref_at_zero=0)
    await b.idle(4)
    await b.step(ref_at_target=1)
    await b.idle(1)
    expect(b.out["run"] == RUN_REGULATE and b.out["ramp"] == RAMP_TRACK, "regulate")

    # software enable low: soft stop until the reference reaches zero
    await b.step(sw_en=0, ref_at_target=0)
    await b.idle(1)
    expect(b.out["run"] == RUN_SOFT_STOP and b.out["ramp"] == RAMP_STOP, "soft stop")
    await b.idle(5)
    await b.step(ref_at_zero=1)
    await b.idle(1)
    expect(b.out["run"] == RUN_OFF, "off after soft stop")

    # re-enable from the pin, enable falls during soft start
    await b.step(sw_en=1, en_pin=0)
    await b.idle(2)
    await b.step(en_pin=1)
    await b.step(ref_at_zero=0)
    await b.step(en_pin=0)
    await b.idle(1)
    expect(b.out["run"] == RUN_SOFT_STOP, "soft stop from soft start")
    await b.step(en_pin=1, ref_at_zero=1)
    await b.idle(2)
    expect(b.out["run"] == RUN_SOFT_START, "restart after soft stop")

    # uvlo in regulation stops at once and restarts when vin returns
    await b.step(ref_at_zero=0, ref_at_target=1)
    await b.idle(1)
    expect(b.out["run"] == RUN_REGULATE, "regulate again")
    for _ in range(b.x["uvlo_count"]):
        await b.vin(b.x["uvlo_off"] - 1)
    expect(b.out["run"] == RUN_OFF and b.out["uvlo"] == 1, "uvlo stop")
    expect(b.out["fault"] == 0, "uvlo is no latched fault")
    await b.step(ref_at_zero=1, ref_at_target=0)
    for _ in range(b.x["uvlo_count"]):
        await b.vin(b.x["uvlo_on"] + 1)
    expect(b.out["run"] == RUN_SOFT_START, "restart after uvlo")

    # uvlo during soft stop
    await b.step(ref_at_zero=0, en_pin=0)
    await b.idle(1)
    expect(b.out["run"] == RUN_SOFT_STOP, "soft stop before uvlo")
    for _ in range(b.x["uvlo_count"]):
        await b.vin(b.x["uvlo_off"] - 5)
    expect(b.out["run"] == RUN_OFF, "uvlo ends soft stop")
    expect(b.seen_states >= {RUN_OFF, RUN_SOFT_START, RUN_REGULATE, RUN_SOFT_STOP}, b.seen_states)


async def count_case(b, seed, field, value, minimum, arm, over, under, flag):
    """A run one sample short, broken, must not trip; the full run trips on its last sample."""
    await b.fresh(seed)
    b.x[field] = value
    need = max(value, minimum)
    await arm(b)
    for _ in range(need - 1):
        await over(b)
    expect(b.out["fault"] & flag == 0, f"{field}={value}: tripped one sample short")
    await under(b)
    for _ in range(need - 1):
        await over(b)
    expect(b.out["fault"] & flag == 0, f"{field}={value}: tripped after a broken run")
    await over(b)
    expect(b.out["fault"] & flag, f"{field}={value}: no trip after {need} samples")
    expect(b.out["kill"] == 1 and b.out["run"] == RUN_FAULT, "shutdown")


async def arm_soft_start(b):
    await b.power_up(regulate=False)


async def arm_regulate(b):
    await b.power_up(regulate=True)


async def arm_off(b):
    await b.idle(1)


@cocotb.test()
async def test_detection_counts(dut):
    """Each detector trips on exactly the configured run of samples."""
    seed = 10
    b = await new_bench(dut, seed=seed)
    for value in (0, 1, 2, 3, 5, 15):
        seed += 1
        await count_case(
            b, seed, "ov_count", value, MIN_OV, arm_soft_start,
            lambda b: b.vout(b.x["ov_limit"] + 1),
            lambda b: b.vout(b.x["ov_limit"]),
            OVP,
        )
        await count_case(
            b, seed, "uv_count", value, MIN_UV, arm_regulate,
            lambda b: b.vout(b.x["uv_limit"] - 1),
            lambda b: b.vout(b.x["uv_limit"]),
            UVP,
        )
        await count_case(
            b, seed, "ocp_count", value, MIN_OCP, arm_regulate,
            lambda b: b.update(b.x["ocp_limit"] + 1),
            lambda b: b.update(b.x["ocp_limit"]),
            OCP,
        )
        await count_case(
            b, seed, "ot_count", value, MIN_OT, arm_off,
            lambda b: b.temp(b.x["ot_limit"] + 1),
            lambda b: b.temp(b.x["ot_limit"]),
            OT,
        )

        async def phase_over(b, phase=value % PHASES):
            # other phases' samples in between do not break the run
            await b.current((phase + 1) % PHASES, 0)
            await b.current(phase, b.x["ocp_phase_limit"] + 1)

        async def phase_under(b, phase=value % PHASES):
            await b.current(phase, b.x["ocp_phase_limit"])

        await count_case(
            b, seed, "ocp_phase_count", value, MIN_PHASE, arm_soft_start,
            phase_over, phase_under, PHASE_OCP,
        )
        b_phase = value % PHASES
        expect(
            int(dut.prot_phase_fault_o.value) == 1 << b_phase,
            f"phase fault bit {b_phase}: {int(dut.prot_phase_fault_o.value):#x}",
        )


@cocotb.test()
async def test_signed_current_limits(dut):
    """Total and phase current compares are signed."""
    b = await new_bench(dut, seed=3)
    b.x["ocp_count"] = 1
    b.x["ocp_limit"] = -100 & 0x1FFF
    await b.power_up()
    await b.update(-101)
    expect(b.out["fault"] == 0, "itot -101 above limit -100")
    await b.update(-99)
    expect(b.out["fault"] & OCP, "itot -99 not above limit -100")

    await b.fresh(4)
    b.x["ocp_phase_count"] = 1
    b.x["ocp_phase_limit"] = -20 & 0x3FF
    await b.power_up()
    await b.current(1, -21 & 0x3FF)
    await b.current(1, -20 & 0x3FF)
    expect(b.out["fault"] == 0, "phase -20 above limit -20")
    await b.current(1, 511)
    expect(b.out["fault"] & PHASE_OCP and b.out["phase_fault"] == 2, "phase 511")


@cocotb.test()
async def test_arming(dut):
    """OVP, OCP and phase OCP are disarmed in OFF, UVP outside REGULATE."""
    b = await new_bench(dut, seed=5)
    for _ in range(4):
        await b.vout(4095)
        await b.update(4095)
        await b.current(0, 511)
    expect(b.out["fault"] == 0, "a detector armed in OFF")
    await b.power_up(regulate=False)
    for _ in range(4):
        await b.vout(0)
    expect(b.out["fault"] == 0, "UVP armed in soft start")
    await b.step(ref_at_target=1)
    await b.idle(1)
    await b.vout(0)
    await b.vout(0)
    expect(b.out["fault"] == UVP, "UVP in regulation")

    # the adc fault is armed in every state
    await b.fresh(6)
    await b.step(adc_cause=0x40)
    await b.idle(1)
    expect(b.out["fault"] == ADC and b.out["run"] == RUN_FAULT, "adc fault in OFF")


@cocotb.test()
async def test_clear_rules(dut):
    """Shutdown bits clear only with enable low; a same-clock event wins."""
    b = await new_bench(dut, seed=7)
    await b.power_up()
    await b.step(adc_cause=0x01)
    await b.idle(1)
    expect(b.out["fault"] == ADC and b.out["kill"] == 1 and b.out["run"] == RUN_FAULT, "adc latched")

    # enable high: the clear is ignored
    await b.step(fault_clr=FAULT_ALL)
    await b.idle(2)
    expect(b.out["fault"] == ADC, "cleared with enable high")

    # enable low: same-clock event keeps the bit, a later clear removes it
    await b.step(sw_en=0)
    await b.step(fault_clr=ADC, adc_cause=0x08)
    await b.idle(1)
    expect(b.out["fault"] == ADC, "event lost to a same-clock clear")
    await b.step(fault_clr=OVP)
    await b.idle(1)
    expect(b.out["fault"] == ADC, "clear of another bit")
    await b.step(fault_clr=ADC)
    await b.idle(1)
    expect(b.out["fault"] == 0 and b.out["kill"] == 0 and b.out["run"] == RUN_OFF, "cleared")

    # the rail starts again once enable returns
    await b.step(sw_en=1, ref_at_target=0)
    await b.idle(2)
    expect(b.out["run"] == RUN_SOFT_START, "restart after clear")

    # phase fault bits follow the same rule
    phase = PHASES - 1
    bit = 1 << phase
    b.x["ocp_phase_count"] = 1
    await b.current(phase, 511)
    expect(b.out["phase_fault"] == bit and b.out["fault"] == PHASE_OCP, "phase fault")
    await b.step(phase_fault_clr=bit, fault_clr=PHASE_OCP)
    await b.idle(1)
    expect(b.out["phase_fault"] == bit and b.out["fault"] == PHASE_OCP, "phase clear with enable high")
    await b.step(en_pin=0)
    await b.step(phase_fault_clr=bit)
    await b.idle(1)
    expect(b.out["phase_fault"] == 0 and b.out["fault"] == PHASE_OCP, "phase bit cleared alone")
    await b.step(fault_clr=PHASE_OCP)
    await b.idle(1)
    expect(b.out["fault"] == 0 and b.out["run"] == RUN_OFF, "phase ocp cleared")


@cocotb.test()
async def test_ovp_discharge(dut):
    """OVP keeps the low sides on, honours the negative limit, and stops below the end level."""
    b = await new_bench(dut, seed=8)
    b.x["ocp_neg"] = 201
    b.x["ov_count"] = 1
    await b.power_up()
    phase = PHASES - 1
    bit = 1 << phase
    await b.current(phase, 100)
    await b.vout(b.x["ov_limit"] + 20, gap=0)
    await b.idle(1)
    all_phases = (1 << PHASES) - 1
    expect(b.out["fault"] == OVP and b.out["kill"] == 1, "ovp latched")
    expect(b.out["discharge"] == 1 and b.out["lowside"] == all_phases, "discharge started")

    # below -201 tri-states the phase, -101 holds, -100 re-enables
    await b.current(phase, -202 & 0x3FF)
    expect(b.out["lowside"] == all_phases & ~bit, "negative limit")
    await b.current(phase, -201 & 0x3FF)
    await b.current(phase, -101 & 0x3FF)
    expect(b.out["lowside"] == all_phases & ~bit, "re-enabled at or below half the limit")
    await b.current(phase, -100 & 0x3FF)
    expect(b.out["lowside"] == all_phases, "re-enabled")

    # phases outside the mask stay off
    await b.step(phase_mask=all_phases & ~1)
    await b.idle(1)
    expect(b.out["lowside"] == all_phases & ~1, "masked phase")
    await b.step(phase_mask=all_phases)

    # a vout sample still at the end level keeps it going
    await b.vout(b.x["ov_end"])
    expect(b.out["discharge"] == 1, "ended at the end level")
    await b.vout(b.x["ov_end"] - 1)
    expect(b.out["discharge"] == 0 and b.out["lowside"] == 0, "discharge end")
    await b.vout(b.x["ov_limit"] + 50)
    expect(b.out["discharge"] == 0 and b.out["lowside"] == 0, "discharge restarted")
    expect(b.out["fault"] == OVP and b.out["kill"] == 1, "ovp still latched")

    await b.step(sw_en=0)
    await b.step(fault_clr=OVP)
    await b.idle(1)
    expect(b.out["fault"] == 0 and b.out["run"] == RUN_OFF, "ovp cleared")

    # another shutdown fault stops the discharge at once
    await b.fresh(9)
    b.x["ov_count"] = 1
    await b.power_up()
    await b.vout(b.x["ov_limit"] + 1)
    expect(b.out["discharge"] == 1, "discharge")
    await b.step(adc_cause=0x02)
    await b.idle(1)
    expect(b.out["discharge"] == 0 and b.out["lowside"] == 0, "discharge after an adc fault")


@cocotb.test()
async def test_pgood(dut):
    """Power good after the delay in the window, dropped at once."""
    b = await new_bench(dut, seed=12)
    b.x["pg_delay"] = 5
    b.x["pg_window"] = 60
    await b.power_up(regulate=False)
    for _ in range(8):
        await b.vout(1500)
    expect(b.out["pgood"] == 0, "pgood outside regulation")
    await b.step(ref_at_target=1)
    await b.idle(1)
    for n in range(4):
        await b.vout(1500 + (60 if n % 2 else -60))
    expect(b.out["pgood"] == 0, "pgood one sample early")
    await b.vout(1440, gap=0)
    await b.idle(1)
    expect(b.out["pgood"] == 1, "pgood after five samples")
    await b.vout(1561)
    expect(b.out["pgood"] == 0, "pgood kept out of the window")
    for _ in range(5):
        await b.vout(1500)
    expect(b.out["pgood"] == 1, "pgood again")
    await b.vout(1439)
    expect(b.out["pgood"] == 0, "pgood kept below the window")
    for _ in range(5):
        await b.vout(1500)

    # shutdown drops it in the latching clock
    await b.step(adc_cause=0x04)
    await b.idle(1)
    expect(b.out["pgood"] == 0 and b.out["run"] == RUN_FAULT, "pgood after a fault")

    # delay 0 acts as 1; a sample in the clock that enters regulation does not count
    await b.fresh(13)
    b.x["pg_delay"] = 0
    await b.power_up(regulate=False)
    await b.step(ref_at_target=1, vout=1500, vout_vld=1)
    await b.idle(2)
    expect(b.out["run"] == RUN_REGULATE and b.out["pgood"] == 0, "sample of the entry clock counted")
    await b.vout(1510)
    expect(b.out["pgood"] == 1, "delay 0")
    await b.step(sw_en=0)
    await b.idle(1)
    expect(b.out["pgood"] == 0 and b.out["run"] == RUN_SOFT_STOP, "pgood in soft stop")


@cocotb.test()
async def test_uvlo_hysteresis(dut):
    """UVLO sets below the off level and clears above the on level, each after its run."""
    b = await new_bench(dut, seed=14)
    b.x["uvlo_count"] = 3
    off = b.x["uvlo_off"]
    on = b.x["uvlo_on"]
    for code in (on, on, on, on - 20, on + 1, on + 1, on, on + 1, on + 1):
        await b.vin(code)
    expect(b.out["uvlo"] == 1, "cleared without a full run above the on level")
    await b.vin(on + 1)
    expect(b.out["uvlo"] == 0, "uvlo cleared")
    for code in (off, off, off, on - 10, off - 1, off - 1, off, off - 1, off - 1):
        await b.vin(code)
    expect(b.out["uvlo"] == 0, "set without a full run below the off level")
    await b.step(vin=off - 1, vin_vld=1)
    await b.idle(1)
    expect(b.out["uvlo"] == 1 and b.out["warn"] == 2, "uvlo set with its warning")
    await b.idle(1)
    expect(b.out["warn"] == 0, "warning lasts one clock")

    # over-temperature warning marks the start of each warm run
    warnings = 0
    for code in (619, 620, 621, 700, 621, 620, 650, 661, 661):
        await b.step(temp=code, temp_vld=1)
        warnings += b.out["warn"] & 1
        await b.step()
        warnings += b.out["warn"] & 1
    await b.step()
    expect(warnings == 2, f"{warnings} over-temperature warnings")
    expect(b.out["fault"] == OT, "over-temperature")


@cocotb.test()
async def test_tmr_upsets(dut):
    """A single-copy upset in any state register is outvoted and counted."""
    b = await new_bench(dut, seed=15)
    b.x["ov_count"] = 1
    await b.power_up()
    for _ in range(6):
        await b.vout(1500)
    plan = []
    for name in TMR_INSTANCES:
        for copy in range(3):
            plan.append((name, copy, b.rng.randrange(64)))
    b.rng.shuffle(plan)
    for upset in plan:
        await b.step(upsets=[upset])
        await b.idle(3)
        await b.vout(1500, gap=1)
    expect(b.out["run"] == RUN_REGULATE, "left regulation after upsets")

    # upsets while a fault is latched and discharging
    await b.vout(b.x["ov_limit"] + 1)
    expect(b.out["discharge"] == 1, "discharge")
    for upset in plan[:12]:
        await b.step(upsets=[upset])
        await b.idle(2)
    await b.idle(2)
    expect(b.tmr_pulses == b.upsets == len(plan) + 12, f"{b.tmr_pulses} pulses, {b.upsets} upsets")


def random_inputs(b, rng, quiet):
    """One clock of random traffic around the configured levels."""
    x = b.x
    c = {}
    r = rng.random()
    if r < 0.01:
        c["en_pin"] = rng.randrange(2)
    elif r < 0.02:
        c["sw_en"] = rng.randrange(2)
    if rng.random() < 0.05:
        c["ref_at_target"] = rng.randrange(2)
    if rng.random() < 0.05:
        c["ref_at_zero"] = rng.randrange(2)
    if rng.random() < 0.12:
        c["vout_vld"] = 1
        c["vout"] = rng.choice(
            [x["ov_limit"] + rng.randrange(-2, 3), x["uv_limit"] + rng.randrange(-2, 3),
             x["ov_end"] + rng.randrange(-2, 3), x["dac"] + rng.randrange(-70, 71),
             rng.randrange(4096)]
        ) % 4096
    if rng.random() < 0.08:
        c["vin_vld"] = 1
        c["vin"] = rng.choice([x["uvlo_off"], x["uvlo_on"], 600, 300]) + rng.randrange(-2, 3)
    if rng.random() < 0.08:
        c["temp_vld"] = 1
        c["temp"] = rng.choice([x["ot_limit"], x["ot_warn"], 300]) + rng.randrange(-2, 3)
    if rng.random() < 0.3:
        k = rng.randrange(8)
        iph = list(x["iph"])
        if k < PHASES:
            iph[k] = rng.choice(
                [x["ocp_phase_limit"] + rng.randrange(-2, 3), -x["ocp_neg"] + rng.randrange(-3, 4),
                 (-x["ocp_neg"] >> 1) + rng.randrange(-2, 3), rng.randrange(-512, 512)]
            ) & 0x3FF
        c["iph"] = iph
        c["iph_vld"] = 1
        c["iph_tag"] = k
    if rng.random() < 1 / 16:
        c["upd"] = 1
    if rng.random() < 0.2:
        c["itot"] = (x["ocp_limit"] + rng.randrange(-3, 4)) if rng.random() < 0.8 else rng.randrange(-4096, 4096)
    if rng.random() < 0.02:
        c["dac"] = rng.randrange(1200, 1800)
    if rng.random() < 0.01:
        c["phase_mask"] = rng.randrange(1 << PHASES)
    if not quiet and rng.random() < 0.004:
        c["adc_cause"] = 1 << rng.randrange(7)
    if rng.random() < 0.03:
        c["fault_clr"] = rng.randrange(1 << 11)
    if rng.random() < 0.03:
        c["phase_fault_clr"] = rng.randrange(1 << PHASES)
    return c


def random_config(rng):
    config = dict(DEFAULT_CONFIG)
    for name in ("ov_count", "uv_count", "ocp_count", "ocp_phase_count", "ot_count", "uvlo_count"):
        config[name] = rng.choice([0, 1, 2, 3, rng.randrange(16)])
    config["pg_delay"] = rng.choice([0, 1, 3, 10])
    config["pg_window"] = rng.choice([0, 10, 60])
    config["ocp_neg"] = rng.randrange(0, 400)
    config["ocp_phase_limit"] = rng.randrange(-50, 450) & 0x3FF
    config["ocp_limit"] = rng.randrange(-200, 3000) & 0x1FFF
    return config


@cocotb.test()
async def test_random(dut):
    """Random traffic against the model, with resets in the middle of it."""
    rng = random.Random(2024)
    b = await new_bench(dut, seed=16)
    for block in range(12):
        b.x.update(random_config(rng))
        quiet = block % 3 != 2
        for _ in range(1500):
            await b.step(**random_inputs(b, rng, quiet))
        if block % 4 == 3:
            await b.reset(cycles=rng.randrange(1, 4))
    dut._log.info("random run: states %s, faults %#x, %s", sorted(b.seen_states), b.seen_faults, b.seen)
    expect(b.seen_states >= {RUN_OFF, RUN_SOFT_START, RUN_REGULATE, RUN_SOFT_STOP, RUN_FAULT}, b.seen_states)
    expect(b.seen_faults & SHUTDOWN == OVP | UVP | OCP | PHASE_OCP | OT | ADC, f"{b.seen_faults:#x}")
    expect(all(b.seen.values()), b.seen)


async def hiccup_trip(b, bit):
    """Samples that trip one hiccup-capable fault from the present state."""
    if bit == OVP:
        await b.vout(b.x["ov_limit"] + 10)
    elif bit == UVP:
        for _ in range(max(b.x["uv_count"], MIN_UV)):
            await b.vout(b.x["uv_limit"] - 1)
    elif bit == OCP:
        for _ in range(max(b.x["ocp_count"], MIN_OCP)):
            await b.update(b.x["ocp_limit"] + 1)
    else:
        for _ in range(max(b.x["ot_count"], MIN_OT)):
            await b.temp(b.x["ot_limit"] + 1)


async def cause_gone(b, bit):
    """Samples below the limit for the two causes that are judged in hiccup."""
    if bit == OVP:
        await b.vout(b.x["ov_limit"])
    elif bit == OT:
        await b.temp(b.x["ot_limit"])


@cocotb.test()
async def test_hiccup_each_mode(dut):
    """For each mode bit: trip, wait HICCUP.WAIT strobes with the cause
    present and gone, restart through soft start, trip again in the retry,
    latch with FAULT.RETRY after the limit, and clear."""
    b = await new_bench(dut, seed=30)
    for seed, bit in enumerate((OVP, UVP, OCP, OT), start=31):
        await b.fresh(seed)
        b.x.update(fault_mode=bit, hiccup_wait=3, hiccup_retries=2, ov_count=1, ocp_count=1)
        await b.power_up(regulate=True)
        for attempt in range(3):
            await hiccup_trip(b, bit)
            if attempt == 2:
                break
            expect(b.out["run"] == RUN_HICCUP and b.out["fault"] == bit, f"{bit:#x}: hiccup {b.out}")
            expect(b.out["kill"] == 1 and b.out["switch"] == 0, "pwm not killed in hiccup")
            for _ in range(4):
                await b.update(0)
            if bit in (OVP, OT):
                expect(b.out["run"] == RUN_HICCUP, f"{bit:#x}: restart with the cause present")
                await cause_gone(b, bit)
            expect(b.out["run"] in (RUN_SOFT_START, RUN_REGULATE), f"{bit:#x}: no restart {b.out}")
            expect(b.out["fault"] == 0 and b.out["hiccup_count"] == attempt + 1, f"{bit:#x}: {b.out}")
            await b.idle(2)
            expect(b.out["run"] == RUN_REGULATE, "retry did not reach regulation")
        expect(b.out["run"] == RUN_FAULT and b.out["fault"] == bit | RETRY, f"{bit:#x}: no latch {b.out}")
        expect(b.out["hiccup_count"] == 2, "restart count")

        # clearing RETRY alone leaves a hiccup bit: back to hiccup, count cleared
        await b.step(sw_en=0)
        await b.step(fault_clr=RETRY)
        await b.idle(1)
        expect(b.out["run"] == RUN_HICCUP and b.out["hiccup_count"] == 0, f"{bit:#x}: {b.out}")
        await cause_gone(b, bit)
        for _ in range(4):
            await b.update(0)
        expect(b.out["run"] == RUN_OFF and b.out["fault"] == 0, f"{bit:#x}: wait end with enable low {b.out}")
        expect(b.out["hiccup_count"] == 0, "a wait that ends in OFF is no restart")
    expect(b.seen_states >= {RUN_HICCUP, RUN_FAULT}, b.seen_states)


@cocotb.test()
async def test_hiccup_rules(dut):
    """RETRIES 0, a wait of 0, faults that meet a hiccup, clears during it,
    and a change of FAULT_MODE while a bit is set."""
    b = await new_bench(dut, seed=40)

    # no retry with RETRIES 0
    b.x.update(fault_mode=OCP, hiccup_retries=0, ocp_count=1)
    await b.power_up()
    await hiccup_trip(b, OCP)
    expect(b.out["run"] == RUN_FAULT and b.out["fault"] == OCP | RETRY, f"retries 0: {b.out}")

    # a wait of 0 restarts in the first clock of hiccup
    await b.fresh(41)
    b.x.update(fault_mode=OCP, hiccup_wait=0, hiccup_retries=5, ocp_count=1)
    await b.power_up()
    await b.step(upd=1, itot=b.x["ocp_limit"] + 1)
    while b.out["run"] == RUN_REGULATE:
        await b.step()
    expect(b.out["run"] == RUN_HICCUP, f"hiccup {b.out}")
    await b.step()
    expect(b.out["run"] == RUN_SOFT_START and b.out["warn"] == WARN_HICCUP, f"wait 0: {b.out}")

    # a latching fault during hiccup, then its clear returns to hiccup
    await b.fresh(42)
    b.x.update(fault_mode=OCP | OT, hiccup_wait=4, hiccup_retries=5, ocp_count=1)
    await b.power_up()
    await hiccup_trip(b, OCP)
    await b.step(adc_cause=0x10)
    await b.idle(1)
    expect(b.out["run"] == RUN_FAULT and b.out["fault"] == OCP | ADC, f"adc in hiccup {b.out}")
    await b.step(sw_en=0)
    await b.step(fault_clr=ADC)
    await b.idle(1)
    expect(b.out["run"] == RUN_HICCUP, f"back to hiccup {b.out}")

    # over-temperature while in hiccup: the restart waits for it
    await hiccup_trip(b, OT)
    expect(b.out["fault"] == OCP | OT and b.out["run"] == RUN_HICCUP, f"ot in hiccup {b.out}")
    await b.step(sw_en=1)
    for _ in range(6):
        await b.update(0)
    expect(b.out["run"] == RUN_HICCUP, "restart while hot")
    await cause_gone(b, OT)
    expect(b.out["run"] in (RUN_SOFT_START, RUN_REGULATE) and b.out["fault"] == 0, f"restart after ot {b.out}")
    expect(b.out["hiccup_count"] == 1, "count")

    # a clear with enable low ends hiccup at once and clears the count
    await b.step(ref_at_target=1)
    await hiccup_trip(b, OCP)
    await b.step(sw_en=0)
    await b.step(fault_clr=OCP)
    await b.idle(1)
    expect(b.out["run"] == RUN_OFF and b.out["fault"] == 0 and b.out["hiccup_count"] == 0, f"clear {b.out}")

    # uvlo at the end of the wait: off, no restart counted
    await b.fresh(43)
    b.x.update(fault_mode=OVP, hiccup_wait=2, hiccup_retries=5, ov_count=1)
    await b.power_up()
    await hiccup_trip(b, OVP)
    expect(b.out["discharge"] == 1, "ovp discharge in hiccup")
    for _ in range(b.x["uvlo_count"]):
        await b.vin(b.x["uvlo_off"] - 1)
    for _ in range(3):
        await b.update(0)
    await cause_gone(b, OVP)
    expect(b.out["run"] == RUN_OFF and b.out["hiccup_count"] == 0, f"uvlo at the wait end {b.out}")

    # FAULT_MODE set while the bit is latched moves the rail to hiccup
    await b.fresh(44)
    b.x.update(ov_count=1, hiccup_wait=1)
    await b.power_up()
    await hiccup_trip(b, OVP)
    expect(b.out["run"] == RUN_FAULT, "latch mode")
    await b.step(fault_mode=OVP)
    await b.idle(1)
    expect(b.out["run"] == RUN_HICCUP, f"mode change {b.out}")
    await b.step(fault_mode=0)
    await b.idle(1)
    expect(b.out["run"] == RUN_FAULT, f"mode change back {b.out}")


@cocotb.test()
async def test_new_faults(dut):
    """Configuration fault, shadow lock and stop, no phase left, and phase
    OCP with phase management on."""
    b = await new_bench(dut, seed=50)
    await b.power_up()

    # lock is no shutdown and clears with enable high
    await b.step(lock_evt=1)
    await b.idle(1)
    expect(b.out["fault"] == RPR and b.out["run"] == RUN_REGULATE and b.out["kill"] == 0, f"lock {b.out}")
    expect(b.out["fault_evt"] == RPR, "lock event")
    await b.idle(1)
    expect(b.out["fault_evt"] == 0, "event lasts one clock")
    await b.step(fault_clr=RPR)
    await b.idle(1)
    expect(b.out["fault"] == 0, "rpr clear with enable high")

    # a managed phase trip removes the phase only
    b.x.update(manage=1, ocp_phase_count=1)
    await b.current(2 % PHASES, 511)
    expect(b.out["phase_fault"] == 1 << (2 % PHASES) and b.out["fault"] == 0, f"managed phase {b.out}")
    expect(b.out["run"] == RUN_REGULATE, "managed phase stopped the rail")

    # no phase left
    await b.step(no_phase=1)
    await b.idle(1)
    expect(b.out["fault"] == NO_PHASE and b.out["run"] == RUN_FAULT, f"no phase {b.out}")
    await b.step(no_phase=0, sw_en=0)
    await b.step(fault_clr=NO_PHASE, phase_fault_clr=(1 << PHASES) - 1)
    await b.idle(1)
    expect(b.out["fault"] == 0 and b.out["phase_fault"] == 0 and b.out["run"] == RUN_OFF, f"cleared {b.out}")

    # no phase is not armed outside the running states
    await b.step(no_phase=1)
    await b.idle(3)
    expect(b.out["fault"] == 0, "no phase armed in OFF")
    await b.step(no_phase=0)

    # configuration fault and shadow stop latch in any state
    for flag, bit in (("cfg_fault", CFG), ("rpr_stop", RPR_STOP)):
        await b.step(**{flag: 1})
        await b.idle(1)
        expect(b.out["fault"] == bit and b.out["kill"] == 1 and b.out["run"] == RUN_FAULT, f"{flag}: {b.out}")
        await b.step(fault_clr=bit)
        await b.idle(1)
        expect(b.out["fault"] == 0, f"{flag} clear")


@cocotb.test()
async def test_fault_events(dut):
    """Event pulses mark a bit going from 0 to 1, once, and not a bit that an
    event keeps set through its own clear."""
    b = await new_bench(dut, seed=60)
    events = 0
    await b.step(adc_cause=1)
    await b.step()
    expect(b.out["fault_evt"] == ADC, f"adc event {b.out}")
    await b.step(adc_cause=1)
    await b.step()
    expect(b.out["fault_evt"] == 0, "event on a bit already set")
    await b.step(adc_cause=1, fault_clr=ADC)
    await b.step()
    expect(b.out["fault"] == ADC and b.out["fault_evt"] == 0, "event through a same-clock clear")
    await b.step(fault_clr=ADC)
    await b.step(adc_cause=1, cfg_fault=1)
    await b.step()
    expect(b.out["fault_evt"] == ADC | CFG, f"two events {b.out}")
    await b.step(fault_clr=ADC | CFG)
    await b.idle(2)

    # phase events
    b.x.update(ocp_phase_count=1, manage=1)
    await b.power_up()
    for phase in range(PHASES):
        await b.step(iph=[511] * PHASES, iph_vld=1, iph_tag=phase)
        await b.step()
        expect(b.out["phase_fault_evt"] == 1 << phase, f"phase event {phase}: {b.out}")
        events += 1
    expect(events == PHASES, "phase events")


def random_hiccup_inputs(b, rng):
    """Random traffic with the hiccup modes and the new fault inputs."""
    c = random_inputs(b, rng, quiet=True)
    # mostly a healthy input voltage, so that UVLO does not end every wait
    if "vin" in c and rng.random() < 0.9:
        c["vin"] = 600
    if rng.random() < 0.002:
        c["cfg_fault"] = 1
    if rng.random() < 0.002:
        c["lock_evt"] = 1
    if rng.random() < 0.001:
        c["rpr_stop"] = 1
    if rng.random() < (0.2 if b.x["no_phase"] else 0.001):
        c["no_phase"] = 1 - b.x["no_phase"]
    if rng.random() < 0.002:
        c["fault_mode"] = rng.randrange(1 << 11)
    if rng.random() < 0.002:
        c["manage"] = rng.randrange(2)
    # mostly enabled, so that hiccup restarts happen; a latched rail is
    # cleared now and then
    if rng.random() < 0.02:
        c["sw_en"] = int(rng.random() < 0.9)
        c["en_pin"] = int(rng.random() < 0.9)
    if b.out["run"] == RUN_FAULT and rng.random() < 0.02:
        c["sw_en"] = 0
        c["fault_clr"] = FAULT_ALL
    return c


@cocotb.test()
async def test_random_hiccup(dut):
    """Random traffic against the model with hiccup modes, short waits and
    retry limits, the new fault inputs and phase management."""
    rng = random.Random(2025)
    b = await new_bench(dut, seed=70)
    restarts = 0
    for block in range(12):
        config = random_config(rng)
        config.update(
            fault_mode=rng.choice((HICCUP_ABLE, HICCUP_ABLE, rng.randrange(1 << 11))),
            hiccup_wait=rng.choice((0, 1, 2, 5)),
            hiccup_retries=rng.choice((0, 1, 3, 15)),
            manage=rng.randrange(2),
        )
        b.x.update(config)
        for _ in range(1500):
            await b.step(**random_hiccup_inputs(b, rng))
            restarts += int(b.out["warn"] & WARN_HICCUP != 0)
        if block % 4 == 3:
            await b.reset(cycles=rng.randrange(1, 4))
    dut._log.info("random hiccup run: states %s, faults %#x, %d restarts", sorted(b.seen_states), b.seen_faults, restarts)
    expect(RUN_HICCUP in b.seen_states and RUN_FAULT in b.seen_states, b.seen_states)
    expect(restarts >= 20, f"only {restarts} hiccup restarts")
    expect(b.seen_faults & (RETRY | CFG | RPR | RPR_STOP | NO_PHASE) == RETRY | CFG | RPR | RPR_STOP | NO_PHASE, f"{b.seen_faults:#x}")
