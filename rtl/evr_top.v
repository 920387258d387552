module evr_top #(
    parameter integer EVR_PHASES = 8,
    parameter integer EVR_HAS_RPR = 1,
    parameter integer EVR_HAS_TRE = 1
) (
    clk,
    rst_n,
    presetn,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    en_pin_i,
    adc_err_start_o,
    adc_err_code_i,
    adc_err_valid_i,
    adc_vout_start_o,
    adc_vout_code_i,
    adc_vout_valid_i,
    adc_vin_start_o,
    adc_vin_code_i,
    adc_vin_valid_i,
    adc_iph_start_o,
    adc_iph_sel_o,
    adc_iph_code_i,
    adc_iph_tag_i,
    adc_iph_valid_i,
    adc_temp_start_o,
    adc_temp_code_i,
    adc_temp_valid_i,
    dac_code_o,
    pwm_o,
    pwm_en_o,
    fine_o,
    pgood_o,
    irq_o,
    fault_n_o
);

  `include "evr_formats.vh"
  `include "evr_states.vh"
  `include "evr_regmap.vh"

  localparam integer N = EVR_PHASES;
  localparam integer ADC_WARN_W = 8;
  localparam integer PROT_WARN_W = 3;
  localparam integer PH_LEVELS_W = EVR_PH_THRESH_WORDS * EVR_ITOT_W;

  // clock, resets, apb3
  input wire clk;
  input wire rst_n;
  input wire presetn;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [EVR_ADDR_W-1:0] paddr;
  input wire [EVR_DATA_W-1:0] pwdata;
  output wire [EVR_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  input wire en_pin_i;

  // converters
  output wire adc_err_start_o;
  input wire [EVR_ERR_W-1:0] adc_err_code_i;
  input wire adc_err_valid_i;
  output wire adc_vout_start_o;
  input wire [EVR_VOUT_W-1:0] adc_vout_code_i;
  input wire adc_vout_valid_i;
  output wire adc_vin_start_o;
  input wire [EVR_VIN_W-1:0] adc_vin_code_i;
  input wire adc_vin_valid_i;
  output wire adc_iph_start_o;
  output wire [EVR_TAG_W-1:0] adc_iph_sel_o;
  input wire [EVR_IPH_W-1:0] adc_iph_code_i;
  input wire [EVR_TAG_W-1:0] adc_iph_tag_i;
  input wire adc_iph_valid_i;
  output wire adc_temp_start_o;
  input wire [EVR_TEMP_W-1:0] adc_temp_code_i;
  input wire adc_temp_valid_i;
  output wire [EVR_DAC_W-1:0] dac_code_o;

  // power stages and delay cells
  output wire [N-1:0] pwm_o;
  output wire [N-1:0] pwm_en_o;
  output wire [N*EVR_FINE_W-1:0] fine_o;

  output wire pgood_o;
  output wire irq_o;
  output wire fault_n_o;

  // resets and enable pin
  wire rst_core_n;
  wire bus_rst_n;
  wire en_pin_sync;

  evr_rst_sync u_rst_core (
      .clk(clk),
      .rst_async_n_i(rst_n),
      .rst_sync_n_o(rst_core_n)
  );

  // both edges of presetn are synchronized, so its assertion never races a core register write
  evr_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_bus_rst_sync (
      .clk(clk),
      .rst_n(rst_core_n),
      .d_i(presetn),
      .q_o(bus_rst_n)
  );

  evr_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_en_sync (
      .clk(clk),
      .rst_n(rst_core_n),
      .d_i(en_pin_i),
      .q_o(en_pin_sync)
  );

  // applied global set
  wire [EVR_DAC_W-1:0] cfg_vid;
  wire [EVR_SLEW_W-1:0] cfg_dvid_slew;
  wire [EVR_SLEW_W-1:0] cfg_ss_slew;
  wire [EVR_SLEW_W-1:0] cfg_sd_slew;
  wire [EVR_LL_W-1:0] cfg_loadline;
  wire [EVR_COARSE_W-1:0] cfg_period;
  wire [EVR_PWM_PERIOD_IND_W-1:0] cfg_ind;
  wire [EVR_MINTIME_W-1:0] cfg_min_on;
  wire [EVR_MINTIME_W-1:0] cfg_min_off;
  wire [EVR_DUTY_W-1:0] cfg_dmin;
  wire [EVR_DUTY_W-1:0] cfg_dmax;
  wire [EVR_VIN_W-1:0] cfg_vin_nom;
  wire cfg_ff_en;
  wire [EVR_VOUT_W-1:0] cfg_ov_limit;
  wire [EVR_COUNT_W-1:0] cfg_ov_count;
  wire [EVR_VOUT_W-1:0] cfg_ov_end;
  wire [EVR_VOUT_W-1:0] cfg_uv_limit;
  wire [EVR_COUNT_W-1:0] cfg_uv_count;
  wire [EVR_ITOT_W-1:0] cfg_ocp_limit;
  wire [EVR_COUNT_W-1:0] cfg_ocp_count;
  wire [EVR_IPH_W-1:0] cfg_ocp_phase_limit;
  wire [EVR_COUNT_W-1:0] cfg_ocp_phase_count;
  wire [EVR_IPH_W-1:0] cfg_ocp_phase_cbc;
  wire [EVR_IPH_W-1:0] cfg_ocp_neg;
  wire [EVR_TEMP_W-1:0] cfg_ot_limit;
  wire [EVR_TEMP_W-1:0] cfg_ot_warn;
  wire [EVR_COUNT_W-1:0] cfg_ot_count;
  wire [EVR_VIN_W-1:0] cfg_uvlo_off;
  wire [EVR_VIN_W-1:0] cfg_uvlo_on;
  wire [EVR_COUNT_W-1:0] cfg_uvlo_count;
  wire [EVR_PGOOD_WINDOW_W-1:0] cfg_pg_window;
  wire [EVR_PGOOD_DELAY_W-1:0] cfg_pg_delay;
  wire [EVR_TIMEOUT_W-1:0] cfg_adc_timeout;
  wire [EVR_COUNT_W-1:0] cfg_tag_limit;
  wire [EVR_ADC_CFG_XCHK_TOL_W-1:0] cfg_xchk_tol;
  wire [EVR_COUNT_W-1:0] cfg_xchk_count;
  wire [EVR_ADC_REPEAT_W-1:0] cfg_adc_repeat;
  wire [EVR_LIMIT_W-1:0] cfg_integ_start;
  wire [N-1:0] cfg_installed;
  wire cfg_balance;
  wire cfg_diode;
  wire [EVR_BAL_LIMIT_W-1:0] cfg_bal_limit;
  wire [EVR_COUNT_W-1:0] cfg_bal_gain;
  wire [EVR_COUNT_W-1:0] cfg_bal_igain;
  wire [EVR_IPH_W-1:0] cfg_de;
  wire cfg_manage;
  wire cfg_rotate;
  wire [EVR_PH_TIMING_DWELL_W-1:0] cfg_dwell;
  wire [EVR_PH_TIMING_ROTATE_W-1:0] cfg_rotate_time;
  wire [EVR_PH_FILTER_W-1:0] cfg_ph_filter;
  wire [EVR_SLEW_W-1:0] cfg_dvid_fast;
  wire [PH_LEVELS_W-1:0] cfg_ph_add;
  wire [PH_LEVELS_W-1:0] cfg_ph_drop;
  wire [EVR_FAULT_W-1:0] cfg_fault_mode;
  wire [EVR_HICCUP_WAIT_W-1:0] cfg_hiccup_wait;
  wire [EVR_HICCUP_RETRIES_W-1:0] cfg_hiccup_retries;
  wire [EVR_TLM_CTRL_WINDOW_W-1:0] cfg_tlm_window;
  wire [EVR_ERR_W-1:0] cfg_tre_apply_level;
  wire [EVR_ERR_W-1:0] cfg_tre_apply_slope;
  wire [EVR_TRE_LAG_W-1:0] cfg_tre_apply_lag;
  wire [EVR_ERR_W-1:0] cfg_tre_release_level;
  wire [EVR_ERR_W-1:0] cfg_tre_release_slope;
  wire [EVR_ERR_W-1:0] cfg_tre_exit_apply;
  wire [EVR_ERR_W-1:0] cfg_tre_exit_release;
  wire [EVR_TRE_TIME_W-1:0] cfg_tre_time_apply;
  wire [EVR_TRE_TIME_W-1:0] cfg_tre_time_release;
  wire [EVR_TRE_BLANK_W-1:0] cfg_tre_blank;
  wire cfg_tre_en;
  wire [EVR_TRE_GAIN_W-1:0] cfg_tre_gain;
  wire [EVR_RPR_GUARD_GUARD_W-1:0] cfg_rpr_guard;
  wire [EVR_RPR_GUARD_WIDTH_W-1:0] cfg_rpr_width;
  wire [EVR_RPR_CFG_FINE_W-1:0] cfg_rpr_fine;
  wire [EVR_RPR_CFG_REJECT_W-1:0] cfg_rpr_reject;
  wire [EVR_RPR_CFG_RELOCK_W-1:0] cfg_rpr_relock;
  wire cfg_rpr_en;

  // applied bank, shadow words and the values of the next load
  wire [EVR_COEF_W-1:0] cfg_kp;
  wire [EVR_COEF_W-1:0] cfg_ki;
  wire [EVR_COEF_W-1:0] cfg_kd;
  wire [EVR_COEF_W-1:0] cfg_alpha;
  wire [EVR_COEF_W-1:0] cfg_kaw;
  wire [EVR_LIMIT_W-1:0] cfg_imax;
  wire [EVR_LIMIT_W-1:0] cfg_imin;
  wire [EVR_CMD_W-1:0] cfg_umax;
  wire [EVR_CMD_W-1:0] cfg_umin;
  wire [EVR_SCOEF_W-1:0] cfg_skp_lo;
  wire [EVR_SCOEF_W-1:0] cfg_skp_up;
  wire [EVR_SCOEF_W-1:0] cfg_ski_lo;
  wire [EVR_SCOEF_W-1:0] cfg_ski_up;
  wire [EVR_SCOEF_W-1:0] cfg_skd_lo;
  wire [EVR_SCOEF_W-1:0] cfg_skd_up;
  wire [EVR_SCOEF_W-1:0] cfg_salpha_lo;
  wire [EVR_SCOEF_W-1:0] cfg_salpha_up;
  wire [EVR_SCOEF_W-1:0] cfg_skaw_lo;
  wire [EVR_SCOEF_W-1:0] cfg_skaw_up;
  wire regs_recompute;
  wire regs_bank_hold;
  wire [EVR_COEF_W-1:0] cfg_next_kp;
  wire [EVR_LIMIT_W-1:0] cfg_next_imax;
  wire [EVR_LIMIT_W-1:0] cfg_next_imin;
  wire [EVR_SCOEF_W-1:0] cfg_next_skp_lo;
  wire [EVR_SCOEF_W-1:0] cfg_next_skp_up;

  // register unit
  wire regs_en;
  wire [EVR_FAULT_W-1:0] regs_fault_clr;
  wire [N-1:0] regs_phase_fault_clr;
  wire [N-1:0] regs_installed_next;
  wire regs_commit;
  wire regs_cfg_fault;
  wire regs_scrub_repair;
  wire regs_tlm_rd;
  wire regs_tlm_clear;

  // converters
  wire adc_upd;
  wire adc_upd_s0;
  wire [EVR_ERR_W-1:0] adc_err_s0;
  wire [EVR_VOUT_W-1:0] adc_vout;
  wire adc_vout_vld;
  wire [EVR_VIN_W-1:0] adc_vin;
  wire adc_vin_vld;
  wire [EVR_TEMP_W-1:0] adc_temp;
  wire adc_temp_vld;
  wire [N*EVR_IPH_W-1:0] adc_iph;
  wire adc_iph_vld;
  wire [EVR_TAG_W-1:0] adc_iph_tag;
  wire [EVR_ITOT_W-1:0] adc_itot;
  wire [EVR_ADC_CAUSE_W-1:0] adc_cause;
  wire [ADC_WARN_W-1:0] adc_warn;

  // reference
  wire [EVR_DAC_W-1:0] ref_dac;
  wire [EVR_REF_W-1:0] ref_value;
  wire ref_at_target;
  wire ref_at_zero;
  wire ref_tmr_err;

  // main compensator
  wire [EVR_DUTY_W-1:0] pid_duty_s6;
  wire pid_vld_s6;
  wire [EVR_INTEG_W-1:0] pid_integ;
  wire [EVR_DSTATE_W-1:0] pid_dstate;
  wire [EVR_SATERR_W-1:0] pid_saterr;
  wire pid_state_err;

  // shadow and vote
  wire [EVR_DUTY_W-1:0] rpr_duty_s7;
  wire rpr_vld_s7;
  wire rpr_rollback;
  wire [EVR_INTEG_W-1:0] rpr_rollback_integ;
  wire [EVR_DSTATE_W-1:0] rpr_rollback_dstate;
  wire [EVR_ERR_W-1:0] rpr_rollback_err;
  wire [EVR_GUARD_WORD_W-1:0] rpr_rollback_guard;
  wire [EVR_GUARD_WORD_W-1:0] pid_guard;
  wire rpr_lock;
  wire rpr_violation;
  wire rpr_reject;
  wire rpr_rollback_evt;
  wire rpr_lock_evt;
  wire rpr_stop;
  wire rpr_tmr_err;
  wire [EVR_ERR_W-1:0] rpr_err_lo;
  wire [EVR_ERR_W-1:0] rpr_err_up;

  // transient engine
  wire tre_allon;
  wire tre_alloff;
  wire tre_active;
  wire tre_apply;
  wire tre_warn;
  wire tre_handback;
  wire [EVR_INTEG_W-1:0] tre_preset;

  // balance stage and pwm
  wire [N*EVR_DUTY_W-1:0] bal_duty;
  wire bal_vld;
  wire [N-1:0] bal_end;
  wire [N-1:0] bal_off;
  wire dpwm_load;

  // phase manager
  wire [EVR_PH_COUNT_W-1:0] phmgr_bank;
  wire [EVR_PH_COUNT_W-1:0] phmgr_count;
  wire [N-1:0] phmgr_mask;
  wire [N*EVR_COARSE_W-1:0] phmgr_offset;
  wire phmgr_no_phase;
  wire phmgr_dvid_up;
  wire phmgr_tmr_err;

  // protection
  wire [EVR_RUN_W-1:0] prot_run;
  wire [EVR_RAMP_W-1:0] prot_ramp;
  wire prot_loop_run;
  wire prot_regulate;
  wire prot_switch;
  wire prot_kill;
  wire prot_kill_next;
  wire [N-1:0] prot_lowside;
  wire prot_pgood;
  wire prot_enable;
  wire prot_uvlo;
  wire prot_discharge;
  wire [EVR_FAULT_W-1:0] prot_fault;
  wire prot_fault_n;
  wire [N-1:0] prot_phase_fault;
  wire [N-1:0] prot_phase_fault_next;
  wire [EVR_FAULT_W-1:0] prot_fault_evt;
  wire [N-1:0] prot_phase_fault_evt;
  wire [EVR_HICCUP_COUNT_W-1:0] prot_hiccup_count;
  wire [PROT_WARN_W-1:0] prot_warn;
  wire prot_tmr_err;

  // telemetry
  wire [EVR_DATA_W-1:0] tlm_rdata;

  // command into the balance stage: the vote, or the main command without it
  wire [EVR_DUTY_W-1:0] vote_duty;
  wire vote_vld;

  // trimmed command to the pwm, one word per phase
  wire [N*EVR_DUTY_W-1:0] cmd_duty;
  wire cmd_vld;

  assign cmd_duty = bal_duty;
  assign cmd_vld = bal_vld;

  evr_regs #(
      .PHASES (N),
      .HAS_RPR(EVR_HAS_RPR),
      .HAS_TRE(EVR_HAS_TRE)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_core_n),
      .bus_rst_n(bus_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .adc_upd_i(adc_upd),
      .bank_count_i(phmgr_bank),
      .rpr_lock_i(rpr_lock),
      .tre_active_i(tre_active),
      .prot_run_i(prot_run),
      .prot_pgood_i(prot_pgood),
      .prot_enable_i(prot_enable),
      .prot_uvlo_i(prot_uvlo),
      .prot_discharge_i(prot_discharge),
      .prot_fault_i(prot_fault),
      .prot_phase_fault_i(prot_phase_fault),
      .prot_warn_i(prot_warn),
      .prot_hiccup_count_i(prot_hiccup_count),
      .prot_tmr_err_i(prot_tmr_err),
      .phmgr_tmr_err_i(phmgr_tmr_err),
      .ref_tmr_err_i(ref_tmr_err),
      .rpr_tmr_err_i(rpr_tmr_err),
      .rpr_violation_i(rpr_violation),
      .rpr_reject_i(rpr_reject),
      .rpr_rollback_evt_i(rpr_rollback_evt),
      .tre_warn_i(tre_warn),
      .pid_state_err_i(pid_state_err),
      .phmgr_count_i(phmgr_count),
      .phmgr_mask_i(phmgr_mask),
      .adc_cause_i(adc_cause),
      .adc_warn_i(adc_warn),
      .adc_err_i(adc_err_s0),
      .adc_vout_i(adc_vout),
      .adc_vin_i(adc_vin),
      .adc_itot_i(adc_itot),
      .adc_temp_i(adc_temp),
      .adc_iph_i(adc_iph),
      .ref_dac_i(ref_dac),
      .ref_value_i(ref_value),
      .pid_duty_i(pid_duty_s6),
      .pid_vld_i(pid_vld_s6),
      .tlm_rdata_i(tlm_rdata),
      .regs_en_o(regs_en),
      .regs_fault_clr_o(regs_fault_clr),
      .regs_phase_fault_clr_o(regs_phase_fault_clr),
      .regs_installed_next_o(regs_installed_next),
      .regs_commit_o(regs_commit),
      .regs_cfg_fault_o(regs_cfg_fault),
      .regs_scrub_repair_o(regs_scrub_repair),
      .regs_tlm_rd_o(regs_tlm_rd),
      .regs_tlm_clear_o(regs_tlm_clear),
      .irq_o(irq_o),
      .cfg_vid_o(cfg_vid),
      .cfg_dvid_slew_o(cfg_dvid_slew),
      .cfg_ss_slew_o(cfg_ss_slew),
      .cfg_sd_slew_o(cfg_sd_slew),
      .cfg_loadline_o(cfg_loadline),
      .cfg_period_o(cfg_period),
      .cfg_ind_o(cfg_ind),
      .cfg_min_on_o(cfg_min_on),
      .cfg_min_off_o(cfg_min_off),
      .cfg_dmin_o(cfg_dmin),
      .cfg_dmax_o(cfg_dmax),
      .cfg_vin_nom_o(cfg_vin_nom),
      .cfg_ff_en_o(cfg_ff_en),
      .cfg_ov_limit_o(cfg_ov_limit),
      .cfg_ov_count_o(cfg_ov_count),
      .cfg_ov_end_o(cfg_ov_end),
      .cfg_uv_limit_o(cfg_uv_limit),
      .cfg_uv_count_o(cfg_uv_count),
      .cfg_ocp_limit_o(cfg_ocp_limit),
      .cfg_ocp_count_o(cfg_ocp_count),
      .cfg_ocp_phase_limit_o(cfg_ocp_phase_limit),
      .cfg_ocp_phase_count_o(cfg_ocp_phase_count),
      .cfg_ocp_phase_cbc_o(cfg_ocp_phase_cbc),
      .cfg_ocp_neg_o(cfg_ocp_neg),
      .cfg_ot_limit_o(cfg_ot_limit),
      .cfg_ot_warn_o(cfg_ot_warn),
      .cfg_ot_count_o(cfg_ot_count),
      .cfg_uvlo_off_o(cfg_uvlo_off),
      .cfg_uvlo_on_o(cfg_uvlo_on),
      .cfg_uvlo_count_o(cfg_uvlo_count),
      .cfg_pg_window_o(cfg_pg_window),
      .cfg_pg_delay_o(cfg_pg_delay),
      .cfg_adc_timeout_o(cfg_adc_timeout),
      .cfg_tag_limit_o(cfg_tag_limit),
      .cfg_xchk_tol_o(cfg_xchk_tol),
      .cfg_xchk_count_o(cfg_xchk_count),
      .cfg_adc_repeat_o(cfg_adc_repeat),
      .cfg_integ_start_o(cfg_integ_start),
      .cfg_installed_o(cfg_installed),
      .cfg_balance_o(cfg_balance),
      .cfg_diode_o(cfg_diode),
      .cfg_bal_limit_o(cfg_bal_limit),
      .cfg_bal_gain_o(cfg_bal_gain),
      .cfg_bal_igain_o(cfg_bal_igain),
      .cfg_de_o(cfg_de),
      .cfg_manage_o(cfg_manage),
      .cfg_rotate_o(cfg_rotate),
      .cfg_dwell_o(cfg_dwell),
      .cfg_rotate_time_o(cfg_rotate_time),
      .cfg_ph_filter_o(cfg_ph_filter),
      .cfg_dvid_fast_o(cfg_dvid_fast),
      .cfg_ph_add_o(cfg_ph_add),
      .cfg_ph_drop_o(cfg_ph_drop),
      .cfg_fault_mode_o(cfg_fault_mode),
      .cfg_hiccup_wait_o(cfg_hiccup_wait),
      .cfg_hiccup_retries_o(cfg_hiccup_retries),
      .cfg_tlm_window_o(cfg_tlm_window),
      .cfg_tre_apply_level_o(cfg_tre_apply_level),
      .cfg_tre_apply_slope_o(cfg_tre_apply_slope),
      .cfg_tre_apply_lag_o(cfg_tre_apply_lag),
      .cfg_tre_release_level_o(cfg_tre_release_level),
      .cfg_tre_release_slope_o(cfg_tre_release_slope),
      .cfg_tre_exit_apply_o(cfg_tre_exit_apply),
      .cfg_tre_exit_release_o(cfg_tre_exit_release),
      .cfg_tre_time_apply_o(cfg_tre_time_apply),
      .cfg_tre_time_release_o(cfg_tre_time_release),
      .cfg_tre_blank_o(cfg_tre_blank),
      .cfg_tre_en_o(cfg_tre_en),
      .cfg_tre_gain_o(cfg_tre_gain),
      .cfg_rpr_guard_o(cfg_rpr_guard),
      .cfg_rpr_width_o(cfg_rpr_width),
      .cfg_rpr_fine_o(cfg_rpr_fine),
      .cfg_rpr_reject_o(cfg_rpr_reject),
      .cfg_rpr_relock_o(cfg_rpr_relock),
      .cfg_rpr_en_o(cfg_rpr_en),
      .cfg_kp_o(cfg_kp),
      .cfg_ki_o(cfg_ki),
      .cfg_kd_o(cfg_kd),
      .cfg_alpha_o(cfg_alpha),
      .cfg_kaw_o(cfg_kaw),
      .cfg_imax_o(cfg_imax),
      .cfg_imin_o(cfg_imin),
      .cfg_umax_o(cfg_umax),
      .cfg_umin_o(cfg_umin),
      .cfg_skp_lo_o(cfg_skp_lo),
      .cfg_skp_up_o(cfg_skp_up),
      .cfg_ski_lo_o(cfg_ski_lo),
      .cfg_ski_up_o(cfg_ski_up),
      .cfg_skd_lo_o(cfg_skd_lo),
      .cfg_skd_up_o(cfg_skd_up),
      .cfg_salpha_lo_o(cfg_salpha_lo),
      .cfg_salpha_up_o(cfg_salpha_up),
      .cfg_skaw_lo_o(cfg_skaw_lo),
      .cfg_skaw_up_o(cfg_skaw_up),
      .regs_recompute_o(regs_recompute),
      .regs_bank_hold_o(regs_bank_hold),
      .cfg_next_kp_o(cfg_next_kp),
      .cfg_next_imax_o(cfg_next_imax),
      .cfg_next_imin_o(cfg_next_imin),
      .cfg_next_skp_lo_o(cfg_next_skp_lo),
      .cfg_next_skp_up_o(cfg_next_skp_up)
  );

  evr_adc_if #(
      .PHASES(N)
  ) u_adc_if (
      .clk(clk),
      .rst_n(rst_core_n),
      .adc_err_start_o(adc_err_start_o),
      .adc_err_code_i(adc_err_code_i),
      .adc_err_valid_i(adc_err_valid_i),
      .adc_vout_start_o(adc_vout_start_o),
      .adc_vout_code_i(adc_vout_code_i),
      .adc_vout_valid_i(adc_vout_valid_i),
      .adc_vin_start_o(adc_vin_start_o),
      .adc_vin_code_i(adc_vin_code_i),
      .adc_vin_valid_i(adc_vin_valid_i),
      .adc_iph_start_o(adc_iph_start_o),
      .adc_iph_sel_o(adc_iph_sel_o),
      .adc_iph_code_i(adc_iph_code_i),
      .adc_iph_tag_i(adc_iph_tag_i),
      .adc_iph_valid_i(adc_iph_valid_i),
      .adc_temp_start_o(adc_temp_start_o),
      .adc_temp_code_i(adc_temp_code_i),
      .adc_temp_valid_i(adc_temp_valid_i),
      .dac_code_i(ref_dac),
      .phase_mask_i(phmgr_mask),
      .regulate_i(prot_regulate),
      .cfg_timeout_i(cfg_adc_timeout),
      .cfg_tag_limit_i(cfg_tag_limit),
      .cfg_xchk_tol_i(cfg_xchk_tol),
      .cfg_xchk_count_i(cfg_xchk_count),
      .cfg_repeat_i(cfg_adc_repeat),
      .adc_upd_o(adc_upd),
      .adc_upd_s0_o(adc_upd_s0),
      .adc_err_s0_o(adc_err_s0),
      .adc_vout_o(adc_vout),
      .adc_vout_vld_o(adc_vout_vld),
      .adc_vin_o(adc_vin),
      .adc_vin_vld_o(adc_vin_vld),
      .adc_temp_o(adc_temp),
      .adc_temp_vld_o(adc_temp_vld),
      .adc_iph_o(adc_iph),
      .adc_iph_vld_o(adc_iph_vld),
      .adc_iph_tag_o(adc_iph_tag),
      .adc_itot_o(adc_itot),
      .adc_cause_o(adc_cause),
      .adc_warn_o(adc_warn)
  );

  evr_ref u_ref (
      .clk(clk),
      .rst_n(rst_core_n),
      .upd_i(adc_upd),
      .ramp_i(prot_ramp),
      .cfg_vid_i(cfg_vid),
      .cfg_dvid_slew_i(cfg_dvid_slew),
      .cfg_ss_slew_i(cfg_ss_slew),
      .cfg_sd_slew_i(cfg_sd_slew),
      .cfg_loadline_i(cfg_loadline),
      .itot_i(adc_itot),
      .ref_dac_o(ref_dac),
      .ref_value_o(ref_value),
      .ref_at_target_o(ref_at_target),
      .ref_at_zero_o(ref_at_zero),
      .ref_tmr_err_o(ref_tmr_err)
  );

  assign dac_code_o = ref_dac;

  evr_pid u_pid (
      .clk(clk),
      .rst_n(rst_core_n),
      .upd_i(adc_upd),
      .upd_s0_i(adc_upd_s0),
      .err_s0_i(adc_err_s0),
      .run_i(prot_loop_run),
      .vin_i(adc_vin),
      .regulate_i(prot_regulate),
      .cfg_dvid_slew_i(cfg_dvid_slew),
      .ref_value_i(ref_value),
      .cfg_vid_i(cfg_vid),
      .tre_active_i(tre_active),
      .tre_handback_i(tre_handback),
      .tre_preset_i(tre_preset),
      .rpr_rollback_i(rpr_rollback),
      .rpr_rollback_integ_i(rpr_rollback_integ),
      .rpr_rollback_dstate_i(rpr_rollback_dstate),
      .rpr_rollback_err_i(rpr_rollback_err),
      .rpr_rollback_guard_i(rpr_rollback_guard),
      .regs_recompute_i(regs_recompute),
      .cfg_kp_i(cfg_kp),
      .cfg_ki_i(cfg_ki),
      .cfg_kd_i(cfg_kd),
      .cfg_alpha_i(cfg_alpha),
      .cfg_kaw_i(cfg_kaw),
      .cfg_imax_i(cfg_imax),
      .cfg_imin_i(cfg_imin),
      .cfg_umax_i(cfg_umax),
      .cfg_umin_i(cfg_umin),
      .cfg_integ_start_i(cfg_integ_start),
      .cfg_vin_nom_i(cfg_vin_nom),
      .cfg_ff_en_i(cfg_ff_en),
      .cfg_dmin_i(cfg_dmin),
      .cfg_dmax_i(cfg_dmax),
      .cfg_next_kp_i(cfg_next_kp),
      .cfg_next_imax_i(cfg_next_imax),
      .cfg_next_imin_i(cfg_next_imin),
      .pid_duty_s6_o(pid_duty_s6),
      .pid_vld_s6_o(pid_vld_s6),
      .pid_integ_o(pid_integ),
      .pid_dstate_o(pid_dstate),
      .pid_saterr_o(pid_saterr),
      .pid_guard_o(pid_guard),
      .pid_state_err_o(pid_state_err)
  );

  generate
    if (EVR_HAS_RPR != 0) begin : g_rpr
      // the shadow captures the converter codes and forms the feed-forward
      // factor again from the same inputs, so it is kept apart from the main
      // to stop synthesis from sharing them
      (* keep_hierarchy = "yes" *)
      evr_rpr u_rpr (
          .clk(clk),
          .rst_n(rst_core_n),
          .upd_i(adc_upd),
          .upd_s0_i(adc_upd_s0),
          .adc_err_code_i(adc_err_code_i),
          .err_s0_i(adc_err_s0),
          .adc_vin_code_i(adc_vin_code_i),
          .vin_vld_i(adc_vin_vld),
          .run_i(prot_loop_run),
          .regulate_i(prot_regulate),
          .ref_value_i(ref_value),
          .cfg_vid_i(cfg_vid),
          .cfg_dvid_slew_i(cfg_dvid_slew),
          .pid_duty_s6_i(pid_duty_s6),
          .pid_vld_s6_i(pid_vld_s6),
          .pid_integ_i(pid_integ),
          .pid_dstate_i(pid_dstate),
          .pid_guard_i(pid_guard),
          .cfg_skp_lo_i(cfg_skp_lo),
          .cfg_skp_up_i(cfg_skp_up),
          .cfg_ski_lo_i(cfg_ski_lo),
          .cfg_ski_up_i(cfg_ski_up),
          .cfg_skd_lo_i(cfg_skd_lo),
          .cfg_skd_up_i(cfg_skd_up),
          .cfg_salpha_lo_i(cfg_salpha_lo),
          .cfg_salpha_up_i(cfg_salpha_up),
          .cfg_skaw_lo_i(cfg_skaw_lo),
          .cfg_skaw_up_i(cfg_skaw_up),
          .cfg_imax_i(cfg_imax),
          .cfg_imin_i(cfg_imin),
          .cfg_umax_i(cfg_umax),
          .cfg_umin_i(cfg_umin),
          .cfg_integ_start_i(cfg_integ_start),
          .cfg_vin_nom_i(cfg_vin_nom),
          .cfg_ff_en_i(cfg_ff_en),
          .cfg_dmin_i(cfg_dmin),
          .cfg_dmax_i(cfg_dmax),
          .cfg_rpr_guard_i(cfg_rpr_guard),
          .cfg_rpr_width_i(cfg_rpr_width),
          .cfg_rpr_fine_i(cfg_rpr_fine),
          .cfg_rpr_reject_i(cfg_rpr_reject),
          .cfg_rpr_relock_i(cfg_rpr_relock),
          .cfg_rpr_en_i(cfg_rpr_en),
          .regs_recompute_i(regs_recompute),
          .cfg_next_skp_lo_i(cfg_next_skp_lo),
          .cfg_next_skp_up_i(cfg_next_skp_up),
          .cfg_next_imax_i(cfg_next_imax),
          .cfg_next_imin_i(cfg_next_imin),
          .regs_commit_i(regs_commit),
          .tre_active_i(tre_active),
          .tre_handback_i(tre_handback),
          .tre_preset_i(tre_preset),
          .pid_state_err_i(pid_state_err),
          .rpr_duty_s7_o(rpr_duty_s7),
          .rpr_vld_s7_o(rpr_vld_s7),
          .rpr_rollback_o(rpr_rollback),
          .rpr_rollback_integ_o(rpr_rollback_integ),
          .rpr_rollback_dstate_o(rpr_rollback_dstate),
          .rpr_rollback_err_o(rpr_rollback_err),
          .rpr_rollback_guard_o(rpr_rollback_guard),
          .rpr_lock_o(rpr_lock),
          .rpr_violation_o(rpr_violation),
          .rpr_reject_o(rpr_reject),
          .rpr_rollback_evt_o(rpr_rollback_evt),
          .rpr_lock_evt_o(rpr_lock_evt),
          .rpr_stop_o(rpr_stop),
          .rpr_err_lo_o(rpr_err_lo),
          .rpr_err_up_o(rpr_err_up),
          .rpr_tmr_err_o(rpr_tmr_err)
      );

      assign vote_duty = rpr_duty_s7;
      assign vote_vld  = rpr_vld_s7;
    end else begin : g_no_rpr
      assign rpr_duty_s7 = {EVR_DUTY_W{1'b0}};
      assign rpr_vld_s7 = 1'b0;
      assign rpr_rollback = 1'b0;
      assign rpr_rollback_integ = {EVR_INTEG_W{1'b0}};
      assign rpr_rollback_dstate = {EVR_DSTATE_W{1'b0}};
      assign rpr_rollback_err = {EVR_ERR_W{1'b0}};
      assign rpr_rollback_guard = {EVR_GUARD_WORD_W{1'b0}};
      assign rpr_lock = 1'b0;
      assign rpr_violation = 1'b0;
      assign rpr_reject = 1'b0;
      assign rpr_rollback_evt = 1'b0;
      assign rpr_lock_evt = 1'b0;
      assign rpr_stop = 1'b0;
      assign rpr_tmr_err = 1'b0;
      assign rpr_err_lo = adc_err_s0;
      assign rpr_err_up = adc_err_s0;
      assign vote_duty = pid_duty_s6;
      assign vote_vld = pid_vld_s6;
    end
  endgenerate

  generate
    if (EVR_HAS_TRE != 0) begin : g_tre
      evr_tre u_tre (
          .clk(clk),
          .rst_n(rst_core_n),
          .upd_i(adc_upd),
          .err_s0_i(adc_err_s0),
          .err_lo_i(rpr_err_lo),
          .err_up_i(rpr_err_up),
          .regulate_i(prot_regulate),
          .itot_i(adc_itot),
          .cfg_ocp_limit_i(cfg_ocp_limit),
          .pid_integ_i(pid_integ),
          .cfg_tre_apply_level_i(cfg_tre_apply_level),
          .cfg_tre_apply_slope_i(cfg_tre_apply_slope),
          .cfg_tre_apply_lag_i(cfg_tre_apply_lag),
          .phmgr_dvid_up_i(phmgr_dvid_up),
          .cfg_tre_release_level_i(cfg_tre_release_level),
          .cfg_tre_release_slope_i(cfg_tre_release_slope),
          .cfg_tre_exit_apply_i(cfg_tre_exit_apply),
          .cfg_tre_exit_release_i(cfg_tre_exit_release),
          .cfg_tre_time_apply_i(cfg_tre_time_apply),
          .cfg_tre_time_release_i(cfg_tre_time_release),
          .cfg_tre_blank_i(cfg_tre_blank),
          .cfg_tre_en_i(cfg_tre_en),
          .cfg_tre_gain_i(cfg_tre_gain),
          .tre_allon_o(tre_allon),
          .tre_alloff_o(tre_alloff),
          .tre_active_o(tre_active),
          .tre_apply_o(tre_apply),
          .tre_warn_o(tre_warn),
          .tre_handback_o(tre_handback),
          .tre_preset_o(tre_preset)
      );
    end else begin : g_no_tre
      assign tre_allon = 1'b0;
      assign tre_alloff = 1'b0;
      assign tre_active = 1'b0;
      assign tre_apply = 1'b0;
      assign tre_warn = 1'b0;
      assign tre_handback = 1'b0;
      assign tre_preset = {EVR_INTEG_W{1'b0}};
    end
  endgenerate

  evr_bal #(
      .PHASES(N)
  ) u_bal (
      .clk(clk),
      .rst_n(rst_core_n),
      .upd_i(adc_upd),
      .cmd_duty_i(vote_duty),
      .cmd_vld_i(vote_vld),
      .iph_i(adc_iph),
      .iph_vld_i(adc_iph_vld),
      .iph_tag_i(adc_iph_tag),
      .phase_mask_i(phmgr_mask),
      .phase_count_i(phmgr_count),
      .cfg_balance_i(cfg_balance),
      .cfg_diode_i(cfg_diode),
      .cfg_bal_limit_i(cfg_bal_limit),
      .cfg_bal_gain_i(cfg_bal_gain),
      .cfg_bal_igain_i(cfg_bal_igain),
      .cfg_ocp_phase_cbc_i(cfg_ocp_phase_cbc),
      .cfg_ocp_neg_i(cfg_ocp_neg),
      .cfg_de_i(cfg_de),
      .bal_duty_o(bal_duty),
      .bal_vld_o(bal_vld),
      .bal_end_o(bal_end),
      .bal_off_o(bal_off)
  );

  evr_phmgr #(
      .PHASES(N)
  ) u_phmgr (
      .clk(clk),
      .rst_n(rst_core_n),
      .upd_i(adc_upd),
      .regulate_i(prot_regulate),
      .itot_i(adc_itot),
      .cfg_installed_i(cfg_installed),
      .cfg_manage_i(cfg_manage),
      .cfg_rotate_i(cfg_rotate),
      .cfg_dwell_i(cfg_dwell),
      .cfg_rotate_time_i(cfg_rotate_time),
      .cfg_ph_filter_i(cfg_ph_filter),
      .cfg_ph_add_i(cfg_ph_add),
      .cfg_ph_drop_i(cfg_ph_drop),
      .cfg_dvid_fast_i(cfg_dvid_fast),
      .cfg_dvid_slew_i(cfg_dvid_slew),
      .cfg_vid_i(cfg_vid),
      .ref_value_i(ref_value),
      .cfg_period_i(cfg_period),
      .phase_fault_i(prot_phase_fault),
      .tre_apply_i(tre_apply),
      .tre_active_i(tre_active),
      .bank_hold_i(regs_bank_hold),
      .phmgr_bank_o(phmgr_bank),
      .phmgr_count_o(phmgr_count),
      .phmgr_mask_o(phmgr_mask),
      .phmgr_offset_o(phmgr_offset),
      .phmgr_no_phase_o(phmgr_no_phase),
      .phmgr_dvid_up_o(phmgr_dvid_up),
      .phmgr_tmr_err_o(phmgr_tmr_err)
  );

  evr_prot #(
      .PHASES (N),
      .HAS_RPR(EVR_HAS_RPR)
  ) u_prot (
      .clk(clk),
      .rst_n(rst_core_n),
      .en_pin_i(en_pin_sync),
      .sw_en_i(regs_en),
      .upd_i(adc_upd),
      .vout_i(adc_vout),
      .vout_vld_i(adc_vout_vld),
      .vin_i(adc_vin),
      .vin_vld_i(adc_vin_vld),
      .temp_i(adc_temp),
      .temp_vld_i(adc_temp_vld),
      .iph_i(adc_iph),
      .iph_vld_i(adc_iph_vld),
      .iph_tag_i(adc_iph_tag),
      .itot_i(adc_itot),
      .adc_cause_i(adc_cause),
      .dac_i(ref_dac),
      .ref_at_target_i(ref_at_target),
      .ref_at_zero_i(ref_at_zero),
      .phase_mask_i(phmgr_mask),
      .fault_clr_i(regs_fault_clr),
      .phase_fault_clr_i(regs_phase_fault_clr),
      .regs_cfg_fault_i(regs_cfg_fault),
      .rpr_lock_evt_i(rpr_lock_evt),
      .rpr_stop_i(rpr_stop),
      .phmgr_no_phase_i(phmgr_no_phase),
      .cfg_ov_limit_i(cfg_ov_limit),
      .cfg_ov_count_i(cfg_ov_count),
      .cfg_ov_end_i(cfg_ov_end),
      .cfg_uv_limit_i(cfg_uv_limit),
      .cfg_uv_count_i(cfg_uv_count),
      .cfg_ocp_limit_i(cfg_ocp_limit),
      .cfg_ocp_count_i(cfg_ocp_count),
      .cfg_ocp_phase_limit_i(cfg_ocp_phase_limit),
      .cfg_ocp_phase_count_i(cfg_ocp_phase_count),
      .cfg_ocp_neg_i(cfg_ocp_neg),
      .cfg_ot_limit_i(cfg_ot_limit),
      .cfg_ot_warn_i(cfg_ot_warn),
      .cfg_ot_count_i(cfg_ot_count),
      .cfg_uvlo_off_i(cfg_uvlo_off),
      .cfg_uvlo_on_i(cfg_uvlo_on),
      .cfg_uvlo_count_i(cfg_uvlo_count),
      .cfg_pg_window_i(cfg_pg_window),
      .cfg_pg_delay_i(cfg_pg_delay),
      .cfg_manage_i(cfg_manage),
      .cfg_fault_mode_i(cfg_fault_mode),
      .cfg_hiccup_wait_i(cfg_hiccup_wait),
      .cfg_hiccup_retries_i(cfg_hiccup_retries),
      .prot_run_o(prot_run),
      .prot_ramp_o(prot_ramp),
      .prot_loop_run_o(prot_loop_run),
      .prot_regulate_o(prot_regulate),
      .prot_switch_o(prot_switch),
      .prot_kill_o(prot_kill),
      .prot_kill_next_o(prot_kill_next),
      .prot_lowside_o(prot_lowside),
      .prot_pgood_o(prot_pgood),
      .prot_enable_o(prot_enable),
      .prot_uvlo_o(prot_uvlo),
      .prot_discharge_o(prot_discharge),
      .prot_fault_o(prot_fault),
      .prot_fault_n_o(prot_fault_n),
      .prot_phase_fault_o(prot_phase_fault),
      .prot_phase_fault_next_o(prot_phase_fault_next),
      .prot_fault_evt_o(prot_fault_evt),
      .prot_phase_fault_evt_o(prot_phase_fault_evt),
      .prot_hiccup_count_o(prot_hiccup_count),
      .prot_warn_o(prot_warn),
      .prot_tmr_err_o(prot_tmr_err)
  );

  evr_dpwm #(
      .PHASES(N)
  ) u_dpwm (
      .clk(clk),
      .rst_n(rst_core_n),
      .cmd_duty_i(cmd_duty),
      .cmd_vld_i(cmd_vld),
      .cfg_period_i(cfg_period),
      .cfg_min_on_i(cfg_min_on),
      .cfg_min_off_i(cfg_min_off),
      .cfg_dmax_i(cfg_dmax),
      .cfg_ind_i(cfg_ind),
      .cfg_installed_i(cfg_installed),
      .itot_i(adc_itot),
      .vin_i(adc_vin),
      .phase_mask_i(phmgr_mask),
      .phase_offset_i(phmgr_offset),
      .switch_i(prot_switch),
      .kill_i(prot_kill),
      .kill_next_i(prot_kill_next),
      .lowside_i(prot_lowside),
      .phase_fault_i(prot_phase_fault),
      .phase_fault_next_i(prot_phase_fault_next),
      .installed_next_i(regs_installed_next),
      .bal_end_i(bal_end),
      .bal_off_i(bal_off),
      .tre_allon_i(tre_allon),
      .tre_alloff_i(tre_alloff),
      .pwm_o(pwm_o),
      .pwm_en_o(pwm_en_o),
      .fine_o(fine_o),
      .dpwm_load_o(dpwm_load)
  );

  // the lock pulse of the voter also marks a persistent rejection, which leaves the lock flag low
  evr_tlm #(
      .PHASES(N)
  ) u_tlm (
      .clk(clk),
      .rst_n(rst_core_n),
      .upd_i(adc_upd),
      .vout_i(adc_vout),
      .itot_i(adc_itot),
      .paddr_i(paddr),
      .tlm_rd_i(regs_tlm_rd),
      .tlm_clear_i(regs_tlm_clear),
      .cfg_window_i(cfg_tlm_window),
      .fault_evt_i(prot_fault_evt),
      .phase_fault_evt_i(prot_phase_fault_evt),
      .prot_tmr_err_i(prot_tmr_err),
      .phmgr_tmr_err_i(phmgr_tmr_err),
      .rpr_tmr_err_i(rpr_tmr_err),
      .scrub_repair_i(regs_scrub_repair),
      .rpr_violation_i(rpr_violation),
      .rpr_reject_i(rpr_reject),
      .rpr_rollback_i(rpr_rollback_evt),
      .rpr_lock_i(rpr_lock_evt & rpr_lock),
      .tlm_rdata_o(tlm_rdata)
  );

  assign pgood_o = prot_pgood;
  assign fault_n_o = prot_fault_n;

endmodule
