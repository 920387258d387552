import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))

import regmap  # noqa: E402
from pwm_model import PERIOD_MIN  # noqa: E402

MAP = regmap.RegMap()

MISR_SEED = 0xFFFFFFFF
MISR_POLY = 0x04C11DB7
WORD_MASK = 0xFFFFFFFF

GLOBAL_FIRST = 0x100
GLOBAL_LAST = 0x1AC
BANK_WORDS = ("KP", "KI", "KD", "ALPHA", "KAW", "IMAX", "IMIN", "UMAX", "UMIN")
DERIVED_WORDS = ("KP", "KI", "KD", "ALPHA", "KAW")
BANK_SETS = 9
COEF_WIDTH = 18

# run states as STATUS.RUN encodes them
RUN_OFF = MAP.const("RUN_OFF")
RUN_SOFT_START = MAP.const("RUN_SOFT_START")
RUN_REGULATE = MAP.const("RUN_REGULATE")
RUN_HICCUP = MAP.const("RUN_HICCUP")
RUN_FAULT = MAP.const("RUN_FAULT")

FAULT_BITS = {item.name: item.lsb for item in MAP.by_name["FAULT"].fields}
HICCUP_MODE_BITS = {"OVP": 0, "UVP": 1, "OCP": 2, "OT": 4}
COUNT_CLEARS = ("OVP", "UVP", "OCP", "OT", "RETRY")
SHUTDOWN = ("OVP", "UVP", "OCP", "PHASE_OCP", "OT", "ADC", "CFG", "RPR_STOP", "NO_PHASE", "RETRY")
COUNT_MAX = 15
# scrub verdicts as the block acts on them
VERDICT_ACTIONS = {"rewrite_a": "a", "rewrite_b": "b", "rewrite_signature": "sig", "fault": "fault"}


def misr_step(state, word):
    feedback = MISR_POLY if state >> 31 & 1 else 0
    return ((state << 1) & WORD_MASK) ^ feedback ^ (word & WORD_MASK)


def signature(words):
    state = MISR_SEED
    for word in words:
        state = misr_step(state, word)
    return state


def scrub_verdict(result_a, result_b, stored):
    """What the scrubber does with a set, from the signatures of its two
    copies and the stored one."""
    if result_a == stored and result_b == stored:
        return "none"
    if result_a == stored:
        return "rewrite_b"
    if result_b == stored:
        return "rewrite_a"
    if result_a == result_b:
        return "rewrite_signature"
    return "fault"


def min_times_exceed(period_word, min_word):
    """True when MIN_ON + MIN_OFF exceed the period, each as the PWM acts on
    it, which refuses a commit."""
    period = max(MAP.get("PWM_PERIOD", "PWM_PERIOD", period_word), PERIOD_MIN)
    on = max(MAP.get("PWM_MIN", "MIN_ON", min_word), 1)
    off = max(MAP.get("PWM_MIN", "MIN_OFF", min_word), 1)
    return on + off > period


def in_config_space(address):
    """A write here answers with PSLVERR while a commit is pending."""
    return MAP.const("CFG_BASE_ADDR") <= (address & ~3) <= MAP.const("CFG_LAST_ADDR")


def derived_pair(coefficient):
    """Shadow-channel pair of an 18-bit coefficient as read at 0x700: lower
    channel in [9:0], upper in [25:16]."""
    return regmap.shadow_word(coefficient & ((1 << COEF_WIDTH) - 1))


class ConfigImage:
    """Copy A, copy B and the stored signature of every set, as words that a
    read of each address returns, with the scrub pass over them."""

    def __init__(self, has_rpr=True, has_tre=True, regmap_=MAP):
        self.map = regmap_
        self.has_rpr = has_rpr
        self.has_tre = has_tre
        self.addresses = [list(range(GLOBAL_FIRST, GLOBAL_LAST + 4, 4))]
        for bank in range(BANK_SETS):
            words = [regmap_.bank_addr(bank, name) for name in BANK_WORDS]
            if has_rpr:
                words += [regmap_.shadow_coef_addr(bank, name) for name in DERIVED_WORDS]
            self.addresses.append(words)
        self.copy_a = [[self._reset(address) for address in words] for words in self.addresses]
        self._derive(self.copy_a)
        self.copy_b = [list(words) for words in self.copy_a]
        self.stored = [signature(words) for words in self.copy_a]

    def left_out(self, address):
        """A register of a unit that the build leaves out reads 0."""
        name = self.map.register_at(address).name
        return (not self.has_rpr and name.startswith("RPR_")) or (not self.has_tre and name.startswith("TRE_"))

    def _reset(self, address):
        register = self.map.register_at(address)
        if register is None or self.left_out(address):
            return 0
        return register.reset & register.mask

    def _derive(self, image):
        if not self.has_rpr:
            return
        for bank in range(BANK_SETS):
            words = image[1 + bank]
            for index, name in enumerate(DERIVED_WORDS):
                words[len(BANK_WORDS) + index] = derived_pair(words[BANK_WORDS.index(name)])

    @property
    def pass_length(self):
        return sum(len(words) for words in self.addresses)

    def locate(self, address):
        for number, words in enumerate(self.addresses):
            if address in words:
                return number, words.index(address)
        raise KeyError(f"{address:#05x} is in no set")

    def pass_index(self, number, index):
        return sum(len(words) for words in self.addresses[:number]) + index

    def commit(self, writes):
        """A landing: both copies and the signatures take the committed words."""
        for address, value in writes:
            number, index = self.locate(address)
            register = self.map.register_at(address)
            if not self.left_out(address):
                self.copy_a[number][index] = value & register.mask
        self._derive(self.copy_a)
        self.copy_b = [list(words) for words in self.copy_a]
        self.stored = [signature(words) for words in self.copy_a]

    def scrub_set(self, number, words_a=None, words_b=None):
        """The scrubber's verdict on one set: 'none', 'rewrite_b', 'rewrite_a',
        'rewrite_signature' or 'fault'."""
        words_a = self.copy_a[number] if words_a is None else words_a
        words_b = self.copy_b[number] if words_b is None else words_b
        return scrub_verdict(signature(words_a), signature(words_b), self.stored[number])

    def apply(self, number, action):
        if action == "rewrite_b":
            self.copy_b[number] = list(self.copy_a[number])
        elif action == "rewrite_a":
            self.copy_a[number] = list(self.copy_b[number])
        elif action == "rewrite_signature":
            self.stored[number] = signature(self.copy_a[number])
        return action in ("rewrite_a", "rewrite_b", "rewrite_signature")


class Scrubber:
    """Pass timing of the scrubber. The pass starts at a landing or the reset
    release with word 0 read at the next edge, and an edge 2 that puts a bank
    switch off restarts it at the first word of the selected set. Word k of
    the pass is read one edge after word k - 1, and the rewrite of a set whose
    last word is read at edge t happens at edge t + 3."""

    REWRITE_DELAY = 3

    def __init__(self, image, start_edge):
        self.image = image
        self.start_edge = start_edge
        # (edge, pass index read at the next edge, landing)
        self.starts = [(start_edge, 0, True)]
        self.last_put_off = None

    def land(self, edge):
        """A commit landing at the given edge restarts the pass at word 0 and
        drops a rewrite due at that edge."""
        self._add_start(edge, 0, True)

    def restart(self, number, edge):
        """The edge 2 at the given edge puts off a switch to set number."""
        self._add_start(edge, self.image.pass_index(number, 0), False)

    def edge2(self, edge, put_off=None):
        """Every edge 2 in order, with the set whose switch it puts off or None.
        A put-off set restarts the pass unless the edge 2 before it put off a
        switch to the same set."""
        if put_off is not None and put_off != self.last_put_off:
            self.restart(put_off, edge)
        self.last_put_off = put_off

    def _add_start(self, edge, index, landing):
        assert edge > self.starts[-1][0], f"pass start at edge {edge} is not after edge {self.starts[-1][0]}"
        self.starts.append((edge, index, landing))

    def scans(self, number):
        """Every read of set number in order, as (edges of its words, verdict
        edge or None). A scan that a later start cuts has fewer edges, and a
        verdict that a start drops is None. Runs on past the last start."""
        length = self.image.pass_length
        first = self.image.pass_index(number, 0)
        words = len(self.image.addresses[number])
        for position, (edge, index, _) in enumerate(self.starts):
            later = self.starts[position + 1] if position + 1 < len(self.starts) else None
            begin = edge + 1 + (first - index) % length
            while later is None or begin <= later[0]:
                edges = [begin + word for word in range(words)]
                if later is not None:
                    edges = [read for read in edges if read <= later[0]]
                verdict = None
                if len(edges) == words:
                    verdict = edges[-1] + self.REWRITE_DELAY
                    if later is not None and (later[0] < verdict or later[2] and later[0] == verdict):
                        verdict = None
                yield edges, verdict
                begin += length

    def read_edge(self, number, index, pass_number=0):
        """The edge of the read of a word in the given scan of its set, or
        None when a start cut the scan before the word."""
        for scan, (edges, _) in enumerate(self.scans(number)):
            if scan == pass_number:
                return edges[index] if index < len(edges) else None

    def verdict_edge(self, number, pass_number=0):
        """The rewrite edge of the given scan of a set, or None when the scan
        was cut or its verdict dropped."""
        for scan, (_, verdict) in enumerate(self.scans(number)):
            if scan == pass_number:
                return verdict

    def first_catch(self, number, index, held_from_edge):
        """The scan whose read of a word sees a value held from the given edge
        on and whose verdict is kept, and the edge of that verdict."""
        for scan, (edges, verdict) in enumerate(self.scans(number)):
            if index < len(edges) and edges[index] >= held_from_edge and verdict is not None:
                return scan, verdict


class Hiccup:
    """Hiccup bits, HICCUP_COUNT, the hiccup wait and the retry latch. Trips
    and clears act at an edge; clock() judges the end of the wait in one
    clock, and the transition it returns takes effect at the edge ending it."""

    def __init__(self, fault_mode, wait, retries, ov_limit, ot_limit):
        self.fault_mode = fault_mode
        self.wait = wait
        self.retries = retries
        self.ov_limit = ov_limit
        self.ot_limit = ot_limit
        self.run = RUN_REGULATE
        self.faults = 0
        self.count = 0
        self.strobes = 0
        self.vout_low = True
        self.temp_low = True
        self.restarts = 0

    def is_hiccup_bit(self, name):
        return name in HICCUP_MODE_BITS and self.fault_mode >> HICCUP_MODE_BITS[name] & 1

    @property
    def hiccup_bits(self):
        return sum(1 << FAULT_BITS[name] for name in HICCUP_MODE_BITS
                   if self.is_hiccup_bit(name) and self.faults >> FAULT_BITS[name] & 1)

    @property
    def latching_bits(self):
        shutdown = sum(1 << FAULT_BITS[name] for name in SHUTDOWN)
        return self.faults & shutdown & ~self.hiccup_bits

    def trip(self, name):
        """A fault detected at an edge; returns the run state after it."""
        self.faults |= 1 << FAULT_BITS[name]
        if self.is_hiccup_bit(name):
            if self.count >= self.retries:
                self.faults |= 1 << FAULT_BITS["RETRY"]
            elif self.run != RUN_HICCUP:
                self.strobes = 0
        self._decide()
        return self.run

    def _decide(self):
        if self.latching_bits:
            self.run = RUN_FAULT
        elif self.hiccup_bits:
            if self.run != RUN_HICCUP:
                self.strobes = 0
            self.run = RUN_HICCUP
        elif self.run in (RUN_HICCUP, RUN_FAULT):
            self.run = RUN_OFF

    def clock(self, strobe=False, vout=None, temp=None, enable=True, uvlo=False):
        """One clock. vout and temp are samples whose valid strobe is in this
        clock; the edge that ends the clock registers them, so they count from
        the next clock. Returns the run state from the edge that ends the
        clock."""
        ended = False
        if self.run == RUN_HICCUP and self.strobes >= self.wait and self.vout_low and self.temp_low:
            self.faults &= ~self.hiccup_bits
            ended = True
        if vout is not None:
            self.vout_low = vout <= self.ov_limit
        if temp is not None:
            self.temp_low = temp <= self.ot_limit
        if strobe and self.run == RUN_HICCUP:
            self.strobes += 1
        if ended:
            if enable and not uvlo:
                self.run = RUN_SOFT_START
                self.count = min(self.count + 1, COUNT_MAX)
                self.restarts += 1
            else:
                self.run = RUN_OFF
        return self.run

    def clear(self, bits, enable):
        """A write of ones to FAULT, judged against the enable."""
        if enable:
            return 0
        names = [name for name in FAULT_BITS if bits >> FAULT_BITS[name] & 1]
        if any(name in COUNT_CLEARS for name in names):
            self.count = 0
        self.faults &= ~bits
        self._decide()
        return bits


# evr_regs clock by clock

PH_THRESH_FIELD_W = 13

SHADOW_COEF_STRIDE = 0x20
SHADOW_COEF_UPPER_LSB = 16

# applied outputs: port name -> (register, lsb, width)
CFG_OUTPUTS = {
    "cfg_vid_o": ("VID", 0, "DAC_W"),
    "cfg_dvid_slew_o": ("DVID_SLEW", 0, "SLEW_W"),
    "cfg_ss_slew_o": ("SS_SLEW", 0, "SLEW_W"),
    "cfg_sd_slew_o": ("SD_SLEW", 0, "SLEW_W"),
    "cfg_loadline_o": ("LOADLINE", 0, "LL_W"),
    "cfg_period_o": ("PWM_PERIOD", 0, "COARSE_W"),
    "cfg_ind_o": ("PWM_PERIOD", "PWM_PERIOD_IND_LSB", "PWM_PERIOD_IND_W"),
    "cfg_min_on_o": ("PWM_MIN", "PWM_MIN_MIN_ON_LSB", "MINTIME_W"),
    "cfg_min_off_o": ("PWM_MIN", "PWM_MIN_MIN_OFF_LSB", "MINTIME_W"),
    "cfg_dmin_o": ("DUTY_LIMIT", "DUTY_LIMIT_DMIN_LSB", "DUTY_W"),
    "cfg_dmax_o": ("DUTY_LIMIT", "DUTY_LIMIT_DMAX_LSB", "DUTY_W"),
    "cfg_vin_nom_o": ("FF", "FF_VIN_NOM_LSB", "VIN_W"),
    "cfg_ff_en_o": ("FF", "FF_EN_LSB", 1),
    "cfg_ov_limit_o": ("OV", "OV_LIMIT_LSB", "VOUT_W"),
    "cfg_ov_count_o": ("OV", "OV_COUNT_LSB", "COUNT_W"),
    "cfg_ov_end_o": ("OV_END", 0, "VOUT_W"),
    "cfg_uv_limit_o": ("UV", "UV_LIMIT_LSB", "VOUT_W"),
    "cfg_uv_count_o": ("UV", "UV_COUNT_LSB", "COUNT_W"),
    "cfg_ocp_limit_o": ("OCP", "OCP_LIMIT_LSB", "ITOT_W"),
    "cfg_ocp_count_o": ("OCP", "OCP_COUNT_LSB", "COUNT_W"),
    "cfg_ocp_phase_limit_o": ("OCP_PHASE", "OCP_PHASE_LIMIT_LSB", "IPH_W"),
    "cfg_ocp_phase_count_o": ("OCP_PHASE", "OCP_PHASE_COUNT_LSB", "COUNT_W"),
    "cfg_ocp_phase_cbc_o": ("OCP_PHASE", "OCP_PHASE_CBC_LSB", "IPH_W"),
    "cfg_ocp_neg_o": ("OCP_NEG", 0, "IPH_W"),
    "cfg_ot_limit_o": ("OT", "OT_LIMIT_LSB", "TEMP_W"),
    "cfg_ot_warn_o": ("OT", "OT_WARN_LSB", "TEMP_W"),
    "cfg_ot_count_o": ("OT", "OT_COUNT_LSB", "COUNT_W"),
    "cfg_uvlo_off_o": ("UVLO", "UVLO_OFF_LSB", "VIN_W"),
    "cfg_uvlo_on_o": ("UVLO", "UVLO_ON_LSB", "VIN_W"),
    "cfg_uvlo_count_o": ("UVLO", "UVLO_COUNT_LSB", "COUNT_W"),
    "cfg_pg_window_o": ("PGOOD", "PGOOD_WINDOW_LSB", "PGOOD_WINDOW_W"),
    "cfg_pg_delay_o": ("PGOOD", "PGOOD_DELAY_LSB", "PGOOD_DELAY_W"),
    "cfg_adc_timeout_o": ("ADC_CFG", "ADC_CFG_TIMEOUT_LSB", "TIMEOUT_W"),
    "cfg_tag_limit_o": ("ADC_CFG", "ADC_CFG_TAG_LIMIT_LSB", "COUNT_W"),
    "cfg_xchk_tol_o": ("ADC_CFG", "ADC_CFG_XCHK_TOL_LSB", "ADC_CFG_XCHK_TOL_W"),
    "cfg_xchk_count_o": ("ADC_CFG", "ADC_CFG_XCHK_COUNT_LSB", "COUNT_W"),
    "cfg_adc_repeat_o": ("ADC_REPEAT", 0, "ADC_REPEAT_W"),
    "cfg_integ_start_o": ("INTEG_START", 0, "LIMIT_W"),
    "cfg_installed_o": ("PHASE_CFG", "PHASE_CFG_INSTALLED_LSB", "PHASES"),
    "cfg_balance_o": ("PHASE_CFG", "PHASE_CFG_BALANCE_LSB", 1),
    "cfg_diode_o": ("PHASE_CFG", "PHASE_CFG_DIODE_LSB", 1),
    "cfg_bal_limit_o": ("BAL", "BAL_LIMIT_LSB", "BAL_LIMIT_W"),
    "cfg_bal_gain_o": ("BAL", "BAL_GAIN_LSB", 4),
    "cfg_bal_igain_o": ("BAL", "BAL_IGAIN_LSB", 4),
    "cfg_de_o": ("DE", 0, "IPH_W"),
    "cfg_manage_o": ("PHASE_CFG", "PHASE_CFG_MANAGE_LSB", 1),
    "cfg_rotate_o": ("PHASE_CFG", "PHASE_CFG_ROTATE_LSB", 1),
    "cfg_dwell_o": ("PH_TIMING", "PH_TIMING_DWELL_LSB", 16),
    "cfg_rotate_time_o": ("PH_TIMING", "PH_TIMING_ROTATE_LSB", 16),
    "cfg_ph_filter_o": ("PH_FILTER", 0, 4),
    "cfg_dvid_fast_o": ("DVID_FAST", 0, "SLEW_W"),
    "cfg_fault_mode_o": ("FAULT_MODE", 0, "FAULT_W"),
    "cfg_hiccup_wait_o": ("HICCUP", "HICCUP_WAIT_LSB", "HICCUP_WAIT_W"),
    "cfg_hiccup_retries_o": ("HICCUP", "HICCUP_RETRIES_LSB", 4),
    "cfg_tre_apply_level_o": ("TRE_APPLY", "TRE_APPLY_LEVEL_LSB", 9),
    "cfg_tre_apply_slope_o": ("TRE_APPLY", "TRE_APPLY_SLOPE_LSB", 9),
    "cfg_tre_apply_lag_o": ("TRE_APPLY", "TRE_APPLY_LAG_LSB", 7),
    "cfg_tre_release_level_o": ("TRE_RELEASE", "TRE_RELEASE_LEVEL_LSB", 9),
    "cfg_tre_release_slope_o": ("TRE_RELEASE", "TRE_RELEASE_SLOPE_LSB", 9),
    "cfg_tre_exit_apply_o": ("TRE_EXIT", "TRE_EXIT_APPLY_LSB", 9),
    "cfg_tre_exit_release_o": ("TRE_EXIT", "TRE_EXIT_RELEASE_LSB", 9),
    "cfg_tre_time_apply_o": ("TRE_TIME", "TRE_TIME_APPLY_LSB", 12),
    "cfg_tre_time_release_o": ("TRE_TIME", "TRE_TIME_RELEASE_LSB", 12),
    "cfg_tre_blank_o": ("TRE_CFG", "TRE_CFG_BLANK_LSB", 12),
    "cfg_tre_en_o": ("TRE_CFG", "TRE_CFG_EN_LSB", 1),
    "cfg_rpr_guard_o": ("RPR_GUARD", "RPR_GUARD_GUARD_LSB", 16),
    "cfg_rpr_width_o": ("RPR_GUARD", "RPR_GUARD_WIDTH_LSB", 16),
    "cfg_rpr_fine_o": ("RPR_CFG", "RPR_CFG_FINE_LSB", 8),
    "cfg_rpr_reject_o": ("RPR_CFG", "RPR_CFG_REJECT_LSB", 8),
    "cfg_rpr_relock_o": ("RPR_CFG", "RPR_CFG_RELOCK_LSB", 12),
    "cfg_rpr_en_o": ("RPR_CFG", "RPR_CFG_EN_LSB", 1),
}
# shadow-channel pairs of the applied bank: port -> (coefficient, upper half)
SHADOW_OUTPUTS = {
    f"cfg_s{word.lower()}_{half}_o": (word, half == "up")
    for word in DERIVED_WORDS
    for half in ("lo", "up")
}
NEXT_OUTPUTS = ("regs_recompute_o", "regs_bank_hold_o", "cfg_next_kp_o", "cfg_next_imax_o",
                "cfg_next_imin_o", "cfg_next_skp_lo_o", "cfg_next_skp_up_o")
# outputs that follow the inputs of the same clock
LIVE_OUTPUTS = ("regs_tlm_rd_o", "regs_scrub_repair_o", "regs_cfg_fault_o")
BANK_OUTPUTS = {
    "cfg_kp_o": "KP",
    "cfg_ki_o": "KI",
    "cfg_kd_o": "KD",
    "cfg_alpha_o": "ALPHA",
    "cfg_kaw_o": "KAW",
    "cfg_imax_o": "IMAX",
    "cfg_imin_o": "IMIN",
    "cfg_umax_o": "UMAX",
    "cfg_umin_o": "UMIN",
}

# registered control outputs checked every clock besides the cfg ports
CONTROL_OUTPUTS = ("regs_en_o", "regs_fault_clr_o", "regs_phase_fault_clr_o", "regs_commit_o", "irq_o",
                   "regs_tlm_clear_o", "cfg_tlm_window_o", "cfg_ph_add_o", "cfg_ph_drop_o")

INPUTS = (
    "rst_n",
    "bus_rst_n",
    "psel",
    "penable",
    "pwrite",
    "paddr",
    "pwdata",
    "adc_upd_i",
    "bank_count_i",
    "rpr_lock_i",
    "tre_active_i",
    "prot_run_i",
    "prot_pgood_i",
    "prot_enable_i",
    "prot_uvlo_i",
    "prot_discharge_i",
    "prot_fault_i",
    "prot_phase_fault_i",
    "prot_warn_i",
    "prot_hiccup_count_i",
    "prot_tmr_err_i",
    "phmgr_tmr_err_i",
    "ref_tmr_err_i",
    "rpr_tmr_err_i",
    "rpr_violation_i",
    "rpr_reject_i",
    "rpr_rollback_evt_i",
    "tre_warn_i",
    "pid_state_err_i",
    "phmgr_count_i",
    "phmgr_mask_i",
    "adc_cause_i",
    "adc_warn_i",
    "adc_err_i",
    "adc_vout_i",
    "adc_vin_i",
    "adc_itot_i",
    "adc_temp_i",
    "adc_iph_i",
    "ref_dac_i",
    "ref_value_i",
    "pid_duty_i",
    "pid_vld_i",
    "tlm_rdata_i",
)

def ones(width):
    return (1 << width) - 1


def parity(value):
    return bin(value).count("1") & 1


def sign_extend(value, width):
    value &= ones(width)
    if value >> (width - 1):
        value -= 1 << width
    return value & WORD_MASK


def signed(value, width):
    value &= ones(width)
    return value - (1 << width) if value >> (width - 1) else value


class RegisterBlock:
    """evr_regs clock by clock: stepped once per rising edge with the inputs
    that the edge samples, it answers what the block shows during the clock,
    the access-phase response and every registered output."""

    def __init__(self, phases=8, has_rpr=True, has_tre=True):
        self.phases = phases
        self.has_rpr = bool(has_rpr)
        self.has_tre = bool(has_tre)
        self.map = regmap.RegMap(phases, self.has_rpr, self.has_tre)
        self.c = self.map.constants
        self._build_map()
        self.reset()

    # constants

    def k(self, name):
        if isinstance(name, int):
            return name
        if name == "PHASES":
            return self.phases
        return self.c[f"EVR_{name}"]

    def addr(self, name):
        return self.k(f"{name}_ADDR")

    def _build_map(self):
        # committed words: address -> (name, mask, reset); a word of a unit
        # that the build leaves out keeps no bit
        self.committed = {}
        for address, register in self.map.spec.items():
            if register.group not in ("committed", "bank"):
                continue
            left_out = ((register.name.startswith("RPR_") and not self.has_rpr)
                        or (register.name.startswith("TRE_") and not self.has_tre))
            mask = 0 if left_out else register.mask
            self.committed[address] = (register.name, mask, register.reset & mask)
        self.global_words = {address: entry for address, entry in self.committed.items()
                             if self.map.spec[address].group == "committed"}

        # telemetry data, read through tlm_rdata_i
        self.tlm_words = set(range(self.addr("TLM_CTRL") + 4, self.addr("LOCKS") + 4, 4))
        log_span = self.k("LOG_ENTRIES") * self.k("LOG_STRIDE")
        self.tlm_words |= set(range(self.addr("LOG_BASE"), self.addr("LOG_BASE") + log_span, 4))
        self.zero_words = self.tlm_words
        # derived shadow coefficients: address -> bank word address; the derated set's words
        # fall in the log window, which keeps them
        self.derived_words = {}
        for bank in range(self.k("BANK_SETS")):
            for index, word in enumerate(DERIVED_WORDS):
                address = self.addr("SHADOW_COEF") + SHADOW_COEF_STRIDE * bank + 4 * index
                if address in self.zero_words:
                    continue
                main = self.addr("BANK_BASE") + self.k("BANK_STRIDE") * bank + self.k(f"BANK_{word}_OFS")
                self.derived_words[address] = main

        self.iph_words = {self.addr("IPH") + 4 * k: k for k in range(self.phases)}
        live_names = (
            "ID", "BUILD", "CTRL", "COMMIT", "STATUS", "FAULT", "WARN", "IRQ_FAULT_EN", "IRQ_WARN_EN",
            "PHASE_FAULT", "ADC_CAUSE", "ERR", "VOUT", "VIN", "IOUT", "TEMP", "DAC", "DUTY", "REF", "TLM_CTRL",
            "HICCUP_COUNT",
        )
        self.live_words = {self.addr(name): name for name in live_names}
        self.mapped = set(self.map.spec)

        # sets in signature order: a key is a committed address or ("pair", bank, index)
        self.sets = [sorted(self.global_words)]
        for bank in range(self.k("BANK_SETS")):
            words = [self.addr("BANK_BASE") + self.k("BANK_STRIDE") * bank + self.k(f"BANK_{w}_OFS")
                     for w in BANK_WORDS]
            if self.has_rpr:
                words += [("pair", bank, index) for index in range(len(DERIVED_WORDS))]
            self.sets.append(words)
        self.pass_words = [key for words in self.sets for key in words]
        self.set_of = {key: number for number, words in enumerate(self.sets) for key in words}
        self.pair_address = {("pair", bank, index): self.addr("SHADOW_COEF") + SHADOW_COEF_STRIDE * bank + 4 * index
                             for bank in range(self.k("BANK_SETS")) for index in range(len(DERIVED_WORDS))}

        self.warn_mask = ones(self.k("WARN_W"))
        self.fault_mask = ones(self.k("FAULT_W"))
        self.tlm_window_mask = ones(self.k("TLM_CTRL_WINDOW_W")) << self.k("TLM_CTRL_WINDOW_LSB")

    # state

    def reset(self):
        self.shadow = {a: reset for a, (_, _, reset) in self.committed.items()}
        self.parity = {a: parity(value) for a, value in self.shadow.items()}
        self.refused_pulse = 0
        image = self.image()
        self.copy_a = dict(image)
        self.copy_b = dict(image)
        self.sig = [signature(image[key] for key in words) for words in self.sets]
        self.clean_sig = list(self.sig)
        self.clean_image = dict(image)
        self.applied_global = {a: self.global_words[a][2] for a in self.global_words}
        bank0 = self.sets[1]
        self.next_bank = [image[key] for key in bank0]
        self.applied_bank = list(self.next_bank)
        self.select = 0
        self.next_set = 0
        self.applied_set = 0
        self.edge1 = 0
        self.edge2 = 0
        self.landed = 0
        self.recompute = 0
        self.hold = 0
        self.last_select = 0
        self.pending = 0
        self.dirty = 0
        self.en = (self.k("CTRL_RESET") >> self.k("CTRL_EN_LSB")) & 1
        self.irq_fault_en = 0
        self.irq_warn_en = 0
        self.warn = 0
        self.adc_cause = 0
        self.adc_fault_before = 0
        self.duty = 0
        self.tlm_ctrl = self.k("TLM_CTRL_RESET") & self.tlm_window_mask
        self.fault_clr = 0
        self.phase_fault_clr = 0
        self.tlm_clear = 0
        self.commit_pulse = 0
        self.irq = 0
        # scrubber: walk, read stage, compaction stage and decision
        self.walk = 0
        self.read_stage = None
        self.fold = None
        self.misr_a = MISR_SEED
        self.misr_b = MISR_SEED
        self.decision = None
        self.repairs = 0
        self.faults = 0

    def image(self):
        """Every set word as a commit of the present shadow set would load it."""
        image = {}
        for key in self.pass_words:
            if isinstance(key, tuple):
                _, bank, index = key
                main = self.addr("BANK_BASE") + self.k("BANK_STRIDE") * bank + self.k(f"BANK_{DERIVED_WORDS[index]}_OFS")
                image[key] = self.derive(self.shadow[main])
            else:
                image[key] = self.shadow[key]
        return image

    # decode

    def is_mapped(self, address):
        return address & 3 == 0 and address in self.mapped

    def refused(self, inputs):
        address = inputs["paddr"]
        if address & 3 or address not in self.mapped:
            return True
        return bool(inputs["pwrite"] and in_config_space(address) and self.pending)

    def response(self, inputs):
        """(pready, pslverr, prdata) during the clock with these inputs."""
        access = inputs["psel"] and inputs["penable"] and inputs["bus_rst_n"]
        if not access:
            return 1, 0, 0
        if not inputs["rst_n"]:
            return 1, 1, 0
        if self.refused(inputs):
            return 1, 1, 0
        if inputs["pwrite"]:
            return 1, 0, 0
        return 1, 0, self.read(inputs["paddr"], inputs)

    def read(self, address, inputs):
        c = self.k
        if address in self.committed:
            return self.shadow[address]
        if address in self.tlm_words:
            return inputs["tlm_rdata_i"]
        if address in self.derived_words:
            if not self.has_rpr:
                return 0
            bank = (address - self.addr("SHADOW_COEF")) // SHADOW_COEF_STRIDE
            index = (address - self.addr("SHADOW_COEF")) % SHADOW_COEF_STRIDE // 4
            return self.copy_a[("pair", bank, index)]
        if address in self.iph_words:
            k = self.iph_words[address]
            return sign_extend(inputs["adc_iph_i"] >> (c("IPH_W") * k), c("IPH_W"))
        name = self.live_words[address]
        if name == "ID":
            return c("ID_VALUE")
        if name == "BUILD":
            return (
                (self.phases << c("BUILD_PHASES_LSB"))
                | (int(self.has_rpr) << c("BUILD_HAS_RPR_LSB"))
                | (int(self.has_tre) << c("BUILD_HAS_TRE_LSB"))
            )
        if name == "CTRL":
            return self.en << c("CTRL_EN_LSB")
        if name == "COMMIT":
            return self.pending << c("COMMIT_PENDING_LSB")
        if name == "STATUS":
            return (
                (inputs["prot_run_i"] << c("STATUS_RUN_LSB"))
                | (inputs["prot_pgood_i"] << c("STATUS_PGOOD_LSB"))
                | (inputs["prot_enable_i"] << c("STATUS_ENABLE_LSB"))
                | (inputs["prot_uvlo_i"] << c("STATUS_UVLO_LSB"))
                | (self.pending << c("STATUS_PENDING_LSB"))
                | (inputs["rpr_lock_i"] << c("STATUS_LOCK_LSB"))
                | (inputs["tre_active_i"] << c("STATUS_OVERRIDE_LSB"))
                | (inputs["prot_discharge_i"] << c("STATUS_DISCHARGE_LSB"))
                | (inputs["phmgr_count_i"] << c("STATUS_COUNT_LSB"))
                | (inputs["phmgr_mask_i"] << c("STATUS_MASK_LSB"))
            )
        if name == "FAULT":
            return inputs["prot_fault_i"]
        if name == "WARN":
            return self.warn
        if name == "IRQ_FAULT_EN":
            return self.irq_fault_en
        if name == "IRQ_WARN_EN":
            return self.irq_warn_en
        if name == "PHASE_FAULT":
            return inputs["prot_phase_fault_i"]
        if name == "ADC_CAUSE":
            return self.adc_cause
        if name == "ERR":
            return sign_extend(inputs["adc_err_i"], c("ERR_W"))
        if name == "VOUT":
            return inputs["adc_vout_i"]
        if name == "VIN":
            return inputs["adc_vin_i"]
        if name == "IOUT":
            return sign_extend(inputs["adc_itot_i"], c("ITOT_W"))
        if name == "TEMP":
            return inputs["adc_temp_i"]
        if name == "DAC":
            return inputs["ref_dac_i"]
        if name == "DUTY":
            return self.duty
        if name == "REF":
            return inputs["ref_value_i"]
        if name == "TLM_CTRL":
            return self.tlm_ctrl
        if name == "HICCUP_COUNT":
            return inputs["prot_hiccup_count_i"]
        raise KeyError(hex(address))

    def derive(self, main):
        return regmap.shadow_word(main)

    # outputs

    def bank_select(self, count):
        if count == 0:
            return 0
        return min(count, self.k("BANKS")) - 1

    def commit_due(self, inputs):
        return bool(inputs["adc_upd_i"] and self.pending and not inputs["tre_active_i"])

    def min_time_error(self):
        return min_times_exceed(self.shadow[self.addr("PWM_PERIOD")], self.shadow[self.addr("PWM_MIN")])

    def parity_error(self):
        return any(self.parity[a] != parity(value) for a, value in self.shadow.items())

    def refusal(self, inputs):
        return self.commit_due(inputs) and (self.min_time_error() or self.parity_error())

    def landing(self, inputs):
        return self.commit_due(inputs) and not self.refusal(inputs)

    def outputs(self, inputs=None):
        values = {
            "regs_en_o": self.en,
            "regs_fault_clr_o": self.fault_clr,
            "regs_phase_fault_clr_o": self.phase_fault_clr,
            "regs_commit_o": self.commit_pulse,
            "regs_tlm_clear_o": self.tlm_clear,
            "cfg_tlm_window_o": self.tlm_ctrl >> self.k("TLM_CTRL_WINDOW_LSB"),
            "irq_o": self.irq,
        }
        for port, (register, lsb, width) in CFG_OUTPUTS.items():
            word = self.applied_global[self.addr(register)]
            values[port] = (word >> self.k(lsb)) & ones(self.k(width))
        add = drop = 0
        for n in range(self.k("PH_THRESH_WORDS")):
            word = self.applied_global[self.addr("PH_THRESH") + 4 * n]
            add |= ((word >> self.k("PH_THRESH_ADD_LSB")) & ones(PH_THRESH_FIELD_W)) << (PH_THRESH_FIELD_W * n)
            drop |= ((word >> self.k("PH_THRESH_DROP_LSB")) & ones(PH_THRESH_FIELD_W)) << (PH_THRESH_FIELD_W * n)
        values["cfg_ph_add_o"] = add
        values["cfg_ph_drop_o"] = drop
        names = list(BANK_WORDS)
        for port, word in BANK_OUTPUTS.items():
            values[port] = self.applied_bank[names.index(word)]
        scoef = ones(self.k("SCOEF_W"))
        for port, (word, upper) in SHADOW_OUTPUTS.items():
            pair = self.applied_bank[len(names) + DERIVED_WORDS.index(word)] if self.has_rpr else 0
            values[port] = (pair >> (SHADOW_COEF_UPPER_LSB if upper else 0)) & scoef
        values["regs_recompute_o"] = self.recompute
        values["regs_bank_hold_o"] = self.hold
        values["cfg_next_kp_o"] = self.next_bank[names.index("KP")]
        values["cfg_next_imax_o"] = self.next_bank[names.index("IMAX")]
        values["cfg_next_imin_o"] = self.next_bank[names.index("IMIN")]
        pair = self.next_bank[len(names)] if self.has_rpr else 0
        values["cfg_next_skp_lo_o"] = pair & scoef
        values["cfg_next_skp_up_o"] = (pair >> SHADOW_COEF_UPPER_LSB) & scoef
        if inputs is not None:
            landing = self.landing(inputs) if inputs["rst_n"] else False
            decision = self.decision
            repair = decision is not None and decision[0] in ("a", "b", "sig")
            fault = decision is not None and decision[0] == "fault"
            values["regs_scrub_repair_o"] = int(repair and not landing)
            values["regs_cfg_fault_o"] = int(fault and not landing)
            access = inputs["psel"] and inputs["penable"] and inputs["bus_rst_n"] and inputs["rst_n"]
            values["regs_tlm_rd_o"] = int(bool(
                access and not inputs["pwrite"] and not self.refused(inputs) and inputs["paddr"] in self.tlm_words))
        return values

    def set_last(self, number):
        return len(self.sets[number]) - 1

    # one rising edge

    def step(self, inputs, tmr_upset=False):
        if not inputs["rst_n"]:
            self.reset()
            return
        c = self.k
        access = inputs["psel"] and inputs["penable"] and inputs["bus_rst_n"]
        write = access and inputs["pwrite"] and not self.refused(inputs)
        address = inputs["paddr"]
        data = inputs["pwdata"]
        landing = self.landing(inputs)
        due = self.commit_due(inputs)
        refusal = due and not landing
        upd = inputs["adc_upd_i"]
        shadow_write = write and address in self.committed and self.committed[address][1] != 0
        outputs = self.outputs(inputs)
        old_a = dict(self.copy_a)
        old_b = dict(self.copy_b)
        old_sig = list(self.sig)
        # the shadow signature follows the stored one while the shadow set is clean, and then
        # changes by the signature of each change of the shadow set
        if not self.dirty and not self.pending:
            self.clean_sig = list(old_sig)
            self.clean_image = self.image()

        # applied global words at edge 0, from the copies before the edge
        if upd:
            for a in self.applied_global:
                if old_a[a] == old_b[a]:
                    self.applied_global[a] = old_a[a]

        # applied bank words load the next words, next words at edge 2, selection at edge 1
        old_applied_bank = list(self.applied_bank)
        old_applied_set = self.applied_set
        old_select = self.select
        if upd:
            self.applied_bank = list(self.next_bank)
            self.applied_set = self.next_set
        # a set with any differing word is not switched to; the applied set stays whole
        words = self.sets[1 + old_select]
        clean = all(old_a[key] == old_b[key] for key in words)
        if self.edge2:
            if clean:
                self.next_bank = [old_a[key] for key in words]
                self.next_set = old_select
            else:
                self.next_bank = list(old_applied_bank)
                self.next_set = old_applied_set
        if self.edge1:
            self.select = c("DERATED_SET") if inputs["rpr_lock_i"] else self.bank_select(inputs["bank_count_i"])
        if upd:
            self.recompute = 0
            if landing:
                self.landed = 1
        jump = None
        if not upd and self.edge2:
            self.recompute = int(clean and (old_select != old_applied_set or self.landed))
            # a switch put off holds the phase manager's present with it, and sends the
            # scrubber to the selected set unless the last edge 2 held a switch to it already
            put_off = not clean and old_select != old_applied_set
            if put_off and not (self.hold and self.last_select == old_select):
                jump = 1 + old_select
            self.hold = int(put_off)
            self.last_select = old_select
            if clean:
                self.landed = 0
        self.edge2 = self.edge1
        self.edge1 = int(bool(upd))

        # scrubber, all stages from the state before the edge
        self.step_scrub(landing, old_a, old_b, old_sig, jump)

        # copies and signatures: a landing wins over a rewrite
        if landing:
            image = self.image()
            self.copy_a = dict(image)
            self.copy_b = dict(image)
            self.sig = [
                self.clean_sig[number] ^ signature(image[key] for key in words)
                ^ signature(self.clean_image[key] for key in words)
                for number, words in enumerate(self.sets)
            ]
        elif self.applied_decision is not None:
            kind, number, data_word = self.applied_decision
            for key in self.sets[number]:
                if kind == "a":
                    self.copy_a[key] = old_b[key]
                elif kind == "b":
                    self.copy_b[key] = old_a[key]
            if kind == "sig":
                self.sig[number] = data_word

        # shadow refresh where the copies agree, writes win
        if not self.dirty and not self.pending:
            for a in self.shadow:
                if old_a[a] == old_b[a]:
                    self.shadow[a] = old_a[a]
                    self.parity[a] = parity(old_a[a])
        if shadow_write:
            self.shadow[address] = data & self.committed[address][1]
            self.parity[address] = parity(self.shadow[address])

        commit_request = write and address == self.addr("COMMIT") and (data >> c("COMMIT_GO_LSB")) & 1
        if commit_request and not self.pending:
            self.pending = 1
        elif due:
            self.pending = 0
        if shadow_write:
            self.dirty = 1
        elif due:
            self.dirty = 0
        self.commit_pulse = int(bool(landing))
        refused_before = self.refused_pulse
        self.refused_pulse = int(bool(refusal))

        if write and address == self.addr("CTRL"):
            self.en = (data >> c("CTRL_EN_LSB")) & 1
        self.fault_clr = data & self.fault_mask if write and address == self.addr("FAULT") else 0
        self.phase_fault_clr = data & ones(self.phases) if write and address == self.addr("PHASE_FAULT") else 0
        self.tlm_clear = int(bool(write and address == self.addr("TLM_CTRL") and (data >> c("TLM_CTRL_CLEAR_LSB")) & 1))

        # interrupt from the status before this edge
        self.irq = int(
            bool(inputs["prot_fault_i"] & self.irq_fault_en) or bool(self.warn & self.irq_warn_en)
        )
        if write and address == self.addr("IRQ_FAULT_EN"):
            self.irq_fault_en = data & self.fault_mask
        if write and address == self.addr("IRQ_WARN_EN"):
            self.irq_warn_en = data & self.warn_mask

        event = inputs["adc_warn_i"] << c("WARN_ERR_REPEAT_LSB")
        event |= (inputs["prot_warn_i"] & 1) << c("WARN_OT_LSB")
        event |= ((inputs["prot_warn_i"] >> 1) & 1) << c("WARN_UVLO_LSB")
        event |= ((inputs["prot_warn_i"] >> 2) & 1) << c("WARN_HICCUP_LSB")
        event |= outputs["regs_scrub_repair_o"] << c("WARN_SCRUB_LSB")
        event |= inputs["rpr_violation_i"] << c("WARN_VIOLATION_LSB")
        event |= inputs["rpr_reject_i"] << c("WARN_REJECT_LSB")
        event |= inputs["rpr_rollback_evt_i"] << c("WARN_ROLLBACK_LSB")
        event |= inputs["tre_warn_i"] << c("WARN_TRANSIENT_LSB")
        event |= inputs["pid_state_err_i"] << c("WARN_STATE_LSB")
        event |= refused_before << c("WARN_CFG_ERR_LSB")
        if (inputs["prot_tmr_err_i"] or inputs["phmgr_tmr_err_i"] or inputs["ref_tmr_err_i"]
                or inputs["rpr_tmr_err_i"] or tmr_upset):
            event |= 1 << c("WARN_TMR_LSB")
        clear = data & self.warn_mask if write and address == self.addr("WARN") else 0
        self.warn = (self.warn & ~clear) | event
        self.repairs += outputs["regs_scrub_repair_o"]
        self.faults += outputs["regs_cfg_fault_o"]

        adc_fault = (inputs["prot_fault_i"] >> c("FAULT_ADC_LSB")) & 1
        if self.adc_fault_before and not adc_fault:
            self.adc_cause = 0
        self.adc_cause |= inputs["adc_cause_i"]
        self.adc_fault_before = adc_fault

        if inputs["pid_vld_i"]:
            self.duty = inputs["pid_duty_i"]
        if write and address == self.addr("TLM_CTRL"):
            self.tlm_ctrl = data & self.tlm_window_mask

    def step_scrub(self, landing, old_a, old_b, old_sig, jump=None):
        """One edge of the scrubber. Word k of the pass is read at one edge, compacted at the
        next, compared at the one after, and its set is rewritten at the third. A landing
        restarts the pass at set 0 and a jump at the first word of set jump, and both drop
        the words in flight."""
        flush = landing or jump is not None
        # the decision registered at the last edge acts at this one
        self.applied_decision = None
        if self.decision is not None and self.decision[0] in ("a", "b", "sig"):
            self.applied_decision = self.decision
        decision = None
        if self.fold is not None and self.fold["last"] and not flush:
            number = self.fold["set"]
            stored = old_sig[number]
            verdict = scrub_verdict(self.misr_a, self.misr_b, stored)
            if verdict != "none":
                decision = (VERDICT_ACTIONS[verdict], number, self.misr_a if verdict != "fault" else 0)
        fold = None
        if self.read_stage is not None:
            read = self.read_stage
            self.misr_a = misr_step(MISR_SEED if read["first"] else self.misr_a, read["a"])
            self.misr_b = misr_step(MISR_SEED if read["first"] else self.misr_b, read["b"])
            if not flush:
                fold = {"last": read["last"], "set": read["set"]}
        read_stage = None
        key = self.pass_words[self.walk]
        number = self.set_of[key]
        first = self.sets[number].index(key) == 0
        last = self.sets[number].index(key) == self.set_last(number)
        if not flush:
            read_stage = {"a": old_a[key], "b": old_b[key], "first": first, "last": last, "set": number}
        if landing or self.walk == len(self.pass_words) - 1:
            self.walk = 0
        else:
            self.walk += 1
        if jump is not None and not landing:
            self.walk = self.pass_words.index(self.sets[jump][0])
        self.decision = decision
        self.fold = fold
        self.read_stage = read_stage

    # test helpers

    def upset_shadow(self, address, value):
        self.shadow[address] = value

    def upset_parity(self, address):
        self.parity[address] ^= 1

    def upset_copy(self, key, copy, value):
        (self.copy_a if copy == "a" else self.copy_b)[key] = value

    def upset_signature(self, number, value):
        self.sig[number] = value

    def upset_applied(self, address, value):
        self.applied_global[address] = value

    def readable_addresses(self):
        return sorted(self.mapped)
