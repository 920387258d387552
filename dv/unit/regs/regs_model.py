"""Cycle model of the register block, written from the register map include
and the specification's configuration and register-map sections.

The model is stepped once per clock with the inputs that the block samples at
the rising edge.  Between steps it answers what the block shows during the
clock: the access-phase response and every registered output.
"""

from regmap import BANK_RESETS_INCLUDE, FORMATS_INCLUDE, REGMAP_INCLUDE, STATES_INCLUDE, parse_localparams

WORD = 0xFFFF_FFFF

# field layout of every committed global word: (lsb, width), where a string
# names an include constant
GLOBAL_FIELDS = {
    "VID": [(0, "DAC_W")],
    "DVID_SLEW": [(0, "SLEW_W")],
    "SS_SLEW": [(0, "SLEW_W")],
    "SD_SLEW": [(0, "SLEW_W")],
    "LOADLINE": [(0, "LL_W")],
    "PWM_PERIOD": [(0, "COARSE_W"), ("PWM_PERIOD_IND_LSB", "PWM_PERIOD_IND_W")],
    "PWM_MIN": [("PWM_MIN_MIN_ON_LSB", "MINTIME_W"), ("PWM_MIN_MIN_OFF_LSB", "MINTIME_W")],
    "DUTY_LIMIT": [("DUTY_LIMIT_DMIN_LSB", "DUTY_W"), ("DUTY_LIMIT_DMAX_LSB", "DUTY_W")],
    "FF": [("FF_VIN_NOM_LSB", "VIN_W"), ("FF_EN_LSB", 1)],
    "OV": [("OV_LIMIT_LSB", "VOUT_W"), ("OV_COUNT_LSB", "COUNT_W")],
    "OV_END": [(0, "VOUT_W")],
    "UV": [("UV_LIMIT_LSB", "VOUT_W"), ("UV_COUNT_LSB", "COUNT_W")],
    "OCP": [("OCP_LIMIT_LSB", "ITOT_W"), ("OCP_COUNT_LSB", "COUNT_W")],
    "OCP_PHASE": [
        ("OCP_PHASE_LIMIT_LSB", "IPH_W"),
        ("OCP_PHASE_COUNT_LSB", "COUNT_W"),
        ("OCP_PHASE_CBC_LSB", "IPH_W"),
    ],
    "OCP_NEG": [(0, "IPH_W")],
    "OT": [("OT_LIMIT_LSB", "TEMP_W"), ("OT_WARN_LSB", "TEMP_W"), ("OT_COUNT_LSB", "COUNT_W")],
    "UVLO": [("UVLO_OFF_LSB", "VIN_W"), ("UVLO_ON_LSB", "VIN_W"), ("UVLO_COUNT_LSB", "COUNT_W")],
    "PGOOD": [("PGOOD_WINDOW_LSB", "PGOOD_WINDOW_W"), ("PGOOD_DELAY_LSB", "PGOOD_DELAY_W")],
    "ADC_CFG": [
        ("ADC_CFG_TIMEOUT_LSB", "TIMEOUT_W"),
        ("ADC_CFG_TAG_LIMIT_LSB", "COUNT_W"),
        ("ADC_CFG_XCHK_TOL_LSB", "ADC_CFG_XCHK_TOL_W"),
        ("ADC_CFG_XCHK_COUNT_LSB", "COUNT_W"),
    ],
    "ADC_REPEAT": [(0, "ADC_REPEAT_W")],
    "FAULT_MODE": [("FAULT_OVP_LSB", 1), ("FAULT_UVP_LSB", 1), ("FAULT_OCP_LSB", 1), ("FAULT_OT_LSB", 1)],
    "HICCUP": [("HICCUP_WAIT_LSB", "HICCUP_WAIT_W"), ("HICCUP_RETRIES_LSB", 4)],
    "INTEG_START": [(0, "LIMIT_W")],
    "PHASE_CFG": [
        ("PHASE_CFG_INSTALLED_LSB", 8),
        ("PHASE_CFG_MANAGE_LSB", 1),
        ("PHASE_CFG_ROTATE_LSB", 1),
        ("PHASE_CFG_BALANCE_LSB", 1),
        ("PHASE_CFG_DIODE_LSB", 1),
    ],
    "PH_TIMING": [("PH_TIMING_DWELL_LSB", 16), ("PH_TIMING_ROTATE_LSB", 16)],
    "PH_FILTER": [(0, 4)],
    "DVID_FAST": [(0, "SLEW_W")],
    "BAL": [("BAL_LIMIT_LSB", "BAL_LIMIT_W"), ("BAL_GAIN_LSB", 4), ("BAL_IGAIN_LSB", 4)],
    "DE": [(0, 10)],
    "TRE_APPLY": [("TRE_APPLY_LEVEL_LSB", 9), ("TRE_APPLY_LAG_LSB", 7), ("TRE_APPLY_SLOPE_LSB", 9)],
    "TRE_RELEASE": [("TRE_RELEASE_LEVEL_LSB", 9), ("TRE_RELEASE_SLOPE_LSB", 9)],
    "TRE_EXIT": [("TRE_EXIT_APPLY_LSB", 9), ("TRE_EXIT_RELEASE_LSB", 9)],
    "TRE_TIME": [("TRE_TIME_APPLY_LSB", 12), ("TRE_TIME_RELEASE_LSB", 12)],
    "TRE_CFG": [("TRE_CFG_BLANK_LSB", 12), ("TRE_CFG_EN_LSB", 1), ("TRE_CFG_GAIN_LSB", 8)],
    "RPR_GUARD": [("RPR_GUARD_GUARD_LSB", 16), ("RPR_GUARD_WIDTH_LSB", 16)],
    "RPR_CFG": [
        ("RPR_CFG_FINE_LSB", 8),
        ("RPR_CFG_REJECT_LSB", 8),
        ("RPR_CFG_RELOCK_LSB", 12),
        ("RPR_CFG_EN_LSB", 1),
    ],
}
TRE_REGISTERS = ("TRE_APPLY", "TRE_RELEASE", "TRE_EXIT", "TRE_TIME", "TRE_CFG")
RPR_REGISTERS = ("RPR_GUARD", "RPR_CFG")
PH_THRESH_FIELD_W = 13

BANK_FIELDS = {
    "KP": "COEF_W",
    "KI": "COEF_W",
    "KD": "COEF_W",
    "ALPHA": "COEF_W",
    "KAW": "COEF_W",
    "IMAX": "LIMIT_W",
    "IMIN": "LIMIT_W",
    "UMAX": "CMD_W",
    "UMIN": "CMD_W",
}

SHADOW_COEF_STRIDE = 0x20
SHADOW_COEF_WORDS = ("KP", "KI", "KD", "ALPHA", "KAW")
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
    for word in SHADOW_COEF_WORDS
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

# configuration signature
SIG_POLY = 0x04C1_1DB7
SIG_SEED = 0xFFFF_FFFF
GLOBAL_WORDS = 44


def misr(words):
    """Signature of a list of 32-bit words, as the specification defines it."""
    state = SIG_SEED
    for word in words:
        feedback = SIG_POLY if state >> 31 else 0
        state = ((state << 1) & WORD) ^ feedback ^ (word & WORD)
    return state


def step_misr(state, word):
    feedback = SIG_POLY if state >> 31 else 0
    return ((state << 1) & WORD) ^ feedback ^ (word & WORD)


def ones(width):
    return (1 << width) - 1


def parity(value):
    return bin(value).count("1") & 1


def sign_extend(value, width):
    value &= ones(width)
    if value >> (width - 1):
        value -= 1 << width
    return value & WORD


def signed(value, width):
    value &= ones(width)
    return value - (1 << width) if value >> (width - 1) else value


def shadow_coefficients(main, main_width, shadow_width):
    """Lower and upper shadow coefficients: the main one without its low bits,
    rounded down and up, as a 10-bit pair word."""
    value = signed(main, main_width)
    scale = 1 << (main_width - shadow_width)
    lower = value // scale
    upper = -((-value) // scale)
    upper = min(upper, (1 << (shadow_width - 1)) - 1)
    return (lower & ones(shadow_width)) | ((upper & ones(shadow_width)) << SHADOW_COEF_UPPER_LSB)


class RegsModel:
    def __init__(self, phases=8, has_rpr=True, has_tre=True):
        self.c = parse_localparams(FORMATS_INCLUDE, STATES_INCLUDE, REGMAP_INCLUDE, BANK_RESETS_INCLUDE)
        self.phases = phases
        self.has_rpr = bool(has_rpr)
        self.has_tre = bool(has_tre)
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

    def _mask(self, fields):
        mask = 0
        for lsb, width in fields:
            mask |= ones(self.k(width)) << self.k(lsb)
        return mask

    def _build_map(self):
        # committed global words: address -> (name, mask, reset)
        self.global_words = {}
        for name, fields in GLOBAL_FIELDS.items():
            mask = self._mask(fields)
            if name in TRE_REGISTERS and not self.has_tre:
                mask = 0
            if name in RPR_REGISTERS and not self.has_rpr:
                mask = 0
            reset = self.k(f"{name}_RESET")
            self.global_words[self.addr(name)] = (name, mask, reset & mask)
        thresh_mask = (ones(PH_THRESH_FIELD_W) << self.k("PH_THRESH_ADD_LSB")) | (
            ones(PH_THRESH_FIELD_W) << self.k("PH_THRESH_DROP_LSB")
        )
        step = self.k("PH_THRESH_ADD_STEP")
        hyst = self.k("PH_THRESH_HYST")
        for n in range(1, self.k("PH_THRESH_WORDS") + 1):
            add = step * n
            drop = max(0, step * (n - 1) - hyst)
            reset = (add << self.k("PH_THRESH_ADD_LSB")) | (drop << self.k("PH_THRESH_DROP_LSB"))
            self.global_words[self.addr("PH_THRESH") + 4 * (n - 1)] = (f"PH_THRESH{n}", thresh_mask, reset & thresh_mask)

        # bank words: address -> (set, word name, mask, reset)
        self.bank_words = {}
        for bank in range(self.k("BANK_SETS")):
            for word, width in BANK_FIELDS.items():
                address = self.addr("BANK_BASE") + self.k("BANK_STRIDE") * bank + self.k(f"BANK_{word}_OFS")
                mask = ones(self.k(width))
                self.bank_words[address] = (bank, word, mask, self.k(f"BANK{bank}_{word}_RESET") & mask)

        self.committed = dict(self.global_words)
        for address, (_, _, mask, reset) in self.bank_words.items():
            self.committed[address] = (None, mask, reset)

        # telemetry data, read through tlm_rdata_i
        self.tlm_words = set(range(self.addr("TLM_CTRL") + 4, self.addr("LOCKS") + 4, 4))
        log_span = self.k("LOG_ENTRIES") * self.k("LOG_STRIDE")
        self.tlm_words |= set(range(self.addr("LOG_BASE"), self.addr("LOG_BASE") + log_span, 4))
        self.zero_words = self.tlm_words
        # derived shadow coefficients: address -> bank word address; the derated set's words
        # fall in the log window, which keeps them
        self.derived_words = {}
        for bank in range(self.k("BANK_SETS")):
            for index, word in enumerate(SHADOW_COEF_WORDS):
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
        self.mapped = (
            set(self.committed) | self.zero_words | set(self.iph_words) | set(self.live_words) | set(self.derived_words)
        )
        self.cfg_first = self.addr("CFG_BASE")
        self.cfg_last = self.addr("CFG_LAST")

        # sets in signature order: a key is a committed address or ("pair", bank, index)
        self.sets = [sorted(self.global_words)]
        for bank in range(self.k("BANK_SETS")):
            words = [self.addr("BANK_BASE") + self.k("BANK_STRIDE") * bank + self.k(f"BANK_{w}_OFS")
                     for w in BANK_FIELDS]
            if self.has_rpr:
                words += [("pair", bank, index) for index in range(len(SHADOW_COEF_WORDS))]
            self.sets.append(words)
        self.pass_words = [key for words in self.sets for key in words]
        self.set_of = {key: number for number, words in enumerate(self.sets) for key in words}
        self.pair_address = {("pair", bank, index): self.addr("SHADOW_COEF") + SHADOW_COEF_STRIDE * bank + 4 * index
                             for bank in range(self.k("BANK_SETS")) for index in range(len(SHADOW_COEF_WORDS))}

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
        self.sig = [misr(image[key] for key in words) for words in self.sets]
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
        self.misr_a = SIG_SEED
        self.misr_b = SIG_SEED
        self.decision = None
        self.repairs = 0
        self.faults = 0

    def image(self):
        """Every set word as a commit of the present shadow set would load it."""
        image = {}
        for key in self.pass_words:
            if isinstance(key, tuple):
                _, bank, index = key
                main = self.addr("BANK_BASE") + self.k("BANK_STRIDE") * bank + self.k(f"BANK_{SHADOW_COEF_WORDS[index]}_OFS")
                image[key] = self.derive(self.shadow[main])
            else:
                image[key] = self.shadow[key]
        return image

    # decode

    def is_mapped(self, address):
        return address & 3 == 0 and address in self.mapped

    def in_cfg_space(self, address):
        return self.cfg_first <= (address & ~3) <= self.cfg_last

    def refused(self, inputs):
        address = inputs["paddr"]
        if address & 3 or address not in self.mapped:
            return True
        return bool(inputs["pwrite"] and self.in_cfg_space(address) and self.pending)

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
        return shadow_coefficients(main, self.k("COEF_W"), self.k("SCOEF_W"))

    # outputs

    def bank_select(self, count):
        if count == 0:
            return 0
        return min(count, self.k("BANKS")) - 1

    def commit_due(self, inputs):
        return bool(inputs["adc_upd_i"] and self.pending and not inputs["tre_active_i"])

    def min_time_error(self):
        """MIN_ON + MIN_OFF of the shadow set beyond its period, each as the PWM acts on it."""
        period = max(self.shadow[self.addr("PWM_PERIOD")] & ones(self.k("COARSE_W")), 32)
        word = self.shadow[self.addr("PWM_MIN")]
        on = max((word >> self.k("PWM_MIN_MIN_ON_LSB")) & ones(self.k("MINTIME_W")), 1)
        off = max((word >> self.k("PWM_MIN_MIN_OFF_LSB")) & ones(self.k("MINTIME_W")), 1)
        return on + off > period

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
        names = list(BANK_FIELDS)
        for port, word in BANK_OUTPUTS.items():
            values[port] = self.applied_bank[names.index(word)]
        scoef = ones(self.k("SCOEF_W"))
        for port, (word, upper) in SHADOW_OUTPUTS.items():
            pair = self.applied_bank[len(names) + SHADOW_COEF_WORDS.index(word)] if self.has_rpr else 0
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
                self.clean_sig[number] ^ misr(image[key] for key in words)
                ^ misr(self.clean_image[key] for key in words)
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
            a_good = self.misr_a == stored
            b_good = self.misr_b == stored
            if a_good and not b_good:
                decision = ("b", number, self.misr_a)
            elif b_good and not a_good:
                decision = ("a", number, self.misr_a)
            elif not a_good and not b_good:
                decision = ("sig", number, self.misr_a) if self.misr_a == self.misr_b else ("fault", number, 0)
        fold = None
        if self.read_stage is not None:
            read = self.read_stage
            self.misr_a = misr([read["a"]]) if read["first"] else step_misr(self.misr_a, read["a"])
            self.misr_b = misr([read["b"]]) if read["first"] else step_misr(self.misr_b, read["b"])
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
