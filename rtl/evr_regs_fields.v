module evr_regs_fields #(
    parameter integer PHASES  = 8,
    parameter integer HAS_RPR = 1
) (
    applied_global_i,
    applied_bank_i,
    next_bank_i,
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
    cfg_next_kp_o,
    cfg_next_imax_o,
    cfg_next_imin_o,
    cfg_next_skp_lo_o,
    cfg_next_skp_up_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"
  `include "evr_sig.vh"

  // field widths that the include does not name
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
  localparam integer SHADOW_COEF_LOWER_LSB = 0;
  localparam integer SHADOW_COEF_UPPER_LSB = 16;

  // configuration sets
  localparam integer GLOBAL_WORDS = EVR_GLOBAL_WORDS;
  localparam integer DERIVED = (HAS_RPR != 0) ? EVR_DERIVED_WORDS : 0;
  localparam integer SET_WORDS = EVR_BANK_WORDS + DERIVED;
  localparam integer SET_BITS = SET_WORDS * EVR_DATA_W;

  // undefined bits of the bank words, and next words that no compensator recomputes from
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GLOBAL_WORDS*EVR_DATA_W-1:0] applied_global_i;
  input wire [SET_BITS-1:0] applied_bank_i;
  input wire [SET_BITS-1:0] next_bank_i;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // applied configuration outputs
  assign cfg_vid_o = applied_global_i[global_bit(EVR_VID_ADDR)+:EVR_DAC_W];
  assign cfg_dvid_slew_o = applied_global_i[global_bit(EVR_DVID_SLEW_ADDR)+:EVR_SLEW_W];
  assign cfg_ss_slew_o = applied_global_i[global_bit(EVR_SS_SLEW_ADDR)+:EVR_SLEW_W];
  assign cfg_sd_slew_o = applied_global_i[global_bit(EVR_SD_SLEW_ADDR)+:EVR_SLEW_W];
  assign cfg_loadline_o = applied_global_i[global_bit(EVR_LOADLINE_ADDR)+:EVR_LL_W];
  assign cfg_period_o = applied_global_i[global_bit(EVR_PWM_PERIOD_ADDR)+:EVR_COARSE_W];
  assign cfg_ind_o = applied_global_i[global_bit(
      EVR_PWM_PERIOD_ADDR
  )+EVR_PWM_PERIOD_IND_LSB+:EVR_PWM_PERIOD_IND_W];
  assign cfg_min_on_o = applied_global_i[global_bit(
      EVR_PWM_MIN_ADDR
  )+EVR_PWM_MIN_MIN_ON_LSB+:EVR_MINTIME_W];
  assign cfg_min_off_o = applied_global_i[global_bit(
      EVR_PWM_MIN_ADDR
  )+EVR_PWM_MIN_MIN_OFF_LSB+:EVR_MINTIME_W];
  assign cfg_dmin_o = applied_global_i[global_bit(
      EVR_DUTY_LIMIT_ADDR
  )+EVR_DUTY_LIMIT_DMIN_LSB+:EVR_DUTY_W];
  assign cfg_dmax_o = applied_global_i[global_bit(
      EVR_DUTY_LIMIT_ADDR
  )+EVR_DUTY_LIMIT_DMAX_LSB+:EVR_DUTY_W];
  assign cfg_vin_nom_o = applied_global_i[global_bit(EVR_FF_ADDR)+EVR_FF_VIN_NOM_LSB+:EVR_VIN_W];
  assign cfg_ff_en_o = applied_global_i[global_bit(EVR_FF_ADDR)+EVR_FF_EN_LSB];
  assign cfg_ov_limit_o = applied_global_i[global_bit(EVR_OV_ADDR)+EVR_OV_LIMIT_LSB+:EVR_VOUT_W];
  assign cfg_ov_count_o = applied_global_i[global_bit(EVR_OV_ADDR)+EVR_OV_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_ov_end_o = applied_global_i[global_bit(EVR_OV_END_ADDR)+:EVR_VOUT_W];
  assign cfg_uv_limit_o = applied_global_i[global_bit(EVR_UV_ADDR)+EVR_UV_LIMIT_LSB+:EVR_VOUT_W];
  assign cfg_uv_count_o = applied_global_i[global_bit(EVR_UV_ADDR)+EVR_UV_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_ocp_limit_o = applied_global_i[global_bit(EVR_OCP_ADDR)+EVR_OCP_LIMIT_LSB+:EVR_ITOT_W];
  assign cfg_ocp_count_o = applied_global_i[global_bit(
      EVR_OCP_ADDR
  )+EVR_OCP_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_ocp_phase_limit_o = applied_global_i[global_bit(
      EVR_OCP_PHASE_ADDR
  )+EVR_OCP_PHASE_LIMIT_LSB+:EVR_IPH_W];
  assign cfg_ocp_phase_count_o = applied_global_i[global_bit(
      EVR_OCP_PHASE_ADDR
  )+EVR_OCP_PHASE_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_ocp_phase_cbc_o = applied_global_i[global_bit(
      EVR_OCP_PHASE_ADDR
  )+EVR_OCP_PHASE_CBC_LSB+:EVR_IPH_W];
  assign cfg_ocp_neg_o = applied_global_i[global_bit(EVR_OCP_NEG_ADDR)+:EVR_IPH_W];
  assign cfg_ot_limit_o = applied_global_i[global_bit(EVR_OT_ADDR)+EVR_OT_LIMIT_LSB+:EVR_TEMP_W];
  assign cfg_ot_warn_o = applied_global_i[global_bit(EVR_OT_ADDR)+EVR_OT_WARN_LSB+:EVR_TEMP_W];
  assign cfg_ot_count_o = applied_global_i[global_bit(EVR_OT_ADDR)+EVR_OT_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_uvlo_off_o = applied_global_i[global_bit(EVR_UVLO_ADDR)+EVR_UVLO_OFF_LSB+:EVR_VIN_W];
  assign cfg_uvlo_on_o = applied_global_i[global_bit(EVR_UVLO_ADDR)+EVR_UVLO_ON_LSB+:EVR_VIN_W];
  assign cfg_uvlo_count_o = applied_global_i[global_bit(
      EVR_UVLO_ADDR
  )+EVR_UVLO_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_pg_window_o = applied_global_i[global_bit(
      EVR_PGOOD_ADDR
  )+EVR_PGOOD_WINDOW_LSB+:EVR_PGOOD_WINDOW_W];
  assign cfg_pg_delay_o = applied_global_i[global_bit(
      EVR_PGOOD_ADDR
  )+EVR_PGOOD_DELAY_LSB+:EVR_PGOOD_DELAY_W];
  assign cfg_adc_timeout_o = applied_global_i[global_bit(
      EVR_ADC_CFG_ADDR
  )+EVR_ADC_CFG_TIMEOUT_LSB+:EVR_TIMEOUT_W];
  assign cfg_tag_limit_o = applied_global_i[global_bit(
      EVR_ADC_CFG_ADDR
  )+EVR_ADC_CFG_TAG_LIMIT_LSB+:EVR_COUNT_W];
  assign cfg_xchk_tol_o = applied_global_i[global_bit(
      EVR_ADC_CFG_ADDR
  )+EVR_ADC_CFG_XCHK_TOL_LSB+:EVR_ADC_CFG_XCHK_TOL_W];
  assign cfg_xchk_count_o = applied_global_i[global_bit(
      EVR_ADC_CFG_ADDR
  )+EVR_ADC_CFG_XCHK_COUNT_LSB+:EVR_COUNT_W];
  assign cfg_adc_repeat_o = applied_global_i[global_bit(EVR_ADC_REPEAT_ADDR)+:EVR_ADC_REPEAT_W];
  assign cfg_integ_start_o = applied_global_i[global_bit(EVR_INTEG_START_ADDR)+:EVR_LIMIT_W];
  assign cfg_installed_o = applied_global_i[global_bit(
      EVR_PHASE_CFG_ADDR
  )+EVR_PHASE_CFG_INSTALLED_LSB+:PHASES];
  assign cfg_balance_o = applied_global_i[global_bit(EVR_PHASE_CFG_ADDR)+EVR_PHASE_CFG_BALANCE_LSB];
  assign cfg_diode_o = applied_global_i[global_bit(EVR_PHASE_CFG_ADDR)+EVR_PHASE_CFG_DIODE_LSB];
  assign cfg_bal_limit_o = applied_global_i[global_bit(
      EVR_BAL_ADDR
  )+EVR_BAL_LIMIT_LSB+:EVR_BAL_LIMIT_W];
  assign cfg_bal_gain_o = applied_global_i[global_bit(EVR_BAL_ADDR)+EVR_BAL_GAIN_LSB+:EVR_COUNT_W];
  assign cfg_bal_igain_o = applied_global_i[global_bit(
      EVR_BAL_ADDR
  )+EVR_BAL_IGAIN_LSB+:EVR_COUNT_W];
  assign cfg_de_o = applied_global_i[global_bit(EVR_DE_ADDR)+:EVR_IPH_W];

  assign cfg_kp_o = applied_bank_i[EVR_BANK_KP_OFS*8+:EVR_COEF_W];
  assign cfg_ki_o = applied_bank_i[EVR_BANK_KI_OFS*8+:EVR_COEF_W];
  assign cfg_kd_o = applied_bank_i[EVR_BANK_KD_OFS*8+:EVR_COEF_W];
  assign cfg_alpha_o = applied_bank_i[EVR_BANK_ALPHA_OFS*8+:EVR_COEF_W];
  assign cfg_kaw_o = applied_bank_i[EVR_BANK_KAW_OFS*8+:EVR_COEF_W];
  assign cfg_imax_o = applied_bank_i[EVR_BANK_IMAX_OFS*8+:EVR_LIMIT_W];
  assign cfg_imin_o = applied_bank_i[EVR_BANK_IMIN_OFS*8+:EVR_LIMIT_W];
  assign cfg_umax_o = applied_bank_i[EVR_BANK_UMAX_OFS*8+:EVR_CMD_W];
  assign cfg_umin_o = applied_bank_i[EVR_BANK_UMIN_OFS*8+:EVR_CMD_W];

  assign cfg_manage_o = applied_global_i[global_bit(EVR_PHASE_CFG_ADDR)+EVR_PHASE_CFG_MANAGE_LSB];
  assign cfg_rotate_o = applied_global_i[global_bit(EVR_PHASE_CFG_ADDR)+EVR_PHASE_CFG_ROTATE_LSB];
  assign cfg_dwell_o = applied_global_i[global_bit(
      EVR_PH_TIMING_ADDR
  )+EVR_PH_TIMING_DWELL_LSB+:PH_TIMING_W];
  assign cfg_rotate_time_o = applied_global_i[global_bit(
      EVR_PH_TIMING_ADDR
  )+EVR_PH_TIMING_ROTATE_LSB+:PH_TIMING_W];
  assign cfg_ph_filter_o = applied_global_i[global_bit(EVR_PH_FILTER_ADDR)+:PH_FILTER_W];
  assign cfg_dvid_fast_o = applied_global_i[global_bit(EVR_DVID_FAST_ADDR)+:EVR_SLEW_W];
  assign cfg_fault_mode_o = applied_global_i[global_bit(EVR_FAULT_MODE_ADDR)+:EVR_FAULT_W];
  assign cfg_hiccup_wait_o = applied_global_i[global_bit(
      EVR_HICCUP_ADDR
  )+EVR_HICCUP_WAIT_LSB+:EVR_HICCUP_WAIT_W];
  assign cfg_hiccup_retries_o = applied_global_i[global_bit(
      EVR_HICCUP_ADDR
  )+EVR_HICCUP_RETRIES_LSB+:HICCUP_RETRIES_W];

  genvar n;
  generate
    for (n = 0; n < EVR_PH_THRESH_WORDS; n = n + 1) begin : g_thresh
      localparam integer BIT = global_bit(EVR_PH_THRESH_ADDR) + n * EVR_DATA_W;

      assign cfg_ph_add_o[n*PH_THRESH_W+:PH_THRESH_W] =
          applied_global_i[BIT+EVR_PH_THRESH_ADD_LSB+:PH_THRESH_W];
      assign cfg_ph_drop_o[n*PH_THRESH_W+:PH_THRESH_W] =
          applied_global_i[BIT+EVR_PH_THRESH_DROP_LSB+:PH_THRESH_W];
    end
  endgenerate

  assign cfg_tre_apply_level_o = applied_global_i[global_bit(
      EVR_TRE_APPLY_ADDR
  )+EVR_TRE_APPLY_LEVEL_LSB+:TRE_LEVEL_W];
  assign cfg_tre_apply_slope_o = applied_global_i[global_bit(
      EVR_TRE_APPLY_ADDR
  )+EVR_TRE_APPLY_SLOPE_LSB+:TRE_LEVEL_W];
  assign cfg_tre_apply_lag_o = applied_global_i[global_bit(
      EVR_TRE_APPLY_ADDR
  )+EVR_TRE_APPLY_LAG_LSB+:EVR_TRE_APPLY_LAG_W];
  assign cfg_tre_release_level_o = applied_global_i[global_bit(
      EVR_TRE_RELEASE_ADDR
  )+EVR_TRE_RELEASE_LEVEL_LSB+:TRE_LEVEL_W];
  assign cfg_tre_release_slope_o = applied_global_i[global_bit(
      EVR_TRE_RELEASE_ADDR
  )+EVR_TRE_RELEASE_SLOPE_LSB+:TRE_LEVEL_W];
  assign cfg_tre_exit_apply_o = applied_global_i[global_bit(
      EVR_TRE_EXIT_ADDR
  )+EVR_TRE_EXIT_APPLY_LSB+:TRE_LEVEL_W];
  assign cfg_tre_exit_release_o = applied_global_i[global_bit(
      EVR_TRE_EXIT_ADDR
  )+EVR_TRE_EXIT_RELEASE_LSB+:TRE_LEVEL_W];
  assign cfg_tre_time_apply_o = applied_global_i[global_bit(
      EVR_TRE_TIME_ADDR
  )+EVR_TRE_TIME_APPLY_LSB+:TRE_TIME_W];
  assign cfg_tre_time_release_o = applied_global_i[global_bit(
      EVR_TRE_TIME_ADDR
  )+EVR_TRE_TIME_RELEASE_LSB+:TRE_TIME_W];
  assign cfg_tre_blank_o = applied_global_i[global_bit(
      EVR_TRE_CFG_ADDR
  )+EVR_TRE_CFG_BLANK_LSB+:TRE_BLANK_W];
  assign cfg_tre_en_o = applied_global_i[global_bit(EVR_TRE_CFG_ADDR)+EVR_TRE_CFG_EN_LSB];
  assign cfg_tre_gain_o = applied_global_i[global_bit(
      EVR_TRE_CFG_ADDR
  )+EVR_TRE_CFG_GAIN_LSB+:EVR_TRE_GAIN_W];
  assign cfg_rpr_guard_o = applied_global_i[global_bit(
      EVR_RPR_GUARD_ADDR
  )+EVR_RPR_GUARD_GUARD_LSB+:RPR_GUARD_W];
  assign cfg_rpr_width_o = applied_global_i[global_bit(
      EVR_RPR_GUARD_ADDR
  )+EVR_RPR_GUARD_WIDTH_LSB+:RPR_GUARD_W];
  assign cfg_rpr_fine_o = applied_global_i[global_bit(
      EVR_RPR_CFG_ADDR
  )+EVR_RPR_CFG_FINE_LSB+:RPR_FINE_W];
  assign cfg_rpr_reject_o = applied_global_i[global_bit(
      EVR_RPR_CFG_ADDR
  )+EVR_RPR_CFG_REJECT_LSB+:RPR_REJECT_W];
  assign cfg_rpr_relock_o = applied_global_i[global_bit(
      EVR_RPR_CFG_ADDR
  )+EVR_RPR_CFG_RELOCK_LSB+:RPR_RELOCK_W];
  assign cfg_rpr_en_o = applied_global_i[global_bit(EVR_RPR_CFG_ADDR)+EVR_RPR_CFG_EN_LSB];

  // shadow-channel pairs of the applied and the next bank
  generate
    if (DERIVED != 0) begin : g_pairs
      localparam integer PAIRS = EVR_BANK_WORDS * EVR_DATA_W;
      localparam integer LOWER = SHADOW_COEF_LOWER_LSB;
      localparam integer UPPER = SHADOW_COEF_UPPER_LSB;

      assign cfg_skp_lo_o = applied_bank_i[PAIRS+0*EVR_DATA_W+LOWER+:EVR_SCOEF_W];
      assign cfg_skp_up_o = applied_bank_i[PAIRS+0*EVR_DATA_W+UPPER+:EVR_SCOEF_W];
      assign cfg_ski_lo_o = applied_bank_i[PAIRS+1*EVR_DATA_W+LOWER+:EVR_SCOEF_W];
      assign cfg_ski_up_o = applied_bank_i[PAIRS+1*EVR_DATA_W+UPPER+:EVR_SCOEF_W];
      assign cfg_skd_lo_o = applied_bank_i[PAIRS+2*EVR_DATA_W+LOWER+:EVR_SCOEF_W];
      assign cfg_skd_up_o = applied_bank_i[PAIRS+2*EVR_DATA_W+UPPER+:EVR_SCOEF_W];
      assign cfg_salpha_lo_o = applied_bank_i[PAIRS+3*EVR_DATA_W+LOWER+:EVR_SCOEF_W];
      assign cfg_salpha_up_o = applied_bank_i[PAIRS+3*EVR_DATA_W+UPPER+:EVR_SCOEF_W];
      assign cfg_skaw_lo_o = applied_bank_i[PAIRS+4*EVR_DATA_W+LOWER+:EVR_SCOEF_W];
      assign cfg_skaw_up_o = applied_bank_i[PAIRS+4*EVR_DATA_W+UPPER+:EVR_SCOEF_W];
      assign cfg_next_skp_lo_o = next_bank_i[PAIRS+LOWER+:EVR_SCOEF_W];
      assign cfg_next_skp_up_o = next_bank_i[PAIRS+UPPER+:EVR_SCOEF_W];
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

  assign cfg_next_kp_o   = next_bank_i[EVR_BANK_KP_OFS*8+:EVR_COEF_W];
  assign cfg_next_imax_o = next_bank_i[EVR_BANK_IMAX_OFS*8+:EVR_LIMIT_W];
  assign cfg_next_imin_o = next_bank_i[EVR_BANK_IMIN_OFS*8+:EVR_LIMIT_W];

endmodule
