import copy
import dataclasses
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import cover_points
from evr_model import LOCK_SET, NextBank, PidSettings, PidUnit, PidWriters, commit_lands, next_selection
from rpr_model import ShadowConfig, ShadowModel, UpdateInputs, shadow_pair, to_signed
from windup_guard import FIELDS as GUARD_FIELDS
from windup_guard import WORD_W as GUARD_W
from windup_guard import GuardFlags

CLOCK_NS = 3
FRAME = 16
# consecutive edges 0 are 9 to 23 clocks apart (update spacing)
GAP_MIN = 9
GAP_MAX = 23
ERR_MIN = -256
ERR_MAX = 255
DERATED_SET = LOCK_SET
BANKS = 8
INTEG_W = 36
DSTATE_W = 34
ERR_W = 9
SHADOW_INTEG_W = 20

# edges after which the bench drives each input, counted from edge 0
RECOMPUTE_EDGE = 2
MAIN_STATE_EDGE = 3
REANCHOR_EDGE = 4
NEXT_LIMIT_EDGE = 4
COMMAND_EDGE = 6
VOTE_EDGE = 7

LIMIT_FIELDS = {"imax": 18, "imin": 18, "umax": 16, "umin": 16}
SHADOW_PORTS = {"kp": "skp", "ki": "ski", "kd": "skd", "alpha": "salpha", "kaw": "skaw"}
OUTPUTS = {
    "rpr_duty_s7_o": 16,
    "rpr_vld_s7_o": 1,
    "rpr_rollback_o": 1,
    "rpr_rollback_integ_o": INTEG_W,
    "rpr_rollback_dstate_o": DSTATE_W,
    "rpr_rollback_err_o": ERR_W,
    "rpr_rollback_guard_o": GUARD_W,
    "rpr_lock_o": 1,
    "rpr_violation_o": 1,
    "rpr_reject_o": 1,
    "rpr_rollback_evt_o": 1,
    "rpr_lock_evt_o": 1,
    "rpr_stop_o": 1,
    "rpr_tmr_err_o": 1,
}
PULSES = ("rpr_violation_o", "rpr_reject_o", "rpr_rollback_evt_o", "rpr_lock_evt_o", "rpr_stop_o")
PULSE_FIELDS = {
    "rpr_violation_o": "violation",
    "rpr_reject_o": "reject",
    "rpr_rollback_evt_o": "rollback_evt",
    "rpr_lock_evt_o": "lock_evt",
    "rpr_stop_o": "stop",
}


def read(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._path} is {value}"
    return int(value)


def bits(value, width):
    return value & ((1 << width) - 1)


def net(dut, path):
    """An internal net by its dotted name, or None where the design has none."""
    handle = dut
    for name in path.split("."):
        try:
            handle = getattr(handle, name)
        except AttributeError:
            return None
    return handle


@dataclasses.dataclass
class Bank:
    kp: int = 2162
    ki: int = 6683
    kd: int = 22954
    alpha: int = 125823
    kaw: int = 1638
    imax: int = 16000
    imin: int = 0
    umax: int = 26000
    umin: int = 0


@dataclasses.dataclass
class Global:
    integ_start: int = 3300
    dmin: int = 0
    dmax: int = 0xCB00
    vin_nom: int = 600
    ff_en: int = 1
    guard: int = 64
    width: int = 3072
    fine: int = 16
    reject: int = 4
    relock: int = 1024
    enable: int = 1


def derated(bank):
    """A softer set for lock: half the proportional and derivative gains."""
    return dataclasses.replace(bank, kp=bank.kp // 2, kd=bank.kd // 2)


class Regs:
    """The applied registers as evr_regs presents them to the shadow: active
    sets, the bank select, commits, the recompute frame and lock."""

    def __init__(self, global_set=None, banks=None):
        self.active_global = global_set or Global()
        self.active_banks = banks or [Bank() for _ in range(BANKS)] + [derated(Bank())]
        self.bank = BANKS - 1
        self.applied_global = self.active_global
        self.applied_set = self.bank
        self.applied_bank = self.active_banks[self.bank]
        self.next_set = self.bank
        self.next_bank = self.applied_bank
        self.pending = None
        self.announce = None

    def commit(self, global_set=None, banks=None):
        """A commit that lands at the next edge 0 that is not held."""
        self.pending = (global_set or self.active_global, banks or list(self.active_banks))

    def switch(self, bank):
        """A bank change presented at the next edge 0."""
        self.announce = bank

    def edge0(self, hold, lock):
        """Edge 0 and the selection at edges 1 and 2 of one update. Returns
        (landed, recompute)."""
        self.applied_global = self.active_global
        if not hold:
            self.applied_set = self.next_set
            self.applied_bank = self.next_bank
        landed = commit_lands(self.pending is not None, hold)
        if landed:
            self.active_global, self.active_banks = self.pending
            self.pending = None
        if self.announce is not None:
            self.bank = self.announce
            self.announce = None
        self.next_set, recompute = next_selection(lock, self.bank, self.applied_set, landed)
        self.next_bank = self.active_banks[self.next_set]
        return landed, recompute

    def main_config(self):
        g = self.applied_global
        b = self.applied_bank
        return PidSettings(
            kp=b.kp, ki=b.ki, kd=b.kd, alpha=b.alpha, kaw=b.kaw, imax=b.imax, imin=b.imin,
            umax=b.umax, umin=b.umin, integ_start=g.integ_start, dmin=g.dmin, dmax=g.dmax,
            vin_nom=g.vin_nom, ff_en=g.ff_en,
        )

    def shadow_config(self):
        g = self.applied_global
        return ShadowConfig.from_main(
            self.main_config(), vin_nom=g.vin_nom, ff_en=g.ff_en, guard=g.guard, width=g.width,
            fine=g.fine, reject=g.reject, relock=g.relock, enable=g.enable,
        )


class Record:
    def __init__(self, err, main, vote, landed, recompute):
        self.err = err
        self.main = main
        self.vote = vote
        self.landed = landed
        self.recompute = recompute


class Bench:
    """Drives evr_rpr on the falling edge with the main compensator's nets,
    the applied registers and the transient inputs, and compares every
    output with the model in every clock."""

    def __init__(self, dut, seed, global_set=None, banks=None, check_nets=False):
        self.dut = dut
        self.check_nets = check_nets
        self.rng = random.Random(seed)
        self.noise_rng = random.Random(seed + 1000)
        self.guard_rng = random.Random(seed + 2000)
        self.model = ShadowModel()
        # the main compensator of the reference model and its state
        self.main_unit = PidUnit()
        self.main = self.main_unit.pid
        self.regs = Regs(global_set, banks)
        self.edges = 0
        self.events = {}
        self.expect = {name: 0 for name in OUTPUTS}
        self.records = []
        self.internal_checks = 0
        self.tmr_clock = None
        self.handback = None
        self.hold = False
        self.running = True
        self.repair_owed = False
        self.invariant_failures = []
        # the Vin code on the pins, and the channel register that holds it
        # for one clock before a strobe takes it
        self.vin_pins = 600
        self.vin_registered = 0

    # pins

    def set_pin(self, name, value, width=None):
        handle = getattr(self.dut, name)
        handle.value = bits(value, width or len(handle))

    def drive_config(self):
        g = self.regs.applied_global
        b = self.regs.applied_bank
        for name, width in LIMIT_FIELDS.items():
            self.set_pin(f"cfg_{name}_i", getattr(b, name), width)
        for name, port in SHADOW_PORTS.items():
            lower, upper = shadow_pair(getattr(b, name))
            self.set_pin(f"cfg_{port}_lo_i", lower, 10)
            self.set_pin(f"cfg_{port}_up_i", upper, 10)
        self.set_pin("cfg_integ_start_i", g.integ_start, 18)
        self.set_pin("cfg_dmin_i", g.dmin, 16)
        self.set_pin("cfg_dmax_i", g.dmax, 16)
        self.set_pin("cfg_vin_nom_i", g.vin_nom, 10)
        self.set_pin("cfg_ff_en_i", g.ff_en, 1)
        self.set_pin("cfg_rpr_guard_i", g.guard, 16)
        self.set_pin("cfg_rpr_width_i", g.width, 16)
        self.set_pin("cfg_rpr_fine_i", g.fine, 8)
        self.set_pin("cfg_rpr_reject_i", g.reject, 8)
        self.set_pin("cfg_rpr_relock_i", g.relock, 12)
        self.set_pin("cfg_rpr_en_i", g.enable, 1)

    def drive_next(self, bank, recompute, edge):
        """The recompute inputs in the clock before the edge that samples
        them: the flag and the next SKP words at edge 3, the next limits at
        edge 5."""
        if edge == RECOMPUTE_EDGE:
            self.set_pin("regs_recompute_i", int(recompute), 1)
        if not recompute:
            return
        if edge == RECOMPUTE_EDGE:
            lower, upper = shadow_pair(bank.kp)
            self.set_pin("cfg_next_skp_lo_i", lower, 10)
            self.set_pin("cfg_next_skp_up_i", upper, 10)
        else:
            self.set_pin("cfg_next_imax_i", bank.imax, 18)
            self.set_pin("cfg_next_imin_i", bank.imin, 18)

    def noise(self):
        """Inputs that are sampled at one edge only get random values in
        every other clock."""
        rng = self.noise_rng
        dut = self.dut
        dut.adc_err_code_i.value = rng.getrandbits(9)
        dut.run_i.value = rng.getrandbits(1)
        dut.tre_handback_i.value = 0
        dut.tre_preset_i.value = rng.getrandbits(INTEG_W)
        dut.tre_active_i.value = rng.getrandbits(1)
        dut.pid_integ_i.value = rng.getrandbits(INTEG_W)
        dut.pid_dstate_i.value = rng.getrandbits(34)
        dut.pid_duty_s6_i.value = rng.getrandbits(16)
        dut.cfg_next_skp_lo_i.value = rng.getrandbits(10)
        dut.cfg_next_skp_up_i.value = rng.getrandbits(10)
        dut.cfg_next_imax_i.value = rng.getrandbits(18)
        dut.cfg_next_imin_i.value = rng.getrandbits(18)
        dut.regulate_i.value = self.guard_rng.getrandbits(1)
        dut.ref_value_i.value = self.guard_rng.getrandbits(28)
        dut.cfg_vid_i.value = self.guard_rng.getrandbits(12)
        dut.cfg_dvid_slew_i.value = self.guard_rng.getrandbits(18)

    def drive_level_reference(self):
        """The windup guard inputs with the reference on the applied VID, so
        neither ramp flag is set whatever the run state. Returns the flags
        that the model's guards take from them."""
        vid = self.guard_rng.getrandbits(12)
        regulate = self.guard_rng.getrandbits(1)
        slew = self.guard_rng.choice((0, self.guard_rng.getrandbits(18)))
        self.dut.regulate_i.value = regulate
        self.dut.cfg_vid_i.value = vid
        self.dut.ref_value_i.value = vid << 16
        self.dut.cfg_dvid_slew_i.value = slew
        return GuardFlags.sampled(regulate, vid << 16, vid, slew, False)

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("upd_i", "upd_s0_i", "adc_err_code_i", "err_s0_i", "run_i", "vin_vld_i", "pid_duty_s6_i",
                     "pid_vld_s6_i",
                     "pid_integ_i", "pid_dstate_i", "regs_recompute_i", "regs_commit_i",
                     "tre_active_i", "tre_handback_i", "tre_preset_i", "cfg_next_skp_lo_i", "cfg_next_skp_up_i",
                     "cfg_next_imax_i", "cfg_next_imin_i", "pid_state_err_i", "pid_guard_i"):
            getattr(dut, name).value = 0
        self.drive_level_reference()
        self.drive_config()
        self.set_pin("adc_vin_code_i", self.vin_pins, 10)
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.check_outputs("in reset")
        dut.rst_n.value = 1

    # checks

    def check_outputs(self, when=None):
        when = when or f"after edge {self.edges}"
        for name, width in OUTPUTS.items():
            seen = read(getattr(self.dut, name))
            want = bits(self.expect[name], width)
            if name == "rpr_tmr_err_o" and self.tmr_clock is not None:
                want = int(self.edges == self.tmr_clock)
            assert seen == want, f"{name} {seen} != {want} {when}; {self.describe()}"

    def describe(self, index=-1):
        if not self.records:
            return "no update yet"
        record = self.records[index]
        vote = record.vote
        main = record.main
        return (f"update {index % len(self.records)}: e={record.err} main duty {main.duty} integ {main.integ >> 16} "
                f"writer {main.writer}; {vote.case}, event {vote.event}{' held' if vote.hold else ''}, "
                f"duty lo {vote.lower.duty} up {vote.upper.duty}, L {vote.bound_lo} U {vote.bound_up}, "
                f"integ lo {vote.lower.integ} up {vote.upper.integ}, D lo {vote.lower.dstate} "
                f"up {vote.upper.dstate}, u lo {vote.lower.u} up {vote.upper.u}, counts {vote.counts}")

    def check_internal(self, vote):
        """Channel state after edge 8 and the bounds, by the names the
        specification gives to the testbench."""
        if not self.check_nets:
            return
        dut = self.dut
        where = f"end of update {len(self.records) - 1}; {self.describe()}"
        expected = {}
        for name, result in (("lower", vote.lower), ("upper", vote.upper)):
            state = self.model.channels[name[:2]]
            expected[f"u_{name}.integ"] = (state.integ, SHADOW_INTEG_W)
            expected[f"u_{name}.dstate"] = (state.dstate, 19)
            expected[f"u_{name}.saterr"] = (state.saterr, 18)
            expected[f"u_{name}.duty_o"] = (result.duty, 0)
            for field, (bit, width) in GUARD_FIELDS.items():
                value = (self.model.guards[name[:2]].word >> bit) & ((1 << width) - 1)
                expected[f"u_{name}.u_step.u_guard.{field}"] = (value, 0)
        expected["u_vote.bound_lo"] = (vote.bound_lo, 18)
        expected["u_vote.bound_up"] = (vote.bound_up, 18)
        # voter state without bit 0, whose clock the specification leaves open
        model = self.model
        state = (int(model.lock) << 26 | model.violation_run << 24 | model.reject_run << 15
                 | model.rollback_count << 13 | model.relock_window << 1)
        expected["u_vote.u_state.u_copy0.q"] = (state, 0)
        missing = [path for path in expected if net(dut, path) is None]
        assert not missing, f"nets named by the specification not found: {missing}"
        for path, (want, width) in expected.items():
            raw = read(net(dut, path))
            if path.startswith("u_vote.u_state"):
                raw &= ~1
            seen = to_signed(raw, width) if width else raw
            assert seen == want, f"{path} {seen} != {want}, {where}"
        self.internal_checks += 1

    def schedule(self, edge, action):
        self.events.setdefault(edge, []).append(action)

    def expect_at(self, edge, **values):
        def action():
            self.expect.update(values)

        self.schedule(edge, action)

    async def clock(self, noise=True):
        """Drive at the falling edge and check the outputs once the new
        inputs have settled, so rpr_lock_o is seen to follow regs_commit_i
        within the clock."""
        pins = self.vin_pins if self.dut.rst_n.value == 1 else 0
        await FallingEdge(self.dut.clk)
        self.vin_registered = pins
        self.edges += 1
        if noise:
            self.noise()
        for action in self.events.pop(self.edges, []):
            action()
        await Timer(1, unit="ps")
        self.check_outputs()

    # one update

    async def update(self, err, gap=FRAME, running=None, hold=None, handback=None, vin=None, cut=None,
                     main_upset=None, state_err=None):
        """One update: adc_upd in this clock, edge 0 at the next rising edge,
        then gap - 1 more clocks, or cut clocks in all for an update that a
        reset ends. main_upset (edge, flip) flips bits of the main integrator
        after that edge of this update. state_err is the edge of this update,
        0 to gap - 1, that samples a pulse on pid_state_err_i. Returns its
        record."""
        assert GAP_MIN <= gap <= GAP_MAX
        dut = self.dut
        rng = self.rng
        running = self.running if running is None else running
        hold = self.hold if hold is None else hold
        vin = rng.randint(500, 700) if vin is None else vin
        # the strobe of this update takes the code that was on the pins in
        # the clock before, and vin goes on the pins for the next update
        captured = self.vin_registered
        self.vin_pins = vin
        err = max(ERR_MIN, min(ERR_MAX, err))
        lock_before = self.model.lock

        # edge 0: applied registers, commit, selection
        landed, recompute = self.regs.edge0(hold, lock_before and not self.exit_pending())
        main_cfg = self.regs.main_config()
        shadow_cfg = self.regs.shadow_config()
        next_bank = self.regs.next_bank
        next_pair = shadow_pair(next_bank.kp)

        if self.model.rollback_pending:
            self.main_unit.request_rollback(self.model.rollback_integ, self.model.rollback_dstate,
                                            self.model.rollback_err, self.model.rollback_guard)
        flags = self.drive_level_reference()
        writers = PidWriters(hold=hold, handback=handback, recompute=self.model.recompute_pending,
                             regulate=flags.regulate)
        main = self.main_unit.update(err, running, captured, main_cfg, writers,
                                     NextBank(next_bank.kp, next_bank.imax, next_bank.imin))
        upset_integ = None
        if main_upset is not None:
            # the command and the re-anchor sample of this update are taken
            # from the clean value at edge 4
            upset_edge, flip = main_upset
            assert upset_edge >= REANCHOR_EDGE, "an upset before edge 4 changes this update's command"
            self.main.integ = to_signed(self.main.integ ^ flip, INTEG_W)
            upset_integ = self.main.integ
        inputs = UpdateInputs(
            running=running, vin=captured, hold=hold, handback=handback, recompute=recompute,
            next_kp=next_pair, next_imax=next_bank.imax, next_imin=next_bank.imin, commit=landed,
            main_duty=main.duty, main_integ=main.integ, main_dstate=main.dstate, main_guard=main.guard,
            regulate=flags.regulate,
            state_err=self.repair_owed or (state_err is not None and state_err <= VOTE_EDGE
                                           and not (state_err == 0 and self.model.rollback_pending)),
        )
        self.repair_owed = False
        before = copy.deepcopy(self.model)
        vote = self.model.update(err, shadow_cfg, inputs)
        repair_edge = None
        if state_err is not None and state_err > VOTE_EDGE:
            # after the vote: requested at once after an open vote, dropped
            # when a request is already set, otherwise left to the next vote
            is_open = shadow_cfg.enable and not vote.lock and not vote.reject and not vote.rollback
            if is_open and state_err < gap:
                self.model = before
                vote = self.model.update(err, shadow_cfg, dataclasses.replace(inputs, state_err=True))
                repair_edge = state_err
            elif shadow_cfg.enable and not vote.lock and not vote.rollback:
                self.repair_owed = True
        record = Record(err, main, vote, landed, recompute)
        self.records.append(record)

        dut.upd_i.value = 1
        dut.run_i.value = int(running)
        dut.adc_err_code_i.value = bits(err, 9)
        dut.adc_vin_code_i.value = vin
        dut.vin_vld_i.value = 1
        dut.tre_active_i.value = int(hold)
        dut.tre_handback_i.value = int(handback is not None)
        if handback is not None:
            dut.tre_preset_i.value = bits(handback, INTEG_W)
        edge0 = self.edges + 1

        def at_edge0():
            dut.upd_i.value = 0
            dut.upd_s0_i.value = 1
            dut.vin_vld_i.value = 0
            dut.err_s0_i.value = bits(err, 9)
            dut.regs_commit_i.value = int(landed)
            dut.regs_recompute_i.value = 0
            self.drive_config()

        def at_edge1():
            dut.upd_s0_i.value = 0
            dut.regs_commit_i.value = 0
            # the main's guard word holds from its edge 1 to the next
            dut.pid_guard_i.value = main.guard

        def at_recompute():
            self.drive_next(next_bank, recompute, RECOMPUTE_EDGE)

        def at_limits():
            self.drive_next(next_bank, recompute, NEXT_LIMIT_EDGE)

        def at_state():
            dut.pid_integ_i.value = bits(main.integ, INTEG_W)
            dut.pid_dstate_i.value = bits(main.dstate, 34)

        def at_command():
            dut.pid_duty_s6_i.value = main.duty
            dut.pid_vld_s6_i.value = 1

        rollback_values = dict(rpr_rollback_o=1, rpr_rollback_integ_o=vote.rollback_integ,
                               rpr_rollback_dstate_o=vote.rollback_dstate, rpr_rollback_err_o=vote.rollback_err,
                               rpr_rollback_guard_o=vote.rollback_guard)

        def at_vote():
            dut.pid_vld_s6_i.value = 0
            values = {name: int(getattr(vote, field)) for name, field in PULSE_FIELDS.items()}
            values.update(rpr_duty_s7_o=vote.duty, rpr_vld_s7_o=1, rpr_lock_o=int(vote.lock))
            if repair_edge is None:
                values.update(rollback_values if vote.rollback else dict(rpr_rollback_o=0))
            else:
                values.update(rpr_rollback_evt_o=0, rpr_rollback_o=0)
            self.expect.update(values)
            self.check_invariants(vote, main)

        def after_vote():
            self.expect.update({name: 0 for name in PULSES}, rpr_vld_s7_o=0)

        def at_repair():
            self.expect.update(rollback_values, rpr_rollback_evt_o=1)

        def after_repair():
            self.expect.update(rpr_rollback_evt_o=0)

        def pulse(level):
            dut.pid_state_err_i.value = level

        self.schedule(edge0, at_edge0)
        self.expect_at(edge0, rpr_rollback_o=0)
        self.schedule(edge0 + 1, at_edge1)
        if lock_before and not self.model.lock and vote.case != "lock_entry":
            self.expect_at(edge0, rpr_lock_o=0)
        self.schedule(edge0 + RECOMPUTE_EDGE, at_recompute)
        self.schedule(edge0 + NEXT_LIMIT_EDGE, at_limits)
        self.schedule(edge0 + MAIN_STATE_EDGE, at_state)
        self.schedule(edge0 + COMMAND_EDGE, at_command)
        self.schedule(edge0 + VOTE_EDGE, at_vote)
        if upset_integ is not None:
            self.schedule(edge0 + upset_edge, lambda: setattr(dut.pid_integ_i, "value", bits(upset_integ, INTEG_W)))
        self.schedule(edge0 + VOTE_EDGE + 1, after_vote)
        if repair_edge is not None:
            self.schedule(edge0 + repair_edge, at_repair)
            self.schedule(edge0 + repair_edge + 1, after_repair)
            # the re-anchor of the open vote is overwritten at the next edge 0
        else:
            self.schedule(edge0 + gap - 1, lambda: self.check_internal(vote))
        if state_err is not None:
            if state_err == 0:
                pulse(1)
            else:
                self.schedule(edge0 + state_err - 1, lambda: pulse(1))
            self.schedule(edge0 + state_err, lambda: pulse(0))

        await self.clock(noise=False)
        dut.tre_handback_i.value = 0
        for _ in range((gap if cut is None else cut) - 1):
            await self.clock()
        return record

    def exit_pending(self):
        """A commit that lands at the coming edge 0 ends lock at edge 1,
        before evr_regs selects the set for the next update."""
        return commit_lands(self.regs.pending is not None, self.hold)

    def check_invariants(self, vote, main):
        """The voter never passes a command outside accepted bounds."""
        if vote.case in ("reject", "lock_reject", "disabled"):
            return
        if vote.case in ("violation", "lock_entry") and not vote.bound_lo <= main.duty <= vote.bound_up:
            cover_points.sample("invariant.vote_replaced", "replaced")
        if not vote.bound_lo <= vote.duty <= vote.bound_up:
            self.invariant_failures.append((len(self.records) - 1, vote.case, vote.duty, vote.bound_lo, vote.bound_up))

    async def settle(self):
        for _ in range(FRAME):
            await self.clock()

    async def reset(self, clocks):
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(100, unit="ps")
        self.events.clear()
        self.expect = {name: 0 for name in OUTPUTS}
        self.check_outputs("in reset")
        self.model.reset()
        self.main_unit.reset()
        self.hold = False
        # the strobes and the main's nets restart with their units
        for name in ("upd_i", "upd_s0_i", "vin_vld_i", "pid_vld_s6_i", "pid_duty_s6_i", "pid_integ_i",
                     "pid_dstate_i", "regs_commit_i", "regs_recompute_i", "tre_handback_i", "tre_active_i",
                     "pid_guard_i"):
            getattr(self.dut, name).value = 0
        for _ in range(clocks):
            await self.clock()
        self.dut.rst_n.value = 1

    # upsets

    def deposit_channel(self, name, value, field="integ"):
        """Write a channel integrator, derivative state or saturation error
        between two updates."""
        width = {"integ": SHADOW_INTEG_W, "dstate": 19, "saterr": 18}[field]
        unit = self.dut.u_lower if name == "lo" else self.dut.u_upper
        getattr(unit, field).value = bits(value, width)
        setattr(self.model.channels[name], field, to_signed(value, width))

    def deposit_main(self, flip):
        """Flip bits of the main integrator between two updates, as a
        deposit into evr_pid would show on pid_integ."""
        self.main.integ = to_signed(self.main.integ ^ flip, INTEG_W)
        self.dut.pid_integ_i.value = bits(self.main.integ, INTEG_W)

    # summaries

    def counts(self, since=0):
        records = self.records[since:]
        return {
            "violations": sum(r.vote.violation for r in records),
            "rejections": sum(r.vote.reject for r in records),
            "rollbacks": sum(r.vote.rollback_evt for r in records),
            "locks": sum(r.vote.case == "lock_entry" for r in records),
            "stops": sum(r.vote.stop for r in records),
            "lock_evts": sum(r.vote.lock_evt for r in records),
        }

    def assert_fault_free(self, since=0, what=""):
        counts = self.counts(since)
        cases = {}
        for n, record in enumerate(self.records[since:], since):
            if record.vote.violation or record.vote.reject:
                cases.setdefault(record.vote.case, n)
        details = "; ".join(self.describe(n) for n in list(cases.values())[:2])
        assert counts["violations"] == 0 and counts["rejections"] == 0, (
            f"{what}: fault-free run gave {counts}; {details}"
        )
        assert not self.invariant_failures, f"{what}: command outside bounds {self.invariant_failures[:3]}"


def err_walk(rng, err, step, limit):
    err += rng.randint(-step, step)
    if abs(err) > limit:
        err -= (limit // 4) * (1 if err > 0 else -1)
    return max(ERR_MIN, min(ERR_MAX, err))


async def regulate(bench, count, err=0, step=3, limit=20):
    """Updates of steady regulation around a small error."""
    for _ in range(count):
        err = err_walk(bench.rng, err, step, limit)
        await bench.update(err)
    return err


async def started(dut, seed, global_set=None, banks=None, check_nets=False):
    bench = Bench(dut, seed, global_set, banks, check_nets)
    await bench.start()
    await bench.update(0, running=False)
    return bench


def tame_bank(rng):
    """Coefficients around the reset bank, positive as a stable loop has them."""
    imin = rng.randint(-4000, 4000)
    umin = rng.randint(0, 2000)
    return Bank(
        kp=rng.randint(1000, 4000),
        ki=rng.randint(2000, 12000),
        kd=rng.randint(10000, 30000),
        alpha=rng.randint(100000, 128000),
        kaw=rng.randint(0, 4000),
        imax=rng.randint(imin + 8000, 30000),
        imin=imin,
        umax=rng.randint(umin + 20000, 40000),
        umin=umin,
    )


def any_bank(rng):
    """Every field over its whole range."""
    return Bank(
        kp=rng.randint(-(1 << 17), (1 << 17) - 1),
        ki=rng.randint(-(1 << 17), (1 << 17) - 1),
        kd=rng.randint(-(1 << 17), (1 << 17) - 1),
        alpha=rng.randint(-(1 << 17), (1 << 17) - 1),
        kaw=rng.randint(-(1 << 17), (1 << 17) - 1),
        imax=rng.randint(-(1 << 17), (1 << 17) - 1),
        imin=rng.randint(-(1 << 17), (1 << 17) - 1),
        umax=rng.getrandbits(16),
        umin=rng.getrandbits(16),
    )


def any_global(rng):
    return Global(
        integ_start=rng.randint(-(1 << 17), (1 << 17) - 1),
        dmin=rng.getrandbits(16),
        dmax=rng.getrandbits(16),
        vin_nom=rng.getrandbits(10),
        ff_en=rng.getrandbits(1),
        guard=rng.choice((rng.getrandbits(16), rng.randint(0, 200))),
        width=rng.choice((rng.getrandbits(16), rng.randint(0, 4000))),
        fine=rng.getrandbits(8),
        reject=rng.getrandbits(8),
        relock=rng.choice((0, rng.getrandbits(12), rng.randint(1, 40))),
        enable=int(rng.random() < 0.9),
    )


@cocotb.test()
async def test_reset_state(dut):
    """Every output is zero in reset and stays zero without updates."""
    bench = Bench(dut, 1)
    await bench.start()
    for _ in range(3 * FRAME):
        await bench.clock()


@cocotb.test()
async def test_testbench_nets(dut):
    """The channel states, commands, bounds and voter state that the
    specification names for the testbench follow the model through
    regulation, a commit, a violation, a rollback and a rejection."""
    bench = await started(dut, 19, check_nets=True)
    await regulate(bench, 20)
    bench.regs.commit(banks=[tame_bank(bench.rng) for _ in range(BANKS)] + [derated(Bank())])
    await regulate(bench, 10)
    bench.deposit_main(MAIN_UPSET)
    await regulate(bench, 10)
    bench.deposit_channel("up", bench.model.channels["up"].integ + 5000)
    await regulate(bench, 10)
    await bench.settle()
    assert bench.internal_checks >= 50, f"{bench.internal_checks} updates checked"


@cocotb.test()
async def test_regulation_fault_free(dut):
    """Steady regulation at the reset bank and at random tame banks: no
    violation, no rejection, every output bit exact."""
    bench = await started(dut, 2)
    err = await regulate(bench, 150)
    for _ in range(3):
        bench.regs.commit(banks=[tame_bank(bench.rng) for _ in range(BANKS)] + [derated(Bank())])
        err = await regulate(bench, 100, err, step=4, limit=30)
    await bench.settle()
    bench.assert_fault_free(what="regulation")
    closes = sum(r.vote.case == "close" for r in bench.records)
    assert closes > len(bench.records) // 2, f"re-anchored on only {closes} of {len(bench.records)} updates"


RAMP = 6
MAIN_UPSET = 1 << 28


async def hold_rail(bench, code, count):
    """Walk the error to the code at RAMP codes per update, about what the
    output capacitor allows, and hold it there."""
    err = bench.records[-1].err if bench.records else 0
    while err != code:
        err = max(err - RAMP, min(err + RAMP, code))
        await bench.update(err)
    return [await bench.update(code) for _ in range(count)]


@cocotb.test()
async def test_saturation_rails(dut):
    """The error held at +255 and at -256 with the reset bank, then
    recovery: the output clamp and the anti-windup act in the main and in
    both channels with no violation and no rejection."""
    bench = await started(dut, 3)
    await regulate(bench, 20)
    high = await hold_rail(bench, ERR_MAX, 200)
    await hold_rail(bench, 0, 60)
    low = await hold_rail(bench, ERR_MIN, 200)
    await hold_rail(bench, 0, 80)
    await bench.settle()
    # the anti-windup takes P + I, which stays below UMAX at +255 with the
    # reset bank, so only the clamp of u is seen there
    assert any(r.main.uc != r.main.u for r in high), "the output never saturated at +255"
    assert any(r.main.saterr for r in low), "the output never saturated at -256"
    bench.assert_fault_free(what="saturation at both rails")


@cocotb.test()
async def test_rail_codes_integrator_clamped(dut):
    """Error codes at the window rail while the integrator is clamped: +255
    with the main integrator held on IMAX, then, after a reset, -256 with it
    held on IMIN, each from an integrator that starts on its clamp. The
    anti-windup gain is 0, so only the clamp holds the integrator."""
    start = Global().integ_start
    ceiling = Bank(imax=start, kaw=0)
    bench = await started(dut, 4, banks=[ceiling] * BANKS + [derated(ceiling)])
    await regulate(bench, 10, step=1, limit=2)
    high = await hold_rail(bench, ERR_MAX, 150)
    await hold_rail(bench, 0, 20)
    assert all(r.main.integ == start << 16 for r in high), "the integrator left IMAX at +255"
    bench.assert_fault_free(what="+255 with the integrator on IMAX")

    since = len(bench.records)
    await bench.reset(2)
    floor = Bank(imin=start, kaw=0)
    bench.regs = Regs(banks=[floor] * BANKS + [derated(floor)])
    await bench.update(0, running=False)
    await regulate(bench, 10, step=1, limit=2)
    low = await hold_rail(bench, ERR_MIN, 150)
    await hold_rail(bench, 0, 20)
    await bench.settle()
    assert all(r.main.integ == start << 16 for r in low), "the integrator left IMIN at -256"
    bench.assert_fault_free(since=since, what="-256 with the integrator on IMIN")


@cocotb.test()
async def test_dr06_saturation_rounded_terms(dut):
    """DR-06: e = +200 with the command clamped well below the sum (u about
    0.40 of full scale against a clamp of 0.25) and an open integrator
    range, so the anti-windup subtracts a large clamped command. The pair
    must neither invert nor be rejected, through saturation and recovery."""
    bank = Bank(kp=9600, ki=4000, kd=8000, alpha=110000, kaw=1638, imax=60000, imin=-20000, umax=16384, umin=0)
    bench = await started(dut, 5, banks=[bank] * BANKS + [derated(bank)])
    await regulate(bench, 10)
    sat = await hold_rail(bench, 200, 150)
    await hold_rail(bench, 0, 10)
    clamped = sum(r.main.uc == bank.umax << 16 for r in sat)
    assert clamped == len(sat), f"the command was clamped on only {clamped} updates at e = +200"
    peak = max(r.main.u for r in bench.records) / (1 << 16) / 65536
    assert peak > 0.375, f"the sum peaked at {peak:.3f} of full scale against a clamp of 0.25"
    await regulate(bench, 100)
    await bench.settle()
    inverted = [n for n, r in enumerate(bench.records) if r.vote.inverted]
    assert not inverted, f"bounds inverted on updates {inverted[:10]}"
    bench.assert_fault_free(what="DR-06 saturation")


@cocotb.test()
async def test_bank_switch(dut):
    """Bank changes announced one update ahead, down and up, while
    regulating: both channels recompute with the other channel's terms and
    nothing is flagged."""
    rng = random.Random(6)
    banks = [tame_bank(rng) for _ in range(BANKS)] + [derated(Bank())]
    bench = await started(dut, 6, banks=banks)
    err = await regulate(bench, 40)
    for bank in (3, 2, 7, 0, 5):
        bench.regs.switch(bank)
        err = await regulate(bench, 30, err, step=5, limit=40)
    await bench.settle()
    switches = [n for n, r in enumerate(bench.records) if r.recompute]
    assert len(switches) == 5, f"recompute frames on updates {switches}"
    bench.assert_fault_free(what="bank switch")


@cocotb.test()
async def test_commit_while_regulating(dut):
    """Commits of new gains, limits and shadow settings on the bank in use
    while regulating, with the error moving."""
    bench = await started(dut, 7)
    rng = bench.rng
    err = await regulate(bench, 40)
    for _ in range(6):
        banks = list(bench.regs.active_banks)
        banks[BANKS - 1] = tame_bank(rng)
        bench.regs.commit(banks=banks)
        err = await regulate(bench, 25, err, step=6, limit=40)
    await bench.settle()
    landed = [n for n, r in enumerate(bench.records) if r.landed]
    assert len(landed) == 6, f"commits landed on updates {landed}"
    assert all(bench.records[n].recompute for n in landed), "a landing without its recompute frame"
    bench.assert_fault_free(what="commit while regulating")


@cocotb.test()
async def test_dr04_commit_with_bank_switch(dut):
    """DR-04: a commit that lands on the update of an announced bank change,
    and one that lands on the update after it, so two recompute frames
    follow each other."""
    rng = random.Random(8)
    banks = [tame_bank(rng) for _ in range(BANKS)] + [derated(Bank())]
    bench = await started(dut, 8, banks=banks)
    err = await regulate(bench, 40)
    for bank in (4, 6, 1, 3, 0, 5):
        new_banks = list(bench.regs.active_banks)
        new_banks[bank] = tame_bank(rng)
        bench.regs.switch(bank)
        bench.regs.commit(banks=new_banks)
        err = await regulate(bench, 20, err, step=5, limit=40)
    for bank in (2, 7, 4):
        bench.regs.switch(bank)
        err = await regulate(bench, 1, err)
        bench.regs.commit(banks=[tame_bank(rng) for _ in range(BANKS)] + [derated(Bank())])
        err = await regulate(bench, 30, err, step=5, limit=40)
    await bench.settle()
    both = [n for n, r in enumerate(bench.records) if r.landed and r.recompute]
    assert len(both) == 9, f"commit and recompute together on updates {both}"
    bench.assert_fault_free(what="commit with a bank switch")


@cocotb.test()
async def test_dvid_and_soft_start(dut):
    """Soft start from the start value with the error falling as the
    reference ramps, then DVID steps up and down, seen as a steady error
    while the reference slews."""
    bench = await started(dut, 9, global_set=Global(integ_start=1500))
    for _ in range(5):
        await bench.update(0, running=False)
    # soft start: the output lags the ramp by a few codes
    err = 0
    for n in range(120):
        err = max(0, min(30, err + bench.rng.randint(-1, 2))) if n < 100 else err_walk(bench.rng, err, 2, 10)
        await bench.update(err)
    for offset in (12, -12, 25, -25):
        for _ in range(60):
            await bench.update(offset + bench.rng.randint(-2, 2))
        await regulate(bench, 40)
    await bench.settle()
    starts = [r for r in bench.records if r.vote.event == "start"]
    assert len(starts) >= 5, "no start-value updates"
    bench.assert_fault_free(what="soft start and DVID")


@cocotb.test()
async def test_handback_preset(dut):
    """Transient overrides of several lengths: the integrators hold, then
    the hand-back preset is taken by the main and, in their own rounding,
    by both channels."""
    bench = await started(dut, 10)
    rng = bench.rng
    err = await regulate(bench, 40)
    for length in (1, 3, 8, 15):
        bench.hold = True
        for _ in range(length):
            await bench.update(rng.randint(40, 120))
        bench.hold = False
        preset = bench.main.integ + (rng.randint(-300, 900) << 16) + rng.getrandbits(16)
        await bench.update(rng.randint(0, 40), handback=preset)
        err = await regulate(bench, 30, err)
    await bench.settle()
    handbacks = [r for r in bench.records if r.vote.event == "handback"]
    holds = [r for r in bench.records if r.vote.hold]
    assert len(handbacks) == 4 and len(holds) == 27, f"{len(handbacks)} hand-backs, {len(holds)} held updates"
    bench.assert_fault_free(what="hand-back")



async def until_case(bench, cases, limit, err=0):
    """Regulate until an update's vote is one of the cases."""
    for _ in range(limit):
        err = err_walk(bench.rng, err, 2, 10)
        record = await bench.update(err)
        if record.vote.case in cases:
            return record
    raise AssertionError(f"no {cases} vote within {limit} updates; {bench.describe()}")


@cocotb.test()
async def test_dr07_inverted_bounds_then_main_upset(dut):
    """DR-07: the high bit and the sign bit of the upper channel's
    integrator flip, which inverts the bounds. The pair is rejected and both
    channels are re-anchored on that update, so a later upset in the main
    integrator is still caught."""
    bench = await started(dut, 11)
    await regulate(bench, 40)
    upper = bench.model.channels["up"].integ
    bench.deposit_channel("up", upper ^ (1 << 19) ^ (1 << 18))
    record = await bench.update(0)
    assert record.vote.inverted and record.vote.case == "reject", f"deposit gave {bench.describe()}"
    after = await bench.update(1)
    assert after.vote.case == "close", f"the pair was not repaired: {bench.describe()}"
    await regulate(bench, 10)

    before = len(bench.records)
    bench.deposit_main(MAIN_UPSET)
    caught = await bench.update(0)
    assert caught.vote.case == "violation", f"main upset not caught: {bench.describe()}"
    assert caught.vote.duty == caught.vote.mid != caught.main.duty
    await regulate(bench, 20)
    await bench.settle()
    counts = bench.counts(before)
    assert counts["rollbacks"] == 1 and counts["rejections"] == 0, counts


@cocotb.test()
async def test_main_upset_after_reanchor_sample(dut):
    """An upset of the main integrator that lands after edge 4, when the
    command of the update has been formed and the re-anchor has sampled the
    main state, and before the vote. A close vote must not carry it into the
    channels, so the next update shows a violation."""
    bench = await started(dut, 20)
    await regulate(bench, 30)
    missed = []
    for edge in (4, 5):
        record = await bench.update(0, main_upset=(edge, MAIN_UPSET))
        assert record.vote.case == "close", f"the upset update was not re-anchored: {bench.describe()}"
        after = [await bench.update(0) for _ in range(2)]
        if not any(r.vote.violation for r in after):
            missed.append((edge, [r.vote.case for r in after], bench.describe()))
        await regulate(bench, 20)
    await bench.settle()
    assert not missed, f"upsets after edge 4 not flagged within two updates: {missed}"


@cocotb.test()
async def test_main_upset_in_saturation(dut):
    """An upset of the main integrator while the error sits at +255 and the
    command is held in the output clamp, where the pair is at its widest.
    The clamped command does not show the upset, so the vote passes it; the
    upset must still be flagged within two updates of the clamp releasing
    the command, when it moves the output."""
    bank = Bank(umax=18000)
    bench = await started(dut, 23, banks=[bank] * BANKS + [derated(bank)])
    await regulate(bench, 10)
    held = await hold_rail(bench, ERR_MAX, 250)
    assert all(r.main.uc != r.main.u for r in held[-10:]), "the command is not in the output clamp at +255"
    upset_at = len(bench.records)
    bench.deposit_main(1 << 25)
    await hold_rail(bench, ERR_MAX, 5)
    await hold_rail(bench, 0, 30)
    await bench.settle()
    records = bench.records
    adopted = next((n for n in range(upset_at, len(records)) if records[n].vote.reanchor == "both"), None)
    released = next(n for n in range(upset_at, len(records)) if records[n].main.uc == records[n].main.u)
    flagged = [n for n in range(upset_at, len(records)) if records[n].vote.violation]
    width = records[upset_at].vote.bound_up - records[upset_at].vote.bound_lo
    dut._log.info("upset before update %d in a pair %d wide, first re-anchor %s, clamp released by %d, "
                  "violations on %s", upset_at, width, adopted, released, flagged)
    assert flagged and flagged[0] <= released + 2, (
        f"an upset of 512 duty LSB before update {upset_at}, in a pair {width} duty words wide, was not flagged "
        f"by two updates after the clamp released the command (update {released}); it was taken into both "
        f"channels by the re-anchor of update {adopted}"
    )


@cocotb.test()
async def test_main_dstate_upset_in_saturation(dut):
    """An upset of 256 duty LSB in the main derivative state while the
    command is held in the output clamp: the command does not show it, and
    the state check must flag it on the first update that uses it, with no
    re-anchor carrying it into the channels."""
    bank = Bank(umax=18000)
    bench = await started(dut, 27, banks=[bank] * BANKS + [derated(bank)])
    await regulate(bench, 10)
    held = await hold_rail(bench, ERR_MAX, 250)
    assert all(r.main.uc != r.main.u for r in held[-10:]), "the command is not in the output clamp at +255"
    upset_at = len(bench.records)
    bench.main.dstate = to_signed(bench.main.dstate + (1 << 24), 34)
    after = await hold_rail(bench, ERR_MAX, 5)
    await bench.settle()
    first = after[0]
    assert first.main.uc != first.main.u, "the upset update left the output clamp"
    assert first.vote.violation and not first.vote.state_ok, f"not flagged: {bench.describe(upset_at)}"
    assert first.vote.reanchor is None, "the upset was re-anchored into the channels"


@cocotb.test()
async def test_main_dstate_upset(dut):
    """A single upset of a high bit of the main derivative state is a
    transient fault: it must be caught at once, and it must not lock the
    loop, which is kept for a persistent fault."""
    bench = await started(dut, 25)
    await regulate(bench, 30)
    since = len(bench.records)
    bench.main.dstate = to_signed(bench.main.dstate ^ (1 << 30), 34)
    await regulate(bench, 40)
    await bench.settle()
    records = bench.records[since:]
    cases = [r.vote.case for r in records]
    dut._log.info("votes after a derivative-state upset: %s", cases[:12])
    assert records[0].vote.violation, f"the upset was not caught on its first update: {cases[:3]}"
    assert "lock_entry" not in cases, (
        f"one derivative-state upset locked the loop on update {cases.index('lock_entry')} after it: {cases[:8]}"
    )
    counts = bench.counts(since)
    assert counts["rollbacks"] == 1, f"{counts} after one derivative-state upset: {cases[:8]}"
    rollback_at = next(n for n, r in enumerate(records) if r.vote.rollback_evt)
    assert records[rollback_at + 1].main.writer == "rollback", bench.describe(since + rollback_at + 1)
    assert bench.counts(since + rollback_at + 1)["violations"] == 0, f"violations after the rollback: {cases[:8]}"


@cocotb.test()
async def test_main_err_prev_upset(dut):
    """An upset of the sign bit of the main previous error gives one wrong
    derivative step, which the derivative state keeps for many updates. The
    rollback replaces the previous error and the derivative state with the
    shadow's, so one rollback ends it and the loop does not lock."""
    bench = await started(dut, 26)
    await regulate(bench, 30)
    since = len(bench.records)
    bench.main.e_prev = to_signed(bench.main.e_prev ^ (1 << 8), 9)
    await regulate(bench, 40)
    await bench.settle()
    records = bench.records[since:]
    cases = [r.vote.case for r in records]
    counts = bench.counts(since)
    assert records[0].vote.violation, f"the upset was not caught on its first update: {cases[:3]}"
    assert counts["rollbacks"] == 1 and counts["locks"] == 0, f"{counts}: {cases[:8]}"
    rollback_at = next(n for n, r in enumerate(records) if r.vote.rollback_evt)
    assert records[rollback_at + 1].main.writer == "rollback", bench.describe(since + rollback_at + 1)
    assert bench.counts(since + rollback_at + 1)["violations"] == 0, f"violations after the rollback: {cases[:8]}"


@cocotb.test()
async def test_main_upset_rollback_and_lock(dut):
    """Deposits into the main integrator: each is replaced by the midpoint,
    three violations roll the integrator back, a violation within RELOCK
    updates of the second rollback locks the loop onto the shadow with the
    derated set, and a commit ends lock."""
    bench = await started(dut, 12, check_nets=True)
    await regulate(bench, 30)

    for number in (1, 2):
        bench.deposit_main(MAIN_UPSET)
        votes = [await bench.update(0) for _ in range(3)]
        assert [r.vote.case for r in votes] == ["violation"] * 3, [r.vote.case for r in votes]
        assert votes[-1].vote.rollback_evt, "no rollback after three violations"
        after = await bench.update(0)
        assert after.main.writer == "rollback", f"the main took {after.main.writer}"
        assert after.vote.case in ("inside", "close"), f"rollback {number} left {bench.describe()}"
        await regulate(bench, 20)

    bench.deposit_main(MAIN_UPSET)
    entry = await bench.update(0)
    assert entry.vote.case == "lock_entry" and entry.vote.lock_evt, f"no lock: {bench.describe()}"
    locked = [await bench.update(bench.rng.randint(-5, 5)) for _ in range(6)]
    assert all(r.vote.case == "lock" for r in locked), [r.vote.case for r in locked]
    assert bench.regs.applied_set == DERATED_SET, f"lock runs on set {bench.regs.applied_set}"
    assert locked[-1].vote.duty == locked[-1].vote.mid

    bench.regs.commit()
    exit_record = await bench.update(0)
    assert not exit_record.vote.lock and exit_record.vote.rollback and not exit_record.vote.rollback_evt, \
        f"lock exit: {bench.describe()}"
    after = await bench.update(0)
    assert after.main.writer == "rollback"
    await regulate(bench, 30)
    await bench.settle()
    assert bench.regs.applied_set == BANKS - 1
    counts = bench.counts()
    assert counts["rollbacks"] == 2 and counts["locks"] == 1 and counts["rejections"] == 0, counts
    assert bench.counts(len(bench.records) - 30)["violations"] == 0, "violations after lock ended"


@cocotb.test()
async def test_lock_exit_reanchored(dut):
    """A commit ends lock on an update whose main is back inside the bounds
    and close to the midpoint. That vote requests the exit rollback and
    re-anchors no channel. The rollback value is the midpoint of the channel
    recompute values, for the main and the channels."""
    bench = await started(dut, 22, check_nets=True)
    await regulate(bench, 30)
    await enter_lock(bench)
    # the upset flipped back, so the main is sound again before the commit
    bench.deposit_main(MAIN_UPSET)
    await regulate(bench, 3)
    bench.regs.commit()
    exit_record = await bench.update(0)
    assert exit_record.vote.case == "close" and exit_record.vote.rollback, f"exit vote: {bench.describe()}"
    assert exit_record.vote.reanchor is None, "the exit vote re-anchored and rolled back"
    after = await bench.update(0)
    assert after.vote.event == "rollback" and after.main.writer == "rollback"
    await regulate(bench, 10)
    await bench.settle()
    bench.assert_fault_free(since=len(bench.records) - 12, what="after the lock exit")


@cocotb.test()
async def test_dr34_lock_exit_continuous(dut):
    """DR-34: lock exit switches from the derated set back to the count's bank
    on the update whose vote rolls the main back. With an error of 8 codes held
    across the exit, the rollback takes the recompute midpoint, so the next
    command moves by the integral and derivative steps only, far less than the
    proportional change of (KP - KP of set 8) x e / 64 duty LSB."""
    bench = await started(dut, 34, check_nets=True)
    await regulate(bench, 30)
    await enter_lock(bench)
    bench.deposit_main(MAIN_UPSET)
    # hold the error until the derivative state has decayed, so that its
    # change per update is a few LSB
    err = 8
    for _ in range(80):
        await bench.update(err, vin=600)

    bench.regs.commit()
    exit_record = await bench.update(err, vin=600)
    assert exit_record.recompute and exit_record.vote.rollback, f"exit vote: {bench.describe()}"
    assert exit_record.vote.reanchor is None, "the exit vote re-anchored and rolled back"
    after = await bench.update(err, vin=600)
    assert after.main.writer == "rollback", f"the main took {after.main.writer}"
    assert after.vote.case in ("inside", "close"), f"after the exit: {bench.describe()}"

    # the rollback moves the main onto the shadow midpoint as any rollback
    # does, so the step is taken from the midpoint command of the exit vote
    normal = bench.regs.active_banks[BANKS - 1]
    proportional = (normal.kp - bench.regs.active_banks[DERATED_SET].kp) * err // 64
    step = abs(after.main.duty - exit_record.vote.mid)
    assert step < proportional // 4, (
        f"command stepped by {step} at the lock exit (mid {exit_record.vote.mid}, exit command "
        f"{exit_record.vote.duty}, next {after.main.duty}), proportional change {proportional}"
    )
    await regulate(bench, 10)
    await bench.settle()
    bench.assert_fault_free(since=len(bench.records) - 12, what="after the lock exit")


@cocotb.test()
async def test_dr34_rollback_on_bank_switch(dut):
    """DR-34: the third violation falls on an update that announces a switch
    to a bank with twice the proportional gain. The rollback takes the
    recompute midpoint, so with the error held at 8 codes the next command
    stays near the midpoint command of that vote instead of stepping by the
    proportional change."""
    banks = [Bank() for _ in range(BANKS)] + [derated(Bank())]
    banks[3] = dataclasses.replace(Bank(), kp=2 * Bank().kp)
    bench = await started(dut, 35, banks=banks, check_nets=True)
    err = 8
    for _ in range(80):
        await bench.update(err, vin=600)

    bench.deposit_main(MAIN_UPSET)
    votes = [await bench.update(err, vin=600) for _ in range(2)]
    bench.regs.switch(3)
    votes.append(await bench.update(err, vin=600))
    assert [r.vote.case for r in votes] == ["violation"] * 3, [r.vote.case for r in votes]
    third = votes[-1]
    assert third.recompute and third.vote.rollback_evt, f"third violation: {bench.describe()}"
    after = await bench.update(err, vin=600)
    assert after.main.writer == "rollback" and bench.regs.applied_set == 3, \
        f"writer {after.main.writer}, set {bench.regs.applied_set}"

    proportional = (banks[3].kp - Bank().kp) * err // 64
    step = abs(after.main.duty - third.vote.mid)
    assert step < proportional // 4, (
        f"command stepped by {step} at the switch (mid {third.vote.mid}, next {after.main.duty}), "
        f"proportional change {proportional}"
    )
    since = len(bench.records) - 1
    await regulate(bench, 10)
    await bench.settle()
    bench.assert_fault_free(since=since, what="after the rollback")


@cocotb.test()
async def test_dr37_lock_exit_rejected_pair(dut):
    """DR-37: a pair that is rejected on the lock-exit vote is re-anchored from
    the main, and the exit rollback waits for the next vote, which requests it
    and re-anchors nothing. The main and both channels then share their
    midpoints, and the run after it is free of violations."""
    bench = await started(dut, 37, check_nets=True)
    await regulate(bench, 30)
    await enter_lock(bench)
    bench.deposit_main(MAIN_UPSET)
    await regulate(bench, 3)

    bench.regs.commit()
    bench.deposit_channel("up", bench.model.channels["up"].integ + 6000)
    exit_record = await bench.update(0)
    assert exit_record.vote.case == "reject", f"exit vote: {bench.describe()}"

    # the re-anchor also loads the recompute value of the anchored state, so
    # the exit vote is the only unchecked one
    rejected = [exit_record]
    while rejected[-1].vote.reject:
        assert len(rejected) < 2, f"pair still rejected: {bench.describe()}"
        rejected.append(await bench.update(0))
    owed = rejected.pop()
    for record in rejected:
        assert not record.vote.rollback and record.vote.reanchor == "both", \
            f"rejected exit vote rolled back {record.vote.rollback}, re-anchor {record.vote.reanchor}"
    assert owed.vote.rollback and not owed.vote.rollback_evt and owed.vote.reanchor is None, \
        f"owed vote: {bench.describe()}"
    after = await bench.update(0)
    assert after.main.writer == "rollback" and after.vote.event == "rollback"
    await regulate(bench, 10)
    await bench.settle()
    bench.assert_fault_free(since=len(bench.records) - 12, what="after the owed rollback")


@cocotb.test()
async def test_dr39_half_width_below_nominal_vin(dut):
    """DR-39: below the nominal Vin a pair about 2000 wide, wider than
    WIDTH >> 1 and below the limit grown by f, with the main inside it, is
    not rejected. The half-width re-anchor is gone, and the main, whose
    command and state lie inside the channel pairs, agrees and re-anchors
    the pair. At a Vin code of 400 against a nominal 600, f is about
    24576."""
    bench = await started(dut, 39, check_nets=True)
    for _ in range(30):
        await bench.update(bench.rng.randint(-3, 3), vin=400)
    bench.deposit_channel("up", bench.model.channels["up"].integ + 1250)
    record = await bench.update(0, vin=400)
    vote = record.vote
    width = vote.bound_up - vote.bound_lo
    limit = (bench.regs.applied_global.width * vote.factor) >> 14
    assert bench.regs.applied_global.width >> 1 < width <= limit >> 1, \
        f"pair width {width} outside the gap of the two rules, limit {limit}: {bench.describe()}"
    assert vote.case == "close" and vote.agree and vote.reanchor == "both", \
        f"case {vote.case}, re-anchor {vote.reanchor}: {bench.describe()}"
    after = await bench.update(0, vin=400)
    assert after.vote.bound_up - after.vote.bound_lo < width // 4, f"pair not narrowed: {bench.describe()}"
    await bench.settle()


async def enter_lock(bench):
    for _ in range(2):
        bench.deposit_main(MAIN_UPSET)
        for _ in range(4):
            await bench.update(0)
        await regulate(bench, 5)
    bench.deposit_main(MAIN_UPSET)
    record = await bench.update(0)
    assert record.vote.case == "lock_entry", f"no lock: {bench.describe()}"
    await regulate(bench, 4)


@cocotb.test()
async def test_dr09_lock_shadow_upset_and_stop(dut):
    """DR-09: in lock an upset channel makes the pair wide; the voter holds
    the last command and repairs the channel farther from it. A rejection
    that persists for more than REJECT updates in lock raises the stop."""
    bench = await started(dut, 13, check_nets=True)
    await regulate(bench, 30)
    await enter_lock(bench)

    held = bench.records[-1].vote.duty
    upper = bench.model.channels["up"].integ
    bench.deposit_channel("up", upper + 6000)
    record = await bench.update(0)
    assert record.vote.case == "lock_reject" and record.vote.duty == held, f"lock reject: {bench.describe()}"
    assert record.vote.reanchor == "up", "the farther channel was not the upset one"
    repaired = await bench.update(0)
    assert repaired.vote.case == "lock", f"not repaired: {bench.describe()}"
    bench.deposit_channel("lo", bench.model.channels["lo"].integ + 6000)
    record = await bench.update(0)
    assert record.vote.case == "lock_reject" and record.vote.reanchor == "lo", f"lower upset: {bench.describe()}"
    await bench.update(0)

    reject = bench.regs.applied_global.reject
    stops = []
    for _ in range(reject + 3):
        bench.deposit_channel("up", bench.model.channels["up"].integ + 6000)
        record = await bench.update(0)
        assert record.vote.case == "lock_reject", bench.describe()
        stops.append(record.vote.stop)
    await bench.settle()
    assert stops.index(True) == reject and stops.count(True) == 1, f"stop pulses {stops}"
    assert not any(r.vote.lock_evt for r in bench.records[-reject - 3:]), "FAULT.RPR pulse in lock"


@cocotb.test()
async def test_relock_window(dut):
    """A second rollback after the relock window has run out does not arm
    lock; two rollbacks inside it do, and the next violation locks."""
    bench = await started(dut, 21, global_set=Global(relock=12), check_nets=True)
    await regulate(bench, 20)

    async def rollback():
        bench.deposit_main(MAIN_UPSET)
        votes = [await bench.update(0) for _ in range(3)]
        assert votes[-1].vote.rollback_evt, [r.vote.case for r in votes]

    await rollback()
    await regulate(bench, 14)
    await rollback()
    assert bench.model.rollback_count == 1, "the expired window did not clear the rollback count"
    await regulate(bench, 3)
    await rollback()
    assert bench.model.rollback_count == 2 and bench.model.relock_window == 12
    # a commit outside lock leaves the counts alone
    bench.regs.commit()
    await regulate(bench, 5)
    assert bench.model.rollback_count == 2
    bench.deposit_main(MAIN_UPSET)
    record = await bench.update(0)
    assert record.vote.case == "lock_entry", f"no lock inside the window: {bench.describe()}"
    await regulate(bench, 5)
    await bench.settle()


@cocotb.test()
async def test_lock_through_saturation(dut):
    """Locked onto the shadow, the loop rides the error to each rail and
    back. The channels are not re-anchored from the main in lock, so their
    pair may grow, but it must never be rejected for long enough to stop
    the rail."""
    bench = await started(dut, 24, check_nets=True)
    await regulate(bench, 20)
    await enter_lock(bench)
    since = len(bench.records)
    await hold_rail(bench, ERR_MAX, 150)
    await hold_rail(bench, 0, 40)
    await hold_rail(bench, ERR_MIN, 150)
    await hold_rail(bench, 0, 40)
    await bench.settle()
    records = bench.records[since:]
    assert all(r.vote.lock for r in records), "lock ended without a commit"
    counts = bench.counts(since)
    dut._log.info("in lock through both rails: %s", counts)
    assert counts["stops"] == 0, f"a fault-free run in lock raised FAULT.RPR_STOP: {counts}"


@cocotb.test()
async def test_persistent_rejection(dut):
    """Outside lock, rejection on more than REJECT consecutive updates raises
    FAULT.RPR once, and a pair that is accepted again restarts the run."""
    bench = await started(dut, 14)
    await regulate(bench, 20)
    for reject in (4, 0, 9):
        narrow = dataclasses.replace(bench.regs.active_global, width=0, reject=reject)
        bench.regs.commit(global_set=narrow)
        records = [await bench.update(bench.rng.randint(-3, 3)) for _ in range(reject + 6)]
        rejected = [r.vote.case == "reject" for r in records]
        events = [n for n, r in enumerate(records) if r.vote.lock_evt]
        restore = dataclasses.replace(narrow, width=Global().width)
        bench.regs.commit(global_set=restore)
        await regulate(bench, 10)
        first = rejected.index(True)
        assert all(rejected[first:]), f"REJECT {reject}: rejections {rejected}"
        assert events == [first + reject], f"REJECT {reject}: FAULT.RPR pulses on {events}, first rejection {first}"
    await bench.settle()
    assert bench.counts()["violations"] == 0


@cocotb.test()
async def test_disabled_voter(dut):
    """With RPR_CFG.EN clear the main passes even when upset, no pulse is
    raised, no rollback is requested and both channels follow the main."""
    bench = await started(dut, 15, global_set=Global(enable=0))
    await regulate(bench, 20)
    for _ in range(3):
        bench.deposit_main(MAIN_UPSET)
        for _ in range(4):
            record = await bench.update(0)
            assert record.vote.duty == record.main.duty
    await regulate(bench, 20)
    await bench.settle()
    assert all(r.vote.case == "disabled" for r in bench.records)
    assert not any(r.vote.rollback or r.vote.violation for r in bench.records)


@cocotb.test()
async def test_voter_state_upset(dut):
    """A flip in one copy of the voter's triplicated state, of the
    triplicated rollback request or of the triplicated fault pulses is
    outvoted and shows on rpr_tmr_err_o for one clock."""
    bench = await started(dut, 16)
    await regulate(bench, 10)
    state = bench.dut.u_vote.u_state
    width = len(state.u_copy0.q)
    flips = [(state, bit) for bit in (0, width - 1, bench.rng.randrange(width))]
    flips += [(bench.dut.u_vote.u_request, 0), (bench.dut.u_vote.u_fault, 0), (bench.dut.u_vote.u_fault, 1)]
    for copy in range(3):
        for unit, bit in flips:
            handle = getattr(unit, f"u_copy{copy}").q
            handle.value = read(handle) ^ (1 << bit)
            bench.tmr_clock = bench.edges + 1
            await bench.clock()
            await bench.clock()
            bench.tmr_clock = None
            await regulate(bench, 1)
    await regulate(bench, 10)
    await bench.settle()
    bench.assert_fault_free(what="voter state upset")


@cocotb.test()
async def test_random_bit_exact(dut):
    """Random settings over their whole range, random errors, run toggling,
    holds, hand-backs, commits, bank changes, upsets of the main and of the
    channels, random update spacing, and resets in mid-run."""
    bench = await started(dut, 17, check_nets=True)
    rng = bench.rng
    err = 0
    cases = {}
    for n in range(1500):
        roll = rng.random()
        if roll < 0.03:
            banks = [rng.choice((tame_bank, any_bank))(rng) for _ in range(BANKS + 1)]
            bench.regs.commit(global_set=rng.choice((Global(), any_global(rng))), banks=banks)
        elif roll < 0.06:
            bench.regs.switch(rng.randrange(BANKS))
        elif roll < 0.09:
            bench.deposit_main(1 << rng.randrange(16, 34))
        elif roll < 0.11:
            name = rng.choice(("lo", "up"))
            field, width = rng.choice((("integ", SHADOW_INTEG_W), ("dstate", 19), ("saterr", 18)))
            value = getattr(bench.model.channels[name], field) ^ (1 << rng.randrange(width))
            bench.deposit_channel(name, value, field)
        elif roll < 0.115:
            await bench.reset(rng.randint(1, 3))
        bench.running = rng.random() > 0.03
        if bench.hold:
            bench.hold = rng.random() < 0.7
            handback = rng.choice((bench.main.integ + rng.randint(-(1 << 26), 1 << 26),
                                   rng.randint(-(1 << 35), (1 << 35) - 1), (1 << 35) - 1, -(1 << 35)))
            handback = None if bench.hold else handback
        else:
            bench.hold = rng.random() < 0.02 and bench.regs.pending is None
            handback = None
        err = rng.randint(ERR_MIN, ERR_MAX) if rng.random() < 0.1 else err_walk(rng, err, 20, 120)
        gap = FRAME if rng.random() < 0.6 else rng.randint(GAP_MIN, GAP_MAX)
        vin = rng.choice((None, None, rng.getrandbits(10), rng.randint(0, 70)))
        state_err = rng.randrange(gap) if rng.random() < 0.03 else None
        record = await bench.update(err, gap=gap, handback=handback, vin=vin, state_err=state_err)
        cases[record.vote.case] = cases.get(record.vote.case, 0) + 1
        if record.vote.repair:
            cases["repair"] = cases.get("repair", 0) + 1
        for event in (record.vote.event, "hold" if record.vote.hold else "run"):
            cases[event] = cases.get(event, 0) + 1
    await bench.settle()
    dut._log.info("cases and events: %s", cases)
    for case in ("close", "inside", "reject", "violation", "hold", "handback", "recompute", "start", "repair"):
        assert cases.get(case), f"no {case} in the random run: {cases}"


@cocotb.test()
async def test_reset_mid_update(dut):
    """Reset asserted at every point of the pipeline and released into an
    update in the first clock."""
    bench = await started(dut, 18)
    rng = bench.rng
    for point in range(1, FRAME + 1):
        await regulate(bench, 3)
        if point % 4 == 0:
            bench.deposit_main(MAIN_UPSET)
            await bench.update(0)
        await bench.update(rng.randint(-20, 20), cut=point)
        await bench.reset(rng.randint(1, 3))
        await bench.update(0, running=False)
    await regulate(bench, 10)
    await bench.settle()


def main_shift(bench, integ=0, dstate=0):
    """Move the main integrator or derivative state by whole duty LSB between
    two updates."""
    bench.main.integ = to_signed(bench.main.integ + (integ << 16), INTEG_W)
    bench.main.dstate = to_signed(bench.main.dstate + (dstate << 16), 34)
    bench.dut.pid_integ_i.value = bits(bench.main.integ, INTEG_W)


# state pairs of a held update with the reset bank and the error at -256, as
# the specification gives them under "Bounds and vote"
HELD_INTEG_PAIR = 128
HELD_DSTATE_PAIR = 10


@cocotb.test()
async def test_dr91_stale_rejections_outside_range(dut):
    """DR-91: at KD = 131071 both SKD words are 511, so with no filter pole
    and an error rising 5 codes per update the main's D lies about 20 duty
    LSB above D_up. Every second vote is a stale rejection that passes m,
    and the rejection run never reaches REJECT + 1."""
    bank = Bank(kd=131071, alpha=0)
    bench = await started(dut, 91, banks=[bank] * BANKS + [derated(bank)])
    for _ in range(20):
        await bench.update(0, vin=600)
    since = len(bench.records)
    votes = [(await bench.update(5 * step, vin=600)).vote for step in range(1, 21)]
    await bench.settle()
    assert [vote.case for vote in votes] == ["inside", "reject"] * 10, bench.describe()
    assert all(vote.stale == (vote.case == "reject") and vote.duty == record.main.duty
               for vote, record in zip(votes, bench.records[since:]))
    counts = bench.counts(since)
    assert counts["violations"] == 0 and counts["lock_evts"] == 0 and counts["rejections"] == 10, counts


@cocotb.test()
async def test_held_upset_bound(dut):
    """DR-32: every fault-free held update re-anchors, so with the reset bank
    and the error held at -256 in the output clamp the integrator pair stays
    within 128 duty LSB and the derivative pair within 10. An upset of the
    main integrator or derivative state larger than its pair plus GUARD is a
    violation on the first update in either direction. An upset of 100 duty
    LSB in I passes the state check and is taken in by a later re-anchor,
    which is the stated bound."""
    bench = await started(dut, 32, check_nets=True)
    await regulate(bench, 10)
    held = await hold_rail(bench, ERR_MIN, 120)
    held = held[-60:]
    assert all(r.vote.held for r in held), "the command left the clamp at -256"
    widest = max(r.vote.upper.integ - r.vote.lower.integ for r in held)
    widest_d = max(r.vote.upper.dstate - r.vote.lower.dstate for r in held)
    assert all(r.vote.reanchor == "both" for r in held), "a fault-free held update did not re-anchor"
    assert widest <= HELD_INTEG_PAIR and widest_d <= HELD_DSTATE_PAIR, (widest, widest_d)
    bench.assert_fault_free(what="held at -256")
    guard = bench.regs.applied_global.guard

    for integ, dstate in ((HELD_INTEG_PAIR + guard + 1, 0), (-(HELD_INTEG_PAIR + guard + 1), 0),
                          (0, HELD_DSTATE_PAIR + guard + 1), (0, -(HELD_DSTATE_PAIR + guard + 1))):
        steady = (await hold_rail(bench, ERR_MIN, 60))[-20:]
        assert max(r.vote.upper.integ - r.vote.lower.integ for r in steady) <= HELD_INTEG_PAIR
        assert max(r.vote.upper.dstate - r.vote.lower.dstate for r in steady) <= HELD_DSTATE_PAIR
        main_shift(bench, integ, dstate)
        caught = await hold_rail(bench, ERR_MIN, 1)
        vote = caught[-1].vote
        assert vote.held and not vote.state_ok and vote.violation, \
            f"upset of I by {integ}, D by {dstate} not caught at once: {bench.describe()}"
        await hold_rail(bench, ERR_MIN, 6)
        since = len(bench.records)
        await hold_rail(bench, ERR_MIN, 10)
        bench.assert_fault_free(since=since, what=f"after the rollback of I {integ}, D {dstate}")

    await hold_rail(bench, ERR_MIN, 60)
    since = len(bench.records)
    main_shift(bench, 100)
    await hold_rail(bench, ERR_MIN, 10)
    cases = [r.vote.case for r in bench.records[since:]]
    assert not any(r.vote.violation for r in bench.records[since:]), cases
    assert "inside" in cases or "close" in cases, cases
    await hold_rail(bench, 0, 20)
    await bench.settle()
    bench.assert_fault_free(since=since, what="after a small held upset")


@cocotb.test()
async def test_dr27_update_spacing(dut):
    """DR-27: the spacing of the updates changes on every update between 9
    and 23 clocks, with saturation, bank switches, commits, main upsets with
    their rollbacks, channel upsets with their rejections, and state-error
    pulses at every edge, bit exact against the model in every clock."""
    bench = await started(dut, 27, check_nets=True)
    rng = bench.rng
    err = 0
    seen = {"gap 9": 0, "recompute": 0, "rollback": 0, "reject": 0, "repair": 0, "repair after the vote": 0}
    gap = FRAME
    for n in range(600):
        # a deposit right after an update of 9 clocks would meet the register
        # checks of its re-anchor, so channels are upset after longer ones
        deposit_ok = gap > GAP_MIN
        gap = GAP_MIN if n % 3 == 0 else rng.randint(GAP_MIN, GAP_MAX)
        roll = rng.random()
        if roll < 0.04:
            bench.regs.switch(rng.randrange(BANKS))
        elif roll < 0.05:
            bench.regs.commit(banks=[tame_bank(rng) for _ in range(BANKS)] + [derated(Bank())])
        elif roll < 0.07:
            bench.deposit_main(MAIN_UPSET)
        elif roll < 0.09 and deposit_ok:
            name = rng.choice(("lo", "up"))
            bench.deposit_channel(name, bench.model.channels[name].integ + rng.choice((-1, 1)) * 5000)
        state_err = rng.randrange(gap) if rng.random() < 0.06 else None
        err = rng.choice((ERR_MAX, ERR_MIN)) if rng.random() < 0.02 else err_walk(rng, err, 12, 200)
        record = await bench.update(err, gap=gap, state_err=state_err)
        seen["gap 9"] += gap == GAP_MIN
        seen["recompute"] += record.vote.event == "recompute"
        seen["rollback"] += record.vote.event == "rollback"
        seen["reject"] += record.vote.reject
        seen["repair"] += record.vote.repair
        seen["repair after the vote"] += record.vote.repair and state_err is not None and state_err > VOTE_EDGE
    await bench.settle()
    dut._log.info("update spacing run: %s", seen)
    assert all(seen.values()), f"not every event was reached: {seen}"


@cocotb.test()
async def test_dr41_reanchor_on_announcing_update(dut):
    """DR-41: a channel upset rejects the pair on an update that announces a
    bank switch. The re-anchor of that vote also loads the recompute value of
    the anchored state, so the next update, which takes the recompute, has a
    narrow pair and only one vote passes unchecked."""
    banks = [Bank() for _ in range(BANKS)] + [derated(Bank())]
    banks[2] = dataclasses.replace(Bank(), kp=2 * Bank().kp)
    bench = await started(dut, 41, banks=banks, check_nets=True)
    err = await regulate(bench, 40, err=6)
    bench.deposit_channel("up", bench.model.channels["up"].integ + 6000)
    bench.regs.switch(2)
    rejected = await bench.update(err)
    assert rejected.recompute and rejected.vote.reject and rejected.vote.reanchor == "both", \
        f"announcing update: {bench.describe()}"
    after = await bench.update(err)
    assert after.vote.event == "recompute" and not after.vote.reject and not after.vote.violation, \
        f"update after the re-anchor: {bench.describe()}"
    assert after.vote.upper.integ - after.vote.lower.integ < 64, f"recompute base not re-anchored: {bench.describe()}"
    await regulate(bench, 10, err=err)
    await bench.settle()
    bench.assert_fault_free(since=len(bench.records) - 11, what="after the switch")


@cocotb.test()
async def test_state_error_repair(dut):
    """A state-error pulse of the main is answered by a rollback with
    WARN.ROLLBACK at the first edge 0 that a request can reach: a pulse up to
    the vote is taken by the vote, one after an open vote sets the request at
    once, and one in the clock of adc_upd waits for the next vote. A pulse
    with an upset main integrator restores it before its first command."""
    bench = await started(dut, 44, check_nets=True)
    await regulate(bench, 20)
    for gap in (FRAME, GAP_MIN, GAP_MAX):
        for edge in range(gap):
            record = await bench.update(bench.rng.randint(-3, 3), gap=gap, state_err=edge)
            assert record.vote.repair and record.vote.rollback_evt and record.vote.reanchor is None, \
                f"pulse at edge {edge} of {gap}: {bench.describe()}"
            after = await bench.update(0)
            assert after.vote.event == "rollback" and after.main.writer == "rollback", bench.describe()
            counts = after.vote.counts
            assert counts["violation_run"] == 0 and counts["rollback_count"] == 0, counts
    # the clock of adc_upd is edge 0 of the next update
    await bench.update(0)
    record = await bench.update(0, state_err=0)
    assert record.vote.repair, bench.describe()
    await bench.update(0)

    # an upset of the main integrator after its command, reported at the vote
    since = len(bench.records)
    record = await bench.update(0, main_upset=(5, MAIN_UPSET), state_err=VOTE_EDGE)
    assert record.vote.repair, bench.describe()
    await regulate(bench, 10)
    await bench.settle()
    bench.assert_fault_free(since=since, what="after a repaired main upset")


@cocotb.test()
async def test_state_error_meets_events(dut):
    """A repair that meets a rejected pair waits for the next vote, one that
    meets lock is dropped, one that meets a third violation joins that
    rollback with one WARN.ROLLBACK, and one on an update that announces a
    recompute takes the recompute midpoint and outranks the hand-back preset
    of the next edge 0."""
    bench = await started(dut, 45, check_nets=True)
    await regulate(bench, 20)

    # lock drops the pulse, and the lock exit clears the counts again
    await enter_lock(bench)
    locked = await bench.update(0, state_err=3)
    assert locked.vote.lock and not locked.vote.repair and not locked.vote.rollback, bench.describe()
    await bench.update(0, state_err=VOTE_EDGE + 1)
    assert not bench.repair_owed
    bench.deposit_main(MAIN_UPSET)
    await regulate(bench, 3)
    bench.regs.commit()
    exit_record = await bench.update(0)
    assert exit_record.vote.rollback and not exit_record.vote.lock, bench.describe()
    await regulate(bench, 10)

    # rejected pair, pulse at the vote and after it
    for edge in (VOTE_EDGE, VOTE_EDGE + 2):
        bench.deposit_channel("up", bench.model.channels["up"].integ + 6000)
        rejected = await bench.update(0, state_err=edge)
        assert rejected.vote.reject and not rejected.vote.rollback, bench.describe()
        taken = await bench.update(0)
        assert taken.vote.repair and taken.vote.rollback, bench.describe()
        await regulate(bench, 3)

    # third violation
    bench.deposit_main(MAIN_UPSET)
    votes = [await bench.update(0) for _ in range(2)]
    third = await bench.update(0, state_err=2)
    assert third.vote.case == "violation" and third.vote.repair and third.vote.rollback_evt, bench.describe()
    assert sum(r.vote.rollback_evt for r in votes + [third]) == 1
    await regulate(bench, 5)

    # recompute and hand-back at the next edge 0
    bench.regs.switch(3)
    announcing = await bench.update(4, state_err=VOTE_EDGE + 1)
    assert announcing.recompute and announcing.vote.repair, bench.describe()
    assert announcing.vote.rollback_integ == \
        ((announcing.vote.lower.recompute + announcing.vote.upper.recompute) >> 1) << 16
    await regulate(bench, 5)
    bench.hold = True
    await bench.update(20)
    await bench.update(20, state_err=VOTE_EDGE)
    bench.hold = False
    handback = await bench.update(10, handback=bench.main.integ + (40 << 16))
    assert handback.vote.event == "rollback" and handback.main.writer == "rollback", bench.describe()
    await regulate(bench, 10)
    await bench.settle()
    bench.assert_fault_free(since=len(bench.records) - 10, what="after the hand-back")
