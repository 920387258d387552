module evr_pid_upset_tb (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    err_s0_i,
    run_i,
    vin_i,
    regulate_i,
    cfg_dvid_slew_i,
    ref_value_i,
    cfg_vid_i,
    tre_active_i,
    tre_handback_i,
    tre_preset_i,
    rpr_rollback_i,
    rpr_rollback_integ_i,
    rpr_rollback_dstate_i,
    rpr_rollback_err_i,
    rpr_rollback_guard_i,
    regs_recompute_i,
    cfg_kp_i,
    cfg_ki_i,
    cfg_kd_i,
    cfg_alpha_i,
    cfg_kaw_i,
    cfg_imax_i,
    cfg_imin_i,
    cfg_umax_i,
    cfg_umin_i,
    cfg_integ_start_i,
    cfg_vin_nom_i,
    cfg_ff_en_i,
    cfg_dmin_i,
    cfg_dmax_i,
    cfg_next_kp_i,
    cfg_next_imax_i,
    cfg_next_imin_i,
    pid_duty_s6_o,
    pid_vld_s6_o,
    pid_integ_o,
    pid_dstate_o,
    pid_saterr_o,
    pid_guard_o,
    pid_state_err_o
);

  `include "evr_formats.vh"

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire upd_s0_i;
  input wire [EVR_ERR_W-1:0] err_s0_i;
  input wire run_i;
  input wire [EVR_VIN_W-1:0] vin_i;
  input wire regulate_i;
  input wire [EVR_SLEW_W-1:0] cfg_dvid_slew_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_DAC_W-1:0] cfg_vid_i;
  input wire tre_active_i;
  input wire tre_handback_i;
  input wire [EVR_INTEG_W-1:0] tre_preset_i;
  input wire rpr_rollback_i;
  input wire [EVR_INTEG_W-1:0] rpr_rollback_integ_i;
  input wire [EVR_DSTATE_W-1:0] rpr_rollback_dstate_i;
  input wire [EVR_ERR_W-1:0] rpr_rollback_err_i;
  input wire [EVR_GUARD_WORD_W-1:0] rpr_rollback_guard_i;
  input wire regs_recompute_i;
  input wire [EVR_COEF_W-1:0] cfg_kp_i;
  input wire [EVR_COEF_W-1:0] cfg_ki_i;
  input wire [EVR_COEF_W-1:0] cfg_kd_i;
  input wire [EVR_COEF_W-1:0] cfg_alpha_i;
  input wire [EVR_COEF_W-1:0] cfg_kaw_i;
  input wire [EVR_LIMIT_W-1:0] cfg_imax_i;
  input wire [EVR_LIMIT_W-1:0] cfg_imin_i;
  input wire [EVR_CMD_W-1:0] cfg_umax_i;
  input wire [EVR_CMD_W-1:0] cfg_umin_i;
  input wire [EVR_LIMIT_W-1:0] cfg_integ_start_i;
  input wire [EVR_VIN_W-1:0] cfg_vin_nom_i;
  input wire cfg_ff_en_i;
  input wire [EVR_DUTY_W-1:0] cfg_dmin_i;
  input wire [EVR_DUTY_W-1:0] cfg_dmax_i;
  input wire [EVR_COEF_W-1:0] cfg_next_kp_i;
  input wire [EVR_LIMIT_W-1:0] cfg_next_imax_i;
  input wire [EVR_LIMIT_W-1:0] cfg_next_imin_i;
  output wire [EVR_DUTY_W-1:0] pid_duty_s6_o;
  output wire pid_vld_s6_o;
  output wire [EVR_INTEG_W-1:0] pid_integ_o;
  output wire [EVR_DSTATE_W-1:0] pid_dstate_o;
  output wire [EVR_SATERR_W-1:0] pid_saterr_o;
  output wire [EVR_GUARD_WORD_W-1:0] pid_guard_o;
  output wire pid_state_err_o;

  evr_pid u_pid (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .err_s0_i(err_s0_i),
      .run_i(run_i),
      .vin_i(vin_i),
      .regulate_i(regulate_i),
      .cfg_dvid_slew_i(cfg_dvid_slew_i),
      .ref_value_i(ref_value_i),
      .cfg_vid_i(cfg_vid_i),
      .tre_active_i(tre_active_i),
      .tre_handback_i(tre_handback_i),
      .tre_preset_i(tre_preset_i),
      .rpr_rollback_i(rpr_rollback_i),
      .rpr_rollback_integ_i(rpr_rollback_integ_i),
      .rpr_rollback_dstate_i(rpr_rollback_dstate_i),
      .rpr_rollback_err_i(rpr_rollback_err_i),
      .rpr_rollback_guard_i(rpr_rollback_guard_i),
      .regs_recompute_i(regs_recompute_i),
      .cfg_kp_i(cfg_kp_i),
      .cfg_ki_i(cfg_ki_i),
      .cfg_kd_i(cfg_kd_i),
      .cfg_alpha_i(cfg_alpha_i),
      .cfg_kaw_i(cfg_kaw_i),
      .cfg_imax_i(cfg_imax_i),
      .cfg_imin_i(cfg_imin_i),
      .cfg_umax_i(cfg_umax_i),
      .cfg_umin_i(cfg_umin_i),
      .cfg_integ_start_i(cfg_integ_start_i),
      .cfg_vin_nom_i(cfg_vin_nom_i),
      .cfg_ff_en_i(cfg_ff_en_i),
      .cfg_dmin_i(cfg_dmin_i),
      .cfg_dmax_i(cfg_dmax_i),
      .cfg_next_kp_i(cfg_next_kp_i),
      .cfg_next_imax_i(cfg_next_imax_i),
      .cfg_next_imin_i(cfg_next_imin_i),
      .pid_duty_s6_o(pid_duty_s6_o),
      .pid_vld_s6_o(pid_vld_s6_o),
      .pid_integ_o(pid_integ_o),
      .pid_dstate_o(pid_dstate_o),
      .pid_saterr_o(pid_saterr_o),
      .pid_guard_o(pid_guard_o),
      .pid_state_err_o(pid_state_err_o)
  );

  // deposits break the invariants that the bound checker asserts, so the
  // checker is turned off and the test judges the state check instead
  initial $assertoff(0, u_pid);

endmodule
