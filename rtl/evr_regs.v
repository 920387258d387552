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
    regs_installed_next_o,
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
  localparam integer INSTALLED_W = EVR_PHASE_CFG_MANAGE_LSB - EVR_PHASE_CFG_INSTALLED_LSB;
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

  // address fields
  localparam integer WORD_BYTES = EVR_DATA_W / 8;
  localparam integer GLOBAL_WORDS = EVR_GLOBAL_WORDS;
  localparam integer GLOBAL_INDEX_W = $clog2(GLOBAL_WORDS);
  localparam integer BANK_SET_W = $clog2(EVR_BANK_SETS);
  localparam integer SET_INDEX_W = $clog2(EVR_SIG_SETS);
  localparam integer BANK_WORD_W = $clog2(EVR_BANK_STRIDE / WORD_BYTES);
  localparam integer SHADOW_COEF_WORD_W = $clog2(SHADOW_COEF_STRIDE / WORD_BYTES);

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
  output wire [EVR_DATA_W-1:0] prdata;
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
  output wire [EVR_FAULT_W-1:0] regs_fault_clr_o;
  output wire [PHASES-1:0] regs_phase_fault_clr_o;
  output wire [PHASES-1:0] regs_installed_next_o;
  output reg regs_commit_o;
  output wire regs_cfg_fault_o;
  output wire regs_scrub_repair_o;
  output wire regs_tlm_rd_o;
  output wire regs_tlm_clear_o;
  output wire irq_o;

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

  // bus decode and read data
  wire [EVR_ADDR_W-1:0] word_addr;
  wire write_ok;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire cfg_space;
  wire read_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  wire global_hit;
  wire [GLOBAL_INDEX_W-1:0] global_index;
  wire bank_hit;
  wire [BANK_SET_W-1:0] bank_set;
  wire [BANK_WORD_W-1:0] bank_word;
  wire [BANK_SET_W-1:0] derived_set;
  wire [SHADOW_COEF_WORD_W-1:0] derived_word;
  wire pending;
  wire [EVR_DATA_W-1:0] shadow_rdata;
  wire [EVR_DATA_W-1:0] derived_rdata;
  wire [EVR_DATA_W-1:0] live_rdata;

  evr_regs_decode #(
      .PHASES(PHASES)
  ) u_decode (
      .rst_n(rst_n),
      .bus_rst_n(bus_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .pending_i(pending),
      .shadow_rdata_i(shadow_rdata),
      .derived_rdata_i(derived_rdata),
      .live_rdata_i(live_rdata),
      .adc_iph_i(adc_iph_i),
      .tlm_rdata_i(tlm_rdata_i),
      .write_ok_o(write_ok),
      .read_ok_o(read_ok),
      .word_addr_o(word_addr),
      .cfg_space_o(cfg_space),
      .tlm_rd_o(regs_tlm_rd_o),
      .global_hit_o(global_hit),
      .global_index_o(global_index),
      .bank_hit_o(bank_hit),
      .bank_set_o(bank_set),
      .bank_word_o(bank_word),
      .derived_set_o(derived_set),
      .derived_word_o(derived_word)
  );

  wire ctrl_write = write_ok && word_addr == EVR_CTRL_ADDR;
  wire commit_write = write_ok && word_addr == EVR_COMMIT_ADDR;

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
  wire [PASS_WORDS*EVR_DATA_W-1:0] copy_a;
  wire [PASS_WORDS*EVR_DATA_W-1:0] copy_b;
  wire [EVR_SIG_SETS*EVR_SIG_W-1:0] signatures;
  wire [EVR_SIG_SETS-1:0] repair_a;
  wire [EVR_SIG_SETS-1:0] repair_b;
  wire [EVR_SIG_SETS-1:0] repair_sig;
  wire [EVR_SIG_W-1:0] repair_sig_data;
  wire scrub_repair;
  wire scrub_fault;
  wire scrub_jump;
  wire [SET_INDEX_W-1:0] scrub_jump_set;
  wire [GLOBAL_WORDS*EVR_DATA_W-1:0] applied_global;
  wire [INSTALLED_W-1:0] installed_next;
  wire [SET_BITS-1:0] applied_bank;
  wire [SET_BITS-1:0] next_bank;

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
      .installed_next_o(installed_next),
      .applied_bank_o(applied_bank),
      .next_bank_o(next_bank),
      .recompute_o(regs_recompute_o),
      .bank_hold_o(regs_bank_hold_o),
      .scrub_jump_o(scrub_jump),
      .scrub_jump_set_o(scrub_jump_set),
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
      .jump_i(scrub_jump),
      .jump_set_i(scrub_jump_set),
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
  assign regs_installed_next_o = installed_next[PHASES-1:0];

  // status, warnings and interrupt
  evr_regs_status #(
      .PHASES (PHASES),
      .HAS_RPR(HAS_RPR),
      .HAS_TRE(HAS_TRE)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .write_ok_i(write_ok),
      .word_addr_i(word_addr),
      .wdata_i(pwdata),
      .regs_en_i(regs_en_o),
      .pending_i(pending),
      .refused_i(refused_q),
      .scrub_repair_i(regs_scrub_repair_o),
      .regs_tmr_err_i(pending_mismatch || dirty_mismatch || en_mismatch || applied_mismatch),
      .rpr_lock_i(rpr_lock_i),
      .tre_active_i(tre_active_i),
      .prot_run_i(prot_run_i),
      .prot_pgood_i(prot_pgood_i),
      .prot_enable_i(prot_enable_i),
      .prot_uvlo_i(prot_uvlo_i),
      .prot_discharge_i(prot_discharge_i),
      .prot_fault_i(prot_fault_i),
      .prot_phase_fault_i(prot_phase_fault_i),
      .prot_warn_i(prot_warn_i),
      .prot_hiccup_count_i(prot_hiccup_count_i),
      .prot_tmr_err_i(prot_tmr_err_i),
      .phmgr_tmr_err_i(phmgr_tmr_err_i),
      .ref_tmr_err_i(ref_tmr_err_i),
      .rpr_tmr_err_i(rpr_tmr_err_i),
      .rpr_violation_i(rpr_violation_i),
      .rpr_reject_i(rpr_reject_i),
      .rpr_rollback_evt_i(rpr_rollback_evt_i),
      .tre_warn_i(tre_warn_i),
      .pid_state_err_i(pid_state_err_i),
      .phmgr_count_i(phmgr_count_i),
      .phmgr_mask_i(phmgr_mask_i),
      .adc_cause_i(adc_cause_i),
      .adc_warn_i(adc_warn_i),
      .adc_err_i(adc_err_i),
      .adc_vout_i(adc_vout_i),
      .adc_vin_i(adc_vin_i),
      .adc_itot_i(adc_itot_i),
      .adc_temp_i(adc_temp_i),
      .ref_dac_i(ref_dac_i),
      .ref_value_i(ref_value_i),
      .pid_duty_i(pid_duty_i),
      .pid_vld_i(pid_vld_i),
      .fault_clr_o(regs_fault_clr_o),
      .phase_fault_clr_o(regs_phase_fault_clr_o),
      .tlm_clear_o(regs_tlm_clear_o),
      .tlm_window_o(cfg_tlm_window_o),
      .irq_o(irq_o),
      .live_rdata_o(live_rdata)
  );

  // fields of the applied and next words
  evr_regs_fields #(
      .PHASES (PHASES),
      .HAS_RPR(HAS_RPR)
  ) u_fields (
      .applied_global_i(applied_global),
      .applied_bank_i(applied_bank),
      .next_bank_i(next_bank),
      .cfg_vid_o(cfg_vid_o),
      .cfg_dvid_slew_o(cfg_dvid_slew_o),
      .cfg_ss_slew_o(cfg_ss_slew_o),
      .cfg_sd_slew_o(cfg_sd_slew_o),
      .cfg_loadline_o(cfg_loadline_o),
      .cfg_period_o(cfg_period_o),
      .cfg_ind_o(cfg_ind_o),
      .cfg_min_on_o(cfg_min_on_o),
      .cfg_min_off_o(cfg_min_off_o),
      .cfg_dmin_o(cfg_dmin_o),
      .cfg_dmax_o(cfg_dmax_o),
      .cfg_vin_nom_o(cfg_vin_nom_o),
      .cfg_ff_en_o(cfg_ff_en_o),
      .cfg_ov_limit_o(cfg_ov_limit_o),
      .cfg_ov_count_o(cfg_ov_count_o),
      .cfg_ov_end_o(cfg_ov_end_o),
      .cfg_uv_limit_o(cfg_uv_limit_o),
      .cfg_uv_count_o(cfg_uv_count_o),
      .cfg_ocp_limit_o(cfg_ocp_limit_o),
      .cfg_ocp_count_o(cfg_ocp_count_o),
      .cfg_ocp_phase_limit_o(cfg_ocp_phase_limit_o),
      .cfg_ocp_phase_count_o(cfg_ocp_phase_count_o),
      .cfg_ocp_phase_cbc_o(cfg_ocp_phase_cbc_o),
      .cfg_ocp_neg_o(cfg_ocp_neg_o),
      .cfg_ot_limit_o(cfg_ot_limit_o),
      .cfg_ot_warn_o(cfg_ot_warn_o),
      .cfg_ot_count_o(cfg_ot_count_o),
      .cfg_uvlo_off_o(cfg_uvlo_off_o),
      .cfg_uvlo_on_o(cfg_uvlo_on_o),
      .cfg_uvlo_count_o(cfg_uvlo_count_o),
      .cfg_pg_window_o(cfg_pg_window_o),
      .cfg_pg_delay_o(cfg_pg_delay_o),
      .cfg_adc_timeout_o(cfg_adc_timeout_o),
      .cfg_tag_limit_o(cfg_tag_limit_o),
      .cfg_xchk_tol_o(cfg_xchk_tol_o),
      .cfg_xchk_count_o(cfg_xchk_count_o),
      .cfg_adc_repeat_o(cfg_adc_repeat_o),
      .cfg_integ_start_o(cfg_integ_start_o),
      .cfg_installed_o(cfg_installed_o),
      .cfg_balance_o(cfg_balance_o),
      .cfg_diode_o(cfg_diode_o),
      .cfg_bal_limit_o(cfg_bal_limit_o),
      .cfg_bal_gain_o(cfg_bal_gain_o),
      .cfg_bal_igain_o(cfg_bal_igain_o),
      .cfg_de_o(cfg_de_o),
      .cfg_manage_o(cfg_manage_o),
      .cfg_rotate_o(cfg_rotate_o),
      .cfg_dwell_o(cfg_dwell_o),
      .cfg_rotate_time_o(cfg_rotate_time_o),
      .cfg_ph_filter_o(cfg_ph_filter_o),
      .cfg_dvid_fast_o(cfg_dvid_fast_o),
      .cfg_ph_add_o(cfg_ph_add_o),
      .cfg_ph_drop_o(cfg_ph_drop_o),
      .cfg_fault_mode_o(cfg_fault_mode_o),
      .cfg_hiccup_wait_o(cfg_hiccup_wait_o),
      .cfg_hiccup_retries_o(cfg_hiccup_retries_o),
      .cfg_tre_apply_level_o(cfg_tre_apply_level_o),
      .cfg_tre_apply_slope_o(cfg_tre_apply_slope_o),
      .cfg_tre_apply_lag_o(cfg_tre_apply_lag_o),
      .cfg_tre_release_level_o(cfg_tre_release_level_o),
      .cfg_tre_release_slope_o(cfg_tre_release_slope_o),
      .cfg_tre_exit_apply_o(cfg_tre_exit_apply_o),
      .cfg_tre_exit_release_o(cfg_tre_exit_release_o),
      .cfg_tre_time_apply_o(cfg_tre_time_apply_o),
      .cfg_tre_time_release_o(cfg_tre_time_release_o),
      .cfg_tre_blank_o(cfg_tre_blank_o),
      .cfg_tre_en_o(cfg_tre_en_o),
      .cfg_tre_gain_o(cfg_tre_gain_o),
      .cfg_rpr_guard_o(cfg_rpr_guard_o),
      .cfg_rpr_width_o(cfg_rpr_width_o),
      .cfg_rpr_fine_o(cfg_rpr_fine_o),
      .cfg_rpr_reject_o(cfg_rpr_reject_o),
      .cfg_rpr_relock_o(cfg_rpr_relock_o),
      .cfg_rpr_en_o(cfg_rpr_en_o),
      .cfg_kp_o(cfg_kp_o),
      .cfg_ki_o(cfg_ki_o),
      .cfg_kd_o(cfg_kd_o),
      .cfg_alpha_o(cfg_alpha_o),
      .cfg_kaw_o(cfg_kaw_o),
      .cfg_imax_o(cfg_imax_o),
      .cfg_imin_o(cfg_imin_o),
      .cfg_umax_o(cfg_umax_o),
      .cfg_umin_o(cfg_umin_o),
      .cfg_skp_lo_o(cfg_skp_lo_o),
      .cfg_skp_up_o(cfg_skp_up_o),
      .cfg_ski_lo_o(cfg_ski_lo_o),
      .cfg_ski_up_o(cfg_ski_up_o),
      .cfg_skd_lo_o(cfg_skd_lo_o),
      .cfg_skd_up_o(cfg_skd_up_o),
      .cfg_salpha_lo_o(cfg_salpha_lo_o),
      .cfg_salpha_up_o(cfg_salpha_up_o),
      .cfg_skaw_lo_o(cfg_skaw_lo_o),
      .cfg_skaw_up_o(cfg_skaw_up_o),
      .cfg_next_kp_o(cfg_next_kp_o),
      .cfg_next_imax_o(cfg_next_imax_o),
      .cfg_next_imin_o(cfg_next_imin_o),
      .cfg_next_skp_lo_o(cfg_next_skp_lo_o),
      .cfg_next_skp_up_o(cfg_next_skp_up_o)
  );

endmodule
