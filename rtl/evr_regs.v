module evr_regs #(
    parameter integer PHASES  = 8,
    parameter integer HAS_RPR = 1,
    parameter integer HAS_TRE = 1
) (
    clk,
    rst_n,
    bus_rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    adc_upd_i,
    bank_count_i,
    rpr_lock_i,
    tre_active_i,
    prot_run_i,
    prot_pgood_i,
    prot_enable_i,
    prot_uvlo_i,
    prot_discharge_i,
    prot_fault_i,
    prot_phase_fault_i,
    prot_warn_i,
    prot_hiccup_count_i,
    prot_tmr_err_i,
    phmgr_tmr_err_i,
    ref_tmr_err_i,
    rpr_tmr_err_i,
    rpr_violation_i,
    rpr_reject_i,
    rpr_rollback_evt_i,
    tre_warn_i,
    pid_state_err_i,
    phmgr_count_i,
    phmgr_mask_i,
    adc_cause_i,
    adc_warn_i,
    adc_err_i,
    adc_vout_i,
    adc_vin_i,
    adc_itot_i,
    adc_temp_i,
    adc_iph_i,
    ref_dac_i,
    ref_value_i,
    pid_duty_i,
    pid_vld_i,
    tlm_rdata_i,
    regs_en_o,
    regs_fault_clr_o,
    regs_phase_fault_clr_o,
    regs_commit_o,
    regs_cfg_fault_o,
    regs_scrub_repair_o,
    regs_tlm_rd_o,
    regs_tlm_clear_o,
    irq_o,
    cfg_vid_o,
    cfg_dvid_slew_o,
    cfg_ss_slew_o,
    cfg_sd_slew_o,
    cfg_loadline_o,
    cfg_period_o,
    cfg_ind_o,
    cfg_min_on_o,
    cfg_min_off_o,
    cfg_dmin_o,
    cfg_dmax_o,
    cfg_vin_nom_o,
    cfg_ff_en_o,
    cfg_ov_limit_o,
    cfg_ov_count_o,
    cfg_ov_end_o,
    cfg_uv_limit_o,
    cfg_uv_count_o,
    cfg_ocp_limit_o,
    cfg_ocp_count_o,
    cfg_ocp_phase_limit_o,
    cfg_ocp_phase_count_o,
    cfg_ocp_phase_cbc_o,
    cfg_ocp_neg_o,
    cfg_ot_limit_o,
    cfg_ot_warn_o,
    cfg_ot_count_o,
    cfg_uvlo_off_o,
    cfg_uvlo_on_o,
    cfg_uvlo_count_o,
    cfg_pg_window_o,
    cfg_pg_delay_o,
    cfg_adc_timeout_o,
    cfg_tag_limit_o,
    cfg_xchk_tol_o,
    cfg_xchk_count_o,
    cfg_adc_repeat_o,
    cfg_integ_start_o,
    cfg_installed_o,
    cfg_balance_o,
    cfg_diode_o,
    cfg_bal_limit_o,
    cfg_bal_gain_o,
    cfg_bal_igain_o,
    cfg_de_o,
    cfg_manage_o,
    cfg_rotate_o,
    cfg_dwell_o,
    cfg_rotate_time_o,
    cfg_ph_filter_o,
    cfg_dvid_fast_o,
    cfg_ph_add_o,
    cfg_ph_drop_o,
    cfg_fault_mode_o,
    cfg_hiccup_wait_o,
    cfg_hiccup_retries_o,
    cfg_tlm_window_o,
    cfg_tre_apply_level_o,
    cfg_tre_apply_slope_o,
    cfg_tre_apply_lag_o,
    cfg_tre_release_level_o,
    cfg_tre_release_slope_o,
    cfg_tre_exit_apply_o,
    cfg_tre_exit_release_o,
    cfg_tre_time_apply_o,
    cfg_tre_time_release_o,
    cfg_tre_blank_o,
    cfg_tre_en_o,
    cfg_tre_gain_o,
    cfg_rpr_guard_o,
    cfg_rpr_width_o,
    cfg_rpr_fine_o,
    cfg_rpr_reject_o,
    cfg_rpr_relock_o,
    cfg_rpr_en_o,
    cfg_kp_o,
    cfg_ki_o,
    cfg_kd_o,
    cfg_alpha_o,
    cfg_kaw_o,
    cfg_imax_o,
    cfg_imin_o,
    cfg_umax_o,
    cfg_umin_o,
    cfg_skp_lo_o,
    cfg_skp_up_o,
    cfg_ski_lo_o,
    cfg_ski_up_o,
    cfg_skd_lo_o,
    cfg_skd_up_o,
    cfg_salpha_lo_o,
    cfg_salpha_up_o,
    cfg_skaw_lo_o,
    cfg_skaw_up_o,
    regs_recompute_o,
    regs_bank_hold_o,
    cfg_next_kp_o,
    cfg_next_imax_o,
    cfg_next_imin_o,
    cfg_next_skp_lo_o,
    cfg_next_skp_up_o
);

  `include "evr_formats.vh"
  `include "evr_states.vh"
  `include "evr_regmap.vh"
  `include "evr_sig.vh"

  // field widths that the include does not name
  localparam integer PROT_WARN_W = 3;
  localparam integer HICCUP_COUNT_W = EVR_HICCUP_COUNT_W;
  localparam integer HICCUP_RETRIES_W = EVR_HICCUP_RETRIES_W;
  localparam integer PH_TIMING_W = EVR_PH_TIMING_DWELL_W;
  localparam integer PH_FILTER_W = EVR_PH_FILTER_W;
  localparam integer PH_THRESH_W = EVR_ITOT_W;
  localparam integer TRE_LEVEL_W = EVR_ERR_W;
  localparam integer TRE_TIME_W = EVR_TRE_TIME_APPLY_W;
  localparam integer TRE_BLANK_W = EVR_TRE_CFG_BLANK_W;
  localparam integer RPR_GUARD_W = EVR_RPR_GUARD_GUARD_W;
  localparam integer RPR_FINE_W = EVR_RPR_CFG_FINE_W;
  localparam integer RPR_REJECT_W = EVR_RPR_CFG_REJECT_W;
  localparam integer RPR_RELOCK_W = EVR_RPR_CFG_RELOCK_W;
  localparam integer SHADOW_COEF_STRIDE = 32;
  localparam integer SHADOW_COEF_WORDS = EVR_DERIVED_WORDS;
  localparam integer SHADOW_COEF_LOWER_LSB = 0;
  localparam integer SHADOW_COEF_UPPER_LSB = 16;

  // address space
  localparam integer WORD_BYTES = EVR_DATA_W / 8;
  localparam integer WORD_SHIFT = $clog2(WORD_BYTES);
  localparam integer INDEX_W = EVR_ADDR_W - WORD_SHIFT;
  localparam integer GLOBAL_WORDS = EVR_GLOBAL_WORDS;
  localparam integer GLOBAL_INDEX_W = $clog2(GLOBAL_WORDS);
  localparam integer BANK_SET_W = $clog2(EVR_BANK_SETS);
  localparam integer BANK_WORD_W = $clog2(EVR_BANK_STRIDE / WORD_BYTES);
  localparam integer BANK_SPAN = EVR_BANK_SETS * EVR_BANK_STRIDE / WORD_BYTES;
  localparam integer LOG_SPAN = EVR_LOG_ENTRIES * EVR_LOG_STRIDE / WORD_BYTES;
  localparam integer SHADOW_COEF_SPAN = EVR_BANK_SETS * SHADOW_COEF_STRIDE / WORD_BYTES;
  localparam integer SHADOW_COEF_WORD_W = $clog2(SHADOW_COEF_STRIDE / WORD_BYTES);
  localparam integer TLM_SPAN = byte_offset(EVR_TLM_CTRL_ADDR, EVR_LOCKS_ADDR) / WORD_BYTES + 1;
  localparam integer CFG_SPAN = byte_offset(EVR_CFG_BASE_ADDR, EVR_CFG_LAST_ADDR) / WORD_BYTES + 1;
  localparam integer IPH_INDEX_W = (PHASES > 1) ? $clog2(PHASES) : 1;

  // configuration sets
  localparam integer DERIVED = (HAS_RPR != 0) ? EVR_DERIVED_WORDS : 0;
  localparam integer SET_WORDS = EVR_BANK_WORDS + DERIVED;
  localparam integer SET_BITS = SET_WORDS * EVR_DATA_W;
  localparam integer PASS_WORDS = GLOBAL_WORDS + EVR_BANK_SETS * SET_WORDS;

  // clock, resets and apb3
  input wire clk;
  input wire rst_n;
  input wire bus_rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [EVR_ADDR_W-1:0] paddr;
  input wire [EVR_DATA_W-1:0] pwdata;
  output reg [EVR_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // update and set selection
  input wire adc_upd_i;
  input wire [EVR_STATUS_COUNT_W-1:0] bank_count_i;
  input wire rpr_lock_i;
  input wire tre_active_i;

  // status sources
  input wire [EVR_RUN_W-1:0] prot_run_i;
  input wire prot_pgood_i;
  input wire prot_enable_i;
  input wire prot_uvlo_i;
  input wire prot_discharge_i;
  input wire [EVR_FAULT_W-1:0] prot_fault_i;
  input wire [PHASES-1:0] prot_phase_fault_i;
  input wire [PROT_WARN_W-1:0] prot_warn_i;
  input wire [HICCUP_COUNT_W-1:0] prot_hiccup_count_i;
  input wire prot_tmr_err_i;
  input wire phmgr_tmr_err_i;
  input wire ref_tmr_err_i;
  input wire rpr_tmr_err_i;
  input wire rpr_violation_i;
  input wire rpr_reject_i;
  input wire rpr_rollback_evt_i;
  input wire tre_warn_i;
  input wire pid_state_err_i;
  input wire [EVR_STATUS_COUNT_W-1:0] phmgr_count_i;
  input wire [PHASES-1:0] phmgr_mask_i;
  input wire [EVR_ADC_CAUSE_W-1:0] adc_cause_i;
  input wire [7:0] adc_warn_i;

  // live samples
  input wire [EVR_ERR_W-1:0] adc_err_i;
  input wire [EVR_VOUT_W-1:0] adc_vout_i;
  input wire [EVR_VIN_W-1:0] adc_vin_i;
  input wire [EVR_ITOT_W-1:0] adc_itot_i;
  input wire [EVR_TEMP_W-1:0] adc_temp_i;
  input wire [PHASES*EVR_IPH_W-1:0] adc_iph_i;
  input wire [EVR_DAC_W-1:0] ref_dac_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_DUTY_W-1:0] pid_duty_i;
  input wire pid_vld_i;
  input wire [EVR_DATA_W-1:0] tlm_rdata_i;

  // control outputs
  output wire regs_en_o;
  output reg [EVR_FAULT_W-1:0] regs_fault_clr_o;
  output reg [PHASES-1:0] regs_phase_fault_clr_o;
  output reg regs_commit_o;
  output wire regs_cfg_fault_o;
  output wire regs_scrub_repair_o;
  output wire regs_tlm_rd_o;
  output reg regs_tlm_clear_o;
  output reg irq_o;

  // applied global configuration
  output wire [EVR_DAC_W-1:0] cfg_vid_o;
  output wire [EVR_SLEW_W-1:0] cfg_dvid_slew_o;
  output wire [EVR_SLEW_W-1:0] cfg_ss_slew_o;
  output wire [EVR_SLEW_W-1:0] cfg_sd_slew_o;
  output wire [EVR_LL_W-1:0] cfg_loadline_o;
  output wire [EVR_COARSE_W-1:0] cfg_period_o;
  output wire [EVR_PWM_PERIOD_IND_W-1:0] cfg_ind_o;
  output wire [EVR_MINTIME_W-1:0] cfg_min_on_o;
  output wire [EVR_MINTIME_W-1:0] cfg_min_off_o;
  output wire [EVR_DUTY_W-1:0] cfg_dmin_o;
  output wire [EVR_DUTY_W-1:0] cfg_dmax_o;
  output wire [EVR_VIN_W-1:0] cfg_vin_nom_o;
  output wire cfg_ff_en_o;
  output wire [EVR_VOUT_W-1:0] cfg_ov_limit_o;
  output wire [EVR_COUNT_W-1:0] cfg_ov_count_o;
  output wire [EVR_VOUT_W-1:0] cfg_ov_end_o;
  output wire [EVR_VOUT_W-1:0] cfg_uv_limit_o;
  output wire [EVR_COUNT_W-1:0] cfg_uv_count_o;
  output wire [EVR_ITOT_W-1:0] cfg_ocp_limit_o;
  output wire [EVR_COUNT_W-1:0] cfg_ocp_count_o;
  output wire [EVR_IPH_W-1:0] cfg_ocp_phase_limit_o;
  output wire [EVR_COUNT_W-1:0] cfg_ocp_phase_count_o;
  output wire [EVR_IPH_W-1:0] cfg_ocp_phase_cbc_o;
  output wire [EVR_IPH_W-1:0] cfg_ocp_neg_o;
  output wire [EVR_TEMP_W-1:0] cfg_ot_limit_o;
  output wire [EVR_TEMP_W-1:0] cfg_ot_warn_o;
  output wire [EVR_COUNT_W-1:0] cfg_ot_count_o;
  output wire [EVR_VIN_W-1:0] cfg_uvlo_off_o;
  output wire [EVR_VIN_W-1:0] cfg_uvlo_on_o;
  output wire [EVR_COUNT_W-1:0] cfg_uvlo_count_o;
  output wire [EVR_PGOOD_WINDOW_W-1:0] cfg_pg_window_o;
  output wire [EVR_PGOOD_DELAY_W-1:0] cfg_pg_delay_o;
  output wire [EVR_TIMEOUT_W-1:0] cfg_adc_timeout_o;
  output wire [EVR_COUNT_W-1:0] cfg_tag_limit_o;
  output wire [EVR_ADC_CFG_XCHK_TOL_W-1:0] cfg_xchk_tol_o;
  output wire [EVR_COUNT_W-1:0] cfg_xchk_count_o;
  output wire [EVR_ADC_REPEAT_W-1:0] cfg_adc_repeat_o;
  output wire [EVR_LIMIT_W-1:0] cfg_integ_start_o;
  output wire [PHASES-1:0] cfg_installed_o;
  output wire cfg_balance_o;
  output wire cfg_diode_o;
  output wire [EVR_BAL_LIMIT_W-1:0] cfg_bal_limit_o;
  output wire [EVR_COUNT_W-1:0] cfg_bal_gain_o;
  output wire [EVR_COUNT_W-1:0] cfg_bal_igain_o;
  output wire [EVR_IPH_W-1:0] cfg_de_o;
  output wire cfg_manage_o;
  output wire cfg_rotate_o;
  output wire [PH_TIMING_W-1:0] cfg_dwell_o;
  output wire [PH_TIMING_W-1:0] cfg_rotate_time_o;
  output wire [PH_FILTER_W-1:0] cfg_ph_filter_o;
  output wire [EVR_SLEW_W-1:0] cfg_dvid_fast_o;
  output wire [EVR_PH_THRESH_WORDS*PH_THRESH_W-1:0] cfg_ph_add_o;
  output wire [EVR_PH_THRESH_WORDS*PH_THRESH_W-1:0] cfg_ph_drop_o;
  output wire [EVR_FAULT_W-1:0] cfg_fault_mode_o;
  output wire [EVR_HICCUP_WAIT_W-1:0] cfg_hiccup_wait_o;
  output wire [HICCUP_RETRIES_W-1:0] cfg_hiccup_retries_o;
  output wire [EVR_TLM_CTRL_WINDOW_W-1:0] cfg_tlm_window_o;
  output wire [TRE_LEVEL_W-1:0] cfg_tre_apply_level_o;
  output wire [TRE_LEVEL_W-1:0] cfg_tre_apply_slope_o;
  output wire [EVR_TRE_APPLY_LAG_W-1:0] cfg_tre_apply_lag_o;
  output wire [TRE_LEVEL_W-1:0] cfg_tre_release_level_o;
  output wire [TRE_LEVEL_W-1:0] cfg_tre_release_slope_o;
  output wire [TRE_LEVEL_W-1:0] cfg_tre_exit_apply_o;
  output wire [TRE_LEVEL_W-1:0] cfg_tre_exit_release_o;
  output wire [TRE_TIME_W-1:0] cfg_tre_time_apply_o;
  output wire [TRE_TIME_W-1:0] cfg_tre_time_release_o;
  output wire [TRE_BLANK_W-1:0] cfg_tre_blank_o;
  output wire cfg_tre_en_o;
  output wire [EVR_TRE_GAIN_W-1:0] cfg_tre_gain_o;
  output wire [RPR_GUARD_W-1:0] cfg_rpr_guard_o;
  output wire [RPR_GUARD_W-1:0] cfg_rpr_width_o;
  output wire [RPR_FINE_W-1:0] cfg_rpr_fine_o;
  output wire [RPR_REJECT_W-1:0] cfg_rpr_reject_o;
  output wire [RPR_RELOCK_W-1:0] cfg_rpr_relock_o;
  output wire cfg_rpr_en_o;

  // applied bank of the selected set
  output wire [EVR_COEF_W-1:0] cfg_kp_o;
  output wire [EVR_COEF_W-1:0] cfg_ki_o;
  output wire [EVR_COEF_W-1:0] cfg_kd_o;
  output wire [EVR_COEF_W-1:0] cfg_alpha_o;
  output wire [EVR_COEF_W-1:0] cfg_kaw_o;
  output wire [EVR_LIMIT_W-1:0] cfg_imax_o;
  output wire [EVR_LIMIT_W-1:0] cfg_imin_o;
  output wire [EVR_CMD_W-1:0] cfg_umax_o;
  output wire [EVR_CMD_W-1:0] cfg_umin_o;
  output wire [EVR_SCOEF_W-1:0] cfg_skp_lo_o;
  output wire [EVR_SCOEF_W-1:0] cfg_skp_up_o;
  output wire [EVR_SCOEF_W-1:0] cfg_ski_lo_o;
  output wire [EVR_SCOEF_W-1:0] cfg_ski_up_o;
  output wire [EVR_SCOEF_W-1:0] cfg_skd_lo_o;
  output wire [EVR_SCOEF_W-1:0] cfg_skd_up_o;
  output wire [EVR_SCOEF_W-1:0] cfg_salpha_lo_o;
  output wire [EVR_SCOEF_W-1:0] cfg_salpha_up_o;
  output wire [EVR_SCOEF_W-1:0] cfg_skaw_lo_o;
  output wire [EVR_SCOEF_W-1:0] cfg_skaw_up_o;

  // values that the next edge 0 loads
  output wire regs_recompute_o;
  output wire regs_bank_hold_o;
  output wire [EVR_COEF_W-1:0] cfg_next_kp_o;
  output wire [EVR_LIMIT_W-1:0] cfg_next_imax_o;
  output wire [EVR_LIMIT_W-1:0] cfg_next_imin_o;
  output wire [EVR_SCOEF_W-1:0] cfg_next_skp_lo_o;
  output wire [EVR_SCOEF_W-1:0] cfg_next_skp_up_o;

  function integer byte_offset;
    input [EVR_ADDR_W-1:0] base;
    input [EVR_ADDR_W-1:0] addr;
    reg [EVR_ADDR_W-1:0] distance;
    begin
      distance = addr - base;
      byte_offset = 0;
      byte_offset[EVR_ADDR_W-1:0] = distance;
    end
  endfunction

  // bit position of a global word in the flat set
  function integer global_bit;
    input [EVR_ADDR_W-1:0] addr;
    begin
      global_bit = byte_offset(EVR_CFG_BASE_ADDR, addr) * 8;
    end
  endfunction

  // address decode
  wire [INDEX_W-1:0] word_index = paddr[EVR_ADDR_W-1:WORD_SHIFT];
  wire [EVR_ADDR_W-1:0] word_addr = {word_index, {WORD_SHIFT{1'b0}}};
  wire [INDEX_W-1:0] global_offset = word_index - EVR_CFG_BASE_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [INDEX_W-1:0] bank_offset = word_index - EVR_BANK_BASE_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [INDEX_W-1:0] iph_offset = word_index - EVR_IPH_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [INDEX_W-1:0] tlm_offset = word_index - EVR_TLM_CTRL_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [INDEX_W-1:0] log_offset = word_index - EVR_LOG_BASE_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [INDEX_W-1:0] shadow_coef_offset =
      word_index - EVR_SHADOW_COEF_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [GLOBAL_INDEX_W-1:0] global_index = global_offset[GLOBAL_INDEX_W-1:0];
  wire [BANK_SET_W-1:0] bank_set = bank_offset[BANK_WORD_W+:BANK_SET_W];
  wire [BANK_WORD_W-1:0] bank_word = bank_offset[BANK_WORD_W-1:0];
  wire [IPH_INDEX_W-1:0] iph_index = iph_offset[IPH_INDEX_W-1:0];
  wire [BANK_SET_W-1:0] derived_set = shadow_coef_offset[SHADOW_COEF_WORD_W+:BANK_SET_W];
  wire [SHADOW_COEF_WORD_W-1:0] derived_word = shadow_coef_offset[SHADOW_COEF_WORD_W-1:0];

  wire misaligned = |paddr[WORD_SHIFT-1:0];
  wire global_hit = global_offset < GLOBAL_WORDS[INDEX_W-1:0];
  wire bank_hit = bank_offset < BANK_SPAN[INDEX_W-1:0] &&
      bank_word < EVR_BANK_WORDS[BANK_WORD_W-1:0];
  wire iph_hit = iph_offset < PHASES[INDEX_W-1:0];
  wire tlm_hit = tlm_offset < TLM_SPAN[INDEX_W-1:0];
  wire log_hit = log_offset < LOG_SPAN[INDEX_W-1:0];
  wire shadow_coef_hit = shadow_coef_offset < SHADOW_COEF_SPAN[INDEX_W-1:0] &&
      derived_word < SHADOW_COEF_WORDS[SHADOW_COEF_WORD_W-1:0];
  wire cfg_space = global_offset < CFG_SPAN[INDEX_W-1:0];
  reg live_hit;

  always @(*) begin
    case (word_addr)
      EVR_ID_ADDR, EVR_BUILD_ADDR, EVR_CTRL_ADDR, EVR_COMMIT_ADDR, EVR_STATUS_ADDR,
      EVR_FAULT_ADDR, EVR_WARN_ADDR, EVR_IRQ_FAULT_EN_ADDR, EVR_IRQ_WARN_EN_ADDR,
      EVR_PHASE_FAULT_ADDR, EVR_ADC_CAUSE_ADDR, EVR_ERR_ADDR, EVR_VOUT_ADDR, EVR_VIN_ADDR,
      EVR_IOUT_ADDR, EVR_TEMP_ADDR, EVR_DAC_ADDR, EVR_DUTY_ADDR, EVR_REF_ADDR,
      EVR_HICCUP_COUNT_ADDR:
      live_hit = 1'b1;
      default: live_hit = 1'b0;
    endcase
  end

  wire mapped = live_hit || iph_hit || tlm_hit || log_hit || shadow_coef_hit || global_hit ||
      bank_hit;

  // transfer checks
  wire pending;
  wire access = psel && penable && bus_rst_n;
  wire refused = misaligned || !mapped || (pwrite && cfg_space && pending);
  wire write_ok = access && pwrite && rst_n && !refused;
  wire read_ok = access && !pwrite && rst_n && !refused;

  assign pready  = 1'b1;
  assign pslverr = access && (!rst_n || refused);

  wire ctrl_write = write_ok && word_addr == EVR_CTRL_ADDR;
  wire commit_write = write_ok && word_addr == EVR_COMMIT_ADDR;
  wire fault_write = write_ok && word_addr == EVR_FAULT_ADDR;
  wire warn_write = write_ok && word_addr == EVR_WARN_ADDR;
  wire irq_fault_en_write = write_ok && word_addr == EVR_IRQ_FAULT_EN_ADDR;
  wire irq_warn_en_write = write_ok && word_addr == EVR_IRQ_WARN_EN_ADDR;
  wire phase_fault_write = write_ok && word_addr == EVR_PHASE_FAULT_ADDR;
  wire tlm_ctrl_write = write_ok && word_addr == EVR_TLM_CTRL_ADDR;

  // commit control
  wire dirty;
  wire parity_err;
  wire min_time_err;
  wire commit_set = commit_write && pwdata[EVR_COMMIT_GO_LSB] && !pending;
  wire commit_due = adc_upd_i && pending && !tre_active_i;
  wire commit_refuse = commit_due && (parity_err || min_time_err);
  wire commit_land = commit_due && !commit_refuse;
  wire refresh = !dirty && !pending;
  wire shadow_hit;
  wire shadow_write = write_ok && shadow_hit;
  wire pending_mismatch;
  wire applied_mismatch;
  wire dirty_mismatch;
  wire en_mismatch;

  evr_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(commit_set || commit_due),
      .d_i(commit_set),
      .q_o(pending),
      .mismatch_o(pending_mismatch)
  );

  evr_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_dirty (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(shadow_write || commit_due),
      .d_i(shadow_write),
      .q_o(dirty),
      .mismatch_o(dirty_mismatch)
  );

  evr_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(EVR_CTRL_RESET[EVR_CTRL_EN_LSB])
  ) u_en (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(ctrl_write),
      .d_i(pwdata[EVR_CTRL_EN_LSB]),
      .q_o(regs_en_o),
      .mismatch_o(en_mismatch)
  );

  reg refused_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_commit_o <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      regs_commit_o <= commit_land;
      refused_q <= commit_refuse;
    end
  end


  // copies, signatures and applied registers
  wire [EVR_DATA_W-1:0] shadow_rdata;
  wire [EVR_DATA_W-1:0] derived_rdata;
  wire [PASS_WORDS*EVR_DATA_W-1:0] copy_a;
  wire [PASS_WORDS*EVR_DATA_W-1:0] copy_b;
  wire [EVR_SIG_SETS*EVR_SIG_W-1:0] signatures;
  wire [EVR_SIG_SETS-1:0] repair_a;
  wire [EVR_SIG_SETS-1:0] repair_b;
  wire [EVR_SIG_SETS-1:0] repair_sig;
  wire [EVR_SIG_W-1:0] repair_sig_data;
  wire scrub_repair;
  wire scrub_fault;
  wire [GLOBAL_WORDS*EVR_DATA_W-1:0] applied_global;
  // undefined bits of the bank words, and next words that no compensator recomputes from
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SET_BITS-1:0] applied_bank;
  wire [SET_BITS-1:0] next_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  evr_regs_cfg #(
      .HAS_RPR(HAS_RPR),
      .HAS_TRE(HAS_TRE)
  ) u_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .adc_upd_i(adc_upd_i),
      .rpr_lock_i(rpr_lock_i),
      .bank_count_i(bank_count_i),
      .write_i(write_ok),
      .wdata_i(pwdata),
      .global_hit_i(global_hit),
      .global_index_i(global_index),
      .bank_hit_i(bank_hit),
      .bank_set_i(bank_set),
      .bank_word_i(bank_word),
      .derived_set_i(derived_set),
      .derived_word_i(derived_word),
      .refresh_i(refresh),
      .land_i(commit_land),
      .repair_a_i(repair_a),
      .repair_b_i(repair_b),
      .repair_sig_i(repair_sig),
      .repair_sig_data_i(repair_sig_data),
      .shadow_hit_o(shadow_hit),
      .shadow_rdata_o(shadow_rdata),
      .derived_rdata_o(derived_rdata),
      .copy_a_o(copy_a),
      .copy_b_o(copy_b),
      .sig_o(signatures),
      .applied_global_o(applied_global),
      .applied_bank_o(applied_bank),
      .next_bank_o(next_bank),
      .recompute_o(regs_recompute_o),
      .bank_hold_o(regs_bank_hold_o),
      .parity_err_o(parity_err),
      .min_time_err_o(min_time_err),
      .applied_mismatch_o(applied_mismatch)
  );

  evr_regs_scrub #(
      .SET_WORDS(SET_WORDS)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .restart_i(commit_land),
      .copy_a_i(copy_a),
      .copy_b_i(copy_b),
      .sig_i(signatures),
      .repair_a_o(repair_a),
      .repair_b_o(repair_b),
      .repair_sig_o(repair_sig),
      .repair_sig_data_o(repair_sig_data),
      .repair_o(scrub_repair),
      .fault_o(scrub_fault)
  );

  // a landing at the edge of a rewrite drops it
  assign regs_scrub_repair_o = scrub_repair && !commit_land;
  assign regs_cfg_fault_o = scrub_fault && !commit_land;

  // live control registers
  reg [EVR_FAULT_W-1:0] irq_fault_en_q;
  reg [EVR_WARN_W-1:0] irq_warn_en_q;
  reg [EVR_WARN_W-1:0] warn_q;
  reg [EVR_ADC_CAUSE_W-1:0] adc_cause_q;
  reg adc_fault_q;
  reg [EVR_DUTY_W-1:0] duty_q;
  reg [EVR_TLM_CTRL_WINDOW_W-1:0] tlm_window_q;
  reg [EVR_WARN_W-1:0] warn_event;

  always @(*) begin
    warn_event = 0;
    warn_event[EVR_WARN_ERR_REPEAT_LSB+:8] = adc_warn_i;
    warn_event[EVR_WARN_OT_LSB] = prot_warn_i[0];
    warn_event[EVR_WARN_UVLO_LSB] = prot_warn_i[1];
    warn_event[EVR_WARN_HICCUP_LSB] = prot_warn_i[2];
    warn_event[EVR_WARN_SCRUB_LSB] = regs_scrub_repair_o;
    warn_event[EVR_WARN_VIOLATION_LSB] = rpr_violation_i;
    warn_event[EVR_WARN_REJECT_LSB] = rpr_reject_i;
    warn_event[EVR_WARN_ROLLBACK_LSB] = rpr_rollback_evt_i;
    warn_event[EVR_WARN_TRANSIENT_LSB] = tre_warn_i;
    warn_event[EVR_WARN_STATE_LSB] = pid_state_err_i;
    warn_event[EVR_WARN_CFG_ERR_LSB] = refused_q;
    warn_event[EVR_WARN_TMR_LSB] = prot_tmr_err_i || phmgr_tmr_err_i || ref_tmr_err_i ||
        rpr_tmr_err_i || pending_mismatch || dirty_mismatch || en_mismatch || applied_mismatch;
  end

  wire adc_fault_end = adc_fault_q && !prot_fault_i[EVR_FAULT_ADC_LSB];
  wire [EVR_WARN_W-1:0] warn_clear = warn_write ? pwdata[EVR_WARN_W-1:0] : {EVR_WARN_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_fault_en_q <= 0;
      irq_warn_en_q <= 0;
      warn_q <= 0;
      adc_cause_q <= 0;
      adc_fault_q <= 1'b0;
      duty_q <= 0;
      tlm_window_q <= EVR_TLM_CTRL_RESET[EVR_TLM_CTRL_WINDOW_LSB+:EVR_TLM_CTRL_WINDOW_W];
      regs_fault_clr_o <= 0;
      regs_phase_fault_clr_o <= 0;
      regs_tlm_clear_o <= 1'b0;
      irq_o <= 1'b0;
    end else begin
      if (irq_fault_en_write) begin
        irq_fault_en_q <= pwdata[EVR_FAULT_W-1:0];
      end
      if (irq_warn_en_write) begin
        irq_warn_en_q <= pwdata[EVR_WARN_W-1:0];
      end
      warn_q <= (warn_q & ~warn_clear) | warn_event;
      adc_cause_q <= (adc_fault_end ? {EVR_ADC_CAUSE_W{1'b0}} : adc_cause_q) | adc_cause_i;
      adc_fault_q <= prot_fault_i[EVR_FAULT_ADC_LSB];
      if (pid_vld_i) begin
        duty_q <= pid_duty_i;
      end
      if (tlm_ctrl_write) begin
        tlm_window_q <= pwdata[EVR_TLM_CTRL_WINDOW_LSB+:EVR_TLM_CTRL_WINDOW_W];
      end
      regs_fault_clr_o <= fault_write ? pwdata[EVR_FAULT_W-1:0] : {EVR_FAULT_W{1'b0}};
      regs_phase_fault_clr_o <= phase_fault_write ? pwdata[PHASES-1:0] : {PHASES{1'b0}};
      regs_tlm_clear_o <= tlm_ctrl_write && pwdata[EVR_TLM_CTRL_CLEAR_LSB];
      irq_o <= |(prot_fault_i & irq_fault_en_q) || |(warn_q & irq_warn_en_q);
    end
  end

  // read data
  wire tlm_data_hit = (tlm_hit && word_addr != EVR_TLM_CTRL_ADDR) || log_hit;

  assign regs_tlm_rd_o = read_ok && tlm_data_hit;

  reg [EVR_DATA_W-1:0] live_value;

  always @(*) begin
    live_value = 0;
    case (word_addr)
      EVR_ID_ADDR: live_value = EVR_ID_VALUE;
      EVR_BUILD_ADDR: begin
        live_value[EVR_BUILD_PHASES_LSB+:EVR_BUILD_PHASES_W] = PHASES[EVR_BUILD_PHASES_W-1:0];
        live_value[EVR_BUILD_HAS_RPR_LSB] = HAS_RPR != 0;
        live_value[EVR_BUILD_HAS_TRE_LSB] = HAS_TRE != 0;
      end
      EVR_CTRL_ADDR: live_value[EVR_CTRL_EN_LSB] = regs_en_o;
      EVR_COMMIT_ADDR: live_value[EVR_COMMIT_PENDING_LSB] = pending;
      EVR_STATUS_ADDR: begin
        live_value[EVR_STATUS_RUN_LSB+:EVR_STATUS_RUN_W] = prot_run_i;
        live_value[EVR_STATUS_PGOOD_LSB] = prot_pgood_i;
        live_value[EVR_STATUS_ENABLE_LSB] = prot_enable_i;
        live_value[EVR_STATUS_UVLO_LSB] = prot_uvlo_i;
        live_value[EVR_STATUS_PENDING_LSB] = pending;
        live_value[EVR_STATUS_LOCK_LSB] = rpr_lock_i;
        live_value[EVR_STATUS_OVERRIDE_LSB] = tre_active_i;
        live_value[EVR_STATUS_DISCHARGE_LSB] = prot_discharge_i;
        live_value[EVR_STATUS_COUNT_LSB+:EVR_STATUS_COUNT_W] = phmgr_count_i;
        live_value[EVR_STATUS_MASK_LSB+:PHASES] = phmgr_mask_i;
      end
      EVR_FAULT_ADDR: live_value[EVR_FAULT_W-1:0] = prot_fault_i;
      EVR_WARN_ADDR: live_value[EVR_WARN_W-1:0] = warn_q;
      EVR_IRQ_FAULT_EN_ADDR: live_value[EVR_FAULT_W-1:0] = irq_fault_en_q;
      EVR_IRQ_WARN_EN_ADDR: live_value[EVR_WARN_W-1:0] = irq_warn_en_q;
      EVR_PHASE_FAULT_ADDR: live_value[PHASES-1:0] = prot_phase_fault_i;
      EVR_ADC_CAUSE_ADDR: live_value[EVR_ADC_CAUSE_W-1:0] = adc_cause_q;
      EVR_ERR_ADDR: live_value = {{(EVR_DATA_W - EVR_ERR_W) {adc_err_i[EVR_ERR_W-1]}}, adc_err_i};
      EVR_VOUT_ADDR: live_value[EVR_VOUT_W-1:0] = adc_vout_i;
      EVR_VIN_ADDR: live_value[EVR_VIN_W-1:0] = adc_vin_i;
      EVR_IOUT_ADDR:
      live_value = {{(EVR_DATA_W - EVR_ITOT_W) {adc_itot_i[EVR_ITOT_W-1]}}, adc_itot_i};
      EVR_TEMP_ADDR: live_value[EVR_TEMP_W-1:0] = adc_temp_i;
      EVR_DAC_ADDR: live_value[EVR_DAC_W-1:0] = ref_dac_i;
      EVR_DUTY_ADDR: live_value[EVR_DUTY_W-1:0] = duty_q;
      EVR_REF_ADDR: live_value[EVR_REF_W-1:0] = ref_value_i;
      EVR_HICCUP_COUNT_ADDR: live_value[HICCUP_COUNT_W-1:0] = prot_hiccup_count_i;
      EVR_TLM_CTRL_ADDR: live_value[EVR_TLM_CTRL_WINDOW_LSB+:EVR_TLM_CTRL_WINDOW_W] = tlm_window_q;
      default: live_value = 0;
    endcase
  end

  reg [EVR_IPH_W-1:0] iph_value;
  integer index;

  always @(*) begin
    iph_value = 0;
    for (index = 0; index < PHASES; index = index + 1) begin
      if (iph_index == index[IPH_INDEX_W-1:0]) begin
        iph_value = adc_iph_i[index*EVR_IPH_W+:EVR_IPH_W];
      end
    end
  end

  // the derated set's shadow words share their addresses with the fault log, which keeps them
  always @(*) begin
    if (!read_ok) begin
      prdata = 0;
    end else if (global_hit || bank_hit) begin
      prdata = shadow_rdata;
    end else if (iph_hit) begin
      prdata = {{(EVR_DATA_W - EVR_IPH_W) {iph_value[EVR_IPH_W-1]}}, iph_value};
    end else if (shadow_coef_hit && !log_hit) begin
      prdata = derived_rdata;
    end else if (tlm_data_hit) begin
      prdata = tlm_rdata_i;
    end else begin
      prdata = live_value;
    end
  end

  // applied configuration outputs
  assign cfg_vid_o = applied_global[global_bit(EVR_VID_ADDR)+:EVR_DAC_W];
  assign cfg_dvid_slew_o = applied_global[global_bit(EVR_DVID_SLEW_ADDR)+:EVR_SLEW_W];
  assign cfg_ss_slew_o = applied_global[global_bit(EVR_SS_SLEW_ADDR)+:EVR_SLEW_W];
  assign cfg_sd_slew_o = applied_global[global_bit(EVR_SD_SLEW_ADDR)+:EVR_SLEW_W];
  assign cfg_loadline_o = applied_global[global_bit(EVR_LOADLINE_ADDR)+:EVR_LL_W];
  assign cfg_period_o = applied_global[global_bit(EVR_PWM_PERIOD_ADDR)+:EVR_COARSE_W];
  assign cfg_ind_o = applied_global[global_bit(
      EVR_PWM_PERIOD_ADDR
  )+EVR_PWM_PERIOD_IND_LSB+:EVR_PWM_PERIOD_IND_W];
  assign cfg_min_on_o = applied_global[global_bit(
      EVR_PWM_MIN_ADDR
  )+EVR_PWM_MIN_MIN_ON_LSB+:EVR_MINTIME_W];
  assign cfg_min_off_o = applied_global[global_bit(
      EVR_PWM_MIN_ADDR
  )+EVR_PWM_MIN_MIN_OFF_LSB+:EVR_MINTIME_W];
  assign cfg_dmin_o = applied_global[global_bit(
      EVR_DUTY_LIMIT_ADDR
  )+EVR_DUTY_LIMIT_DMIN_LSB+:EVR_DUTY_W];
  assign cfg_dmax_o = applied_global[global_bit(
      EVR_DUTY_LIMIT_ADDR
  )+EVR_DUTY_LIMIT_DMAX_LSB+:EVR_DUTY_W];
  assign cfg_vin_nom_o = applied_global[global_bit(EVR_FF_ADDR)+EVR_FF_VIN_NOM_LSB+:EVR_VIN_W];
  assign cfg_ff_en_o = applied_global[global_bit(EVR_FF_ADDR)+EVR_FF_EN_LSB];
  assign cfg_ov_limit_o = applied_global[global_bit(EVR_OV_ADDR)+EVR_OV_LIMIT_LSB+:EVR_VOUT_W];
  assign cfg_ov_count_o = applied_global[global_bit(EVR_OV_ADDR)+EVR_OV_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_ov_end_o = applied_global[global_bit(EVR_OV_END_ADDR)+:EVR_VOUT_W];
  assign cfg_uv_limit_o = applied_global[global_bit(EVR_UV_ADDR)+EVR_UV_LIMIT_LSB+:EVR_VOUT_W];
  assign cfg_uv_count_o = applied_global[global_bit(EVR_UV_ADDR)+EVR_UV_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_ocp_limit_o = applied_global[global_bit(EVR_OCP_ADDR)+EVR_OCP_LIMIT_LSB+:EVR_ITOT_W];
  assign cfg_ocp_count_o = applied_global[global_bit(EVR_OCP_ADDR)+EVR_OCP_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_ocp_phase_limit_o = applied_global[global_bit(
      EVR_OCP_PHASE_ADDR
  )+EVR_OCP_PHASE_LIMIT_LSB+:EVR_IPH_W];
  assign cfg_ocp_phase_count_o = applied_global[global_bit(
      EVR_OCP_PHASE_ADDR
  )+EVR_OCP_PHASE_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_ocp_phase_cbc_o = applied_global[global_bit(
      EVR_OCP_PHASE_ADDR
  )+EVR_OCP_PHASE_CBC_LSB+:EVR_IPH_W];
  assign cfg_ocp_neg_o = applied_global[global_bit(EVR_OCP_NEG_ADDR)+:EVR_IPH_W];
  assign cfg_ot_limit_o = applied_global[global_bit(EVR_OT_ADDR)+EVR_OT_LIMIT_LSB+:EVR_TEMP_W];
  assign cfg_ot_warn_o = applied_global[global_bit(EVR_OT_ADDR)+EVR_OT_WARN_LSB+:EVR_TEMP_W];
  assign cfg_ot_count_o = applied_global[global_bit(EVR_OT_ADDR)+EVR_OT_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_uvlo_off_o = applied_global[global_bit(EVR_UVLO_ADDR)+EVR_UVLO_OFF_LSB+:EVR_VIN_W];
  assign cfg_uvlo_on_o = applied_global[global_bit(EVR_UVLO_ADDR)+EVR_UVLO_ON_LSB+:EVR_VIN_W];
  assign cfg_uvlo_count_o = applied_global[global_bit(
      EVR_UVLO_ADDR
  )+EVR_UVLO_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_pg_window_o = applied_global[global_bit(
      EVR_PGOOD_ADDR
  )+EVR_PGOOD_WINDOW_LSB+:EVR_PGOOD_WINDOW_W];
  assign cfg_pg_delay_o = applied_global[global_bit(
      EVR_PGOOD_ADDR
  )+EVR_PGOOD_DELAY_LSB+:EVR_PGOOD_DELAY_W];
  assign cfg_adc_timeout_o = applied_global[global_bit(
      EVR_ADC_CFG_ADDR
  )+EVR_ADC_CFG_TIMEOUT_LSB+:EVR_TIMEOUT_W];
  assign cfg_tag_limit_o = applied_global[global_bit(
      EVR_ADC_CFG_ADDR
  )+EVR_ADC_CFG_TAG_LIMIT_LSB+:EVR_COUNT_W];
  assign cfg_xchk_tol_o = applied_global[global_bit(
      EVR_ADC_CFG_ADDR
  )+EVR_ADC_CFG_XCHK_TOL_LSB+:EVR_ADC_CFG_XCHK_TOL_W];
  assign cfg_xchk_count_o = applied_global[global_bit(
      EVR_ADC_CFG_ADDR
  )+EVR_ADC_CFG_XCHK_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_adc_repeat_o = applied_global[global_bit(EVR_ADC_REPEAT_ADDR)+:EVR_ADC_REPEAT_W];
  assign cfg_integ_start_o = applied_global[global_bit(EVR_INTEG_START_ADDR)+:EVR_LIMIT_W];
  assign cfg_installed_o = applied_global[global_bit(
      EVR_PHASE_CFG_ADDR
  )+EVR_PHASE_CFG_INSTALLED_LSB+:PHASES];
  assign cfg_balance_o = applied_global[global_bit(EVR_PHASE_CFG_ADDR)+EVR_PHASE_CFG_BALANCE_LSB];
  assign cfg_diode_o = applied_global[global_bit(EVR_PHASE_CFG_ADDR)+EVR_PHASE_CFG_DIODE_LSB];
  assign cfg_bal_limit_o = applied_global[global_bit(
      EVR_BAL_ADDR
  )+EVR_BAL_LIMIT_LSB+:EVR_BAL_LIMIT_W];
  assign cfg_bal_gain_o = applied_global[global_bit(EVR_BAL_ADDR)+EVR_BAL_GAIN_LSB+:EVR_COUNT_W];
  assign cfg_bal_igain_o = applied_global[global_bit(EVR_BAL_ADDR)+EVR_BAL_IGAIN_LSB+:EVR_COUNT_W];
  assign cfg_de_o = applied_global[global_bit(EVR_DE_ADDR)+:EVR_IPH_W];

  assign cfg_kp_o = applied_bank[EVR_BANK_KP_OFS*8+:EVR_COEF_W];
  assign cfg_ki_o = applied_bank[EVR_BANK_KI_OFS*8+:EVR_COEF_W];
  assign cfg_kd_o = applied_bank[EVR_BANK_KD_OFS*8+:EVR_COEF_W];
  assign cfg_alpha_o = applied_bank[EVR_BANK_ALPHA_OFS*8+:EVR_COEF_W];
  assign cfg_kaw_o = applied_bank[EVR_BANK_KAW_OFS*8+:EVR_COEF_W];
  assign cfg_imax_o = applied_bank[EVR_BANK_IMAX_OFS*8+:EVR_LIMIT_W];
  assign cfg_imin_o = applied_bank[EVR_BANK_IMIN_OFS*8+:EVR_LIMIT_W];
  assign cfg_umax_o = applied_bank[EVR_BANK_UMAX_OFS*8+:EVR_CMD_W];
  assign cfg_umin_o = applied_bank[EVR_BANK_UMIN_OFS*8+:EVR_CMD_W];

  assign cfg_manage_o = applied_global[global_bit(EVR_PHASE_CFG_ADDR)+EVR_PHASE_CFG_MANAGE_LSB];
  assign cfg_rotate_o = applied_global[global_bit(EVR_PHASE_CFG_ADDR)+EVR_PHASE_CFG_ROTATE_LSB];
  assign cfg_dwell_o = applied_global[global_bit(
      EVR_PH_TIMING_ADDR
  )+EVR_PH_TIMING_DWELL_LSB+:PH_TIMING_W];
  assign cfg_rotate_time_o = applied_global[global_bit(
      EVR_PH_TIMING_ADDR
  )+EVR_PH_TIMING_ROTATE_LSB+:PH_TIMING_W];
  assign cfg_ph_filter_o = applied_global[global_bit(EVR_PH_FILTER_ADDR)+:PH_FILTER_W];
  assign cfg_dvid_fast_o = applied_global[global_bit(EVR_DVID_FAST_ADDR)+:EVR_SLEW_W];
  assign cfg_fault_mode_o = applied_global[global_bit(EVR_FAULT_MODE_ADDR)+:EVR_FAULT_W];
  assign cfg_hiccup_wait_o = applied_global[global_bit(
      EVR_HICCUP_ADDR
  )+EVR_HICCUP_WAIT_LSB+:EVR_HICCUP_WAIT_W];
  assign cfg_hiccup_retries_o = applied_global[global_bit(
      EVR_HICCUP_ADDR
  )+EVR_HICCUP_RETRIES_LSB+:HICCUP_RETRIES_W];
  assign cfg_tlm_window_o = tlm_window_q;

  genvar n;
  generate
    for (n = 0; n < EVR_PH_THRESH_WORDS; n = n + 1) begin : g_thresh
      localparam integer BIT = global_bit(EVR_PH_THRESH_ADDR) + n * EVR_DATA_W;

      assign cfg_ph_add_o[n*PH_THRESH_W+:PH_THRESH_W] =
          applied_global[BIT+EVR_PH_THRESH_ADD_LSB+:PH_THRESH_W];
      assign cfg_ph_drop_o[n*PH_THRESH_W+:PH_THRESH_W] =
          applied_global[BIT+EVR_PH_THRESH_DROP_LSB+:PH_THRESH_W];
    end
  endgenerate

  assign cfg_tre_apply_level_o = applied_global[global_bit(
      EVR_TRE_APPLY_ADDR
  )+EVR_TRE_APPLY_LEVEL_LSB+:TRE_LEVEL_W];
  assign cfg_tre_apply_slope_o = applied_global[global_bit(
      EVR_TRE_APPLY_ADDR
  )+EVR_TRE_APPLY_SLOPE_LSB+:TRE_LEVEL_W];
  assign cfg_tre_apply_lag_o = applied_global[global_bit(
      EVR_TRE_APPLY_ADDR
  )+EVR_TRE_APPLY_LAG_LSB+:EVR_TRE_APPLY_LAG_W];
  assign cfg_tre_release_level_o = applied_global[global_bit(
      EVR_TRE_RELEASE_ADDR
  )+EVR_TRE_RELEASE_LEVEL_LSB+:TRE_LEVEL_W];
  assign cfg_tre_release_slope_o = applied_global[global_bit(
      EVR_TRE_RELEASE_ADDR
  )+EVR_TRE_RELEASE_SLOPE_LSB+:TRE_LEVEL_W];
  assign cfg_tre_exit_apply_o = applied_global[global_bit(
      EVR_TRE_EXIT_ADDR
  )+EVR_TRE_EXIT_APPLY_LSB+:TRE_LEVEL_W];
  assign cfg_tre_exit_release_o = applied_global[global_bit(
      EVR_TRE_EXIT_ADDR
  )+EVR_TRE_EXIT_RELEASE_LSB+:TRE_LEVEL_W];
  assign cfg_tre_time_apply_o = applied_global[global_bit(
      EVR_TRE_TIME_ADDR
  )+EVR_TRE_TIME_APPLY_LSB+:TRE_TIME_W];
  assign cfg_tre_time_release_o = applied_global[global_bit(
      EVR_TRE_TIME_ADDR
  )+EVR_TRE_TIME_RELEASE_LSB+:TRE_TIME_W];
  assign cfg_tre_blank_o = applied_global[global_bit(
      EVR_TRE_CFG_ADDR
  )+EVR_TRE_CFG_BLANK_LSB+:TRE_BLANK_W];
  assign cfg_tre_en_o = applied_global[global_bit(EVR_TRE_CFG_ADDR)+EVR_TRE_CFG_EN_LSB];
  assign cfg_tre_gain_o = applied_global[global_bit(
      EVR_TRE_CFG_ADDR
  )+EVR_TRE_CFG_GAIN_LSB+:EVR_TRE_GAIN_W];
  assign cfg_rpr_guard_o = applied_global[global_bit(
      EVR_RPR_GUARD_ADDR
  )+EVR_RPR_GUARD_GUARD_LSB+:RPR_GUARD_W];
  assign cfg_rpr_width_o = applied_global[global_bit(
      EVR_RPR_GUARD_ADDR
  )+EVR_RPR_GUARD_WIDTH_LSB+:RPR_GUARD_W];
  assign cfg_rpr_fine_o = applied_global[global_bit(
      EVR_RPR_CFG_ADDR
  )+EVR_RPR_CFG_FINE_LSB+:RPR_FINE_W];
  assign cfg_rpr_reject_o = applied_global[global_bit(
      EVR_RPR_CFG_ADDR
  )+EVR_RPR_CFG_REJECT_LSB+:RPR_REJECT_W];
  assign cfg_rpr_relock_o = applied_global[global_bit(
      EVR_RPR_CFG_ADDR
  )+EVR_RPR_CFG_RELOCK_LSB+:RPR_RELOCK_W];
  assign cfg_rpr_en_o = applied_global[global_bit(EVR_RPR_CFG_ADDR)+EVR_RPR_CFG_EN_LSB];

  // shadow-channel pairs of the applied and the next bank
  generate
    if (DERIVED != 0) begin : g_pairs
      localparam integer PAIRS = EVR_BANK_WORDS * EVR_DATA_W;
      localparam integer LOWER = SHADOW_COEF_LOWER_LSB;
      localparam integer UPPER = SHADOW_COEF_UPPER_LSB;

      assign cfg_skp_lo_o = applied_bank[PAIRS+0*EVR_DATA_W+LOWER+:EVR_SCOEF_W];
      assign cfg_skp_up_o = applied_bank[PAIRS+0*EVR_DATA_W+UPPER+:EVR_SCOEF_W];
      assign cfg_ski_lo_o = applied_bank[PAIRS+1*EVR_DATA_W+LOWER+:EVR_SCOEF_W];
      assign cfg_ski_up_o = applied_bank[PAIRS+1*EVR_DATA_W+UPPER+:EVR_SCOEF_W];
      assign cfg_skd_lo_o = applied_bank[PAIRS+2*EVR_DATA_W+LOWER+:EVR_SCOEF_W];
      assign cfg_skd_up_o = applied_bank[PAIRS+2*EVR_DATA_W+UPPER+:EVR_SCOEF_W];
      assign cfg_salpha_lo_o = applied_bank[PAIRS+3*EVR_DATA_W+LOWER+:EVR_SCOEF_W];
      assign cfg_salpha_up_o = applied_bank[PAIRS+3*EVR_DATA_W+UPPER+:EVR_SCOEF_W];
      assign cfg_skaw_lo_o = applied_bank[PAIRS+4*EVR_DATA_W+LOWER+:EVR_SCOEF_W];
      assign cfg_skaw_up_o = applied_bank[PAIRS+4*EVR_DATA_W+UPPER+:EVR_SCOEF_W];
      assign cfg_next_skp_lo_o = next_bank[PAIRS+LOWER+:EVR_SCOEF_W];
      assign cfg_next_skp_up_o = next_bank[PAIRS+UPPER+:EVR_SCOEF_W];
    end else begin : g_no_pairs
      assign cfg_skp_lo_o = 0;
      assign cfg_skp_up_o = 0;
      assign cfg_ski_lo_o = 0;
      assign cfg_ski_up_o = 0;
      assign cfg_skd_lo_o = 0;
      assign cfg_skd_up_o = 0;
      assign cfg_salpha_lo_o = 0;
      assign cfg_salpha_up_o = 0;
      assign cfg_skaw_lo_o = 0;
      assign cfg_skaw_up_o = 0;
      assign cfg_next_skp_lo_o = 0;
      assign cfg_next_skp_up_o = 0;
    end
  endgenerate

  assign cfg_next_kp_o   = next_bank[EVR_BANK_KP_OFS*8+:EVR_COEF_W];
  assign cfg_next_imax_o = next_bank[EVR_BANK_IMAX_OFS*8+:EVR_LIMIT_W];
  assign cfg_next_imin_o = next_bank[EVR_BANK_IMIN_OFS*8+:EVR_LIMIT_W];

endmodule
