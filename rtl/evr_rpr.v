module evr_rpr (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    adc_err_code_i,
    err_s0_i,
    adc_vin_code_i,
    vin_vld_i,
    run_i,
    regulate_i,
    ref_value_i,
    cfg_vid_i,
    cfg_dvid_slew_i,
    pid_duty_s6_i,
    pid_vld_s6_i,
    pid_integ_i,
    pid_dstate_i,
    pid_guard_i,
    cfg_skp_lo_i,
    cfg_skp_up_i,
    cfg_ski_lo_i,
    cfg_ski_up_i,
    cfg_skd_lo_i,
    cfg_skd_up_i,
    cfg_salpha_lo_i,
    cfg_salpha_up_i,
    cfg_skaw_lo_i,
    cfg_skaw_up_i,
    cfg_imax_i,
    cfg_imin_i,
    cfg_umax_i,
    cfg_umin_i,
    cfg_integ_start_i,
    cfg_vin_nom_i,
    cfg_ff_en_i,
    cfg_dmin_i,
    cfg_dmax_i,
    cfg_rpr_guard_i,
    cfg_rpr_width_i,
    cfg_rpr_fine_i,
    cfg_rpr_reject_i,
    cfg_rpr_relock_i,
    cfg_rpr_en_i,
    regs_recompute_i,
    cfg_next_skp_lo_i,
    cfg_next_skp_up_i,
    cfg_next_imax_i,
    cfg_next_imin_i,
    regs_commit_i,
    tre_active_i,
    tre_handback_i,
    tre_preset_i,
    pid_state_err_i,
    rpr_duty_s7_o,
    rpr_vld_s7_o,
    rpr_rollback_o,
    rpr_rollback_integ_o,
    rpr_rollback_dstate_o,
    rpr_rollback_err_o,
    rpr_rollback_guard_o,
    rpr_lock_o,
    rpr_violation_o,
    rpr_reject_o,
    rpr_rollback_evt_o,
    rpr_lock_evt_o,
    rpr_stop_o,
    rpr_err_lo_o,
    rpr_err_up_o,
    rpr_tmr_err_o
);

  `include "evr_formats.vh"

  localparam integer SDSTATE_W = EVR_SINTEG_W - 1;
  localparam integer P_W = EVR_SCOEF_W + EVR_ERR_W + 2;
  localparam integer GUARD_W = 16;
  localparam integer FINE_W = 8;
  localparam integer REJECT_W = 8;
  localparam integer RELOCK_W = 12;

  localparam [EVR_FF_W-1:0] FF_ONE = EVR_FF_ONE[EVR_FF_W-1:0];
  localparam integer WPROD_W = GUARD_W + EVR_FF_W;
  localparam integer LIMIT_W = WPROD_W - EVR_FF_FRAC;
  localparam integer FACTOR_HALF_W = EVR_FF_W / 2;
  localparam integer WHALF_W = GUARD_W + FACTOR_HALF_W;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire upd_s0_i;
  input wire [EVR_ERR_W-1:0] adc_err_code_i;
  input wire [EVR_ERR_W-1:0] err_s0_i;
  input wire [EVR_VIN_W-1:0] adc_vin_code_i;
  input wire vin_vld_i;
  input wire run_i;
  input wire regulate_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_DAC_W-1:0] cfg_vid_i;
  input wire [EVR_SLEW_W-1:0] cfg_dvid_slew_i;
  input wire [EVR_DUTY_W-1:0] pid_duty_s6_i;
  input wire pid_vld_s6_i;
  input wire [EVR_INTEG_W-1:0] pid_integ_i;
  input wire [EVR_DSTATE_W-1:0] pid_dstate_i;
  input wire [EVR_GUARD_WORD_W-1:0] pid_guard_i;
  input wire [EVR_SCOEF_W-1:0] cfg_skp_lo_i;
  input wire [EVR_SCOEF_W-1:0] cfg_skp_up_i;
  input wire [EVR_SCOEF_W-1:0] cfg_ski_lo_i;
  input wire [EVR_SCOEF_W-1:0] cfg_ski_up_i;
  input wire [EVR_SCOEF_W-1:0] cfg_skd_lo_i;
  input wire [EVR_SCOEF_W-1:0] cfg_skd_up_i;
  input wire [EVR_SCOEF_W-1:0] cfg_salpha_lo_i;
  input wire [EVR_SCOEF_W-1:0] cfg_salpha_up_i;
  input wire [EVR_SCOEF_W-1:0] cfg_skaw_lo_i;
  input wire [EVR_SCOEF_W-1:0] cfg_skaw_up_i;
  input wire [EVR_LIMIT_W-1:0] cfg_imax_i;
  input wire [EVR_LIMIT_W-1:0] cfg_imin_i;
  input wire [EVR_CMD_W-1:0] cfg_umax_i;
  input wire [EVR_CMD_W-1:0] cfg_umin_i;
  input wire [EVR_LIMIT_W-1:0] cfg_integ_start_i;
  input wire [EVR_VIN_W-1:0] cfg_vin_nom_i;
  input wire cfg_ff_en_i;
  input wire [EVR_DUTY_W-1:0] cfg_dmin_i;
  input wire [EVR_DUTY_W-1:0] cfg_dmax_i;
  input wire [GUARD_W-1:0] cfg_rpr_guard_i;
  input wire [GUARD_W-1:0] cfg_rpr_width_i;
  input wire [FINE_W-1:0] cfg_rpr_fine_i;
  input wire [REJECT_W-1:0] cfg_rpr_reject_i;
  input wire [RELOCK_W-1:0] cfg_rpr_relock_i;
  input wire cfg_rpr_en_i;
  input wire regs_recompute_i;
  input wire [EVR_SCOEF_W-1:0] cfg_next_skp_lo_i;
  input wire [EVR_SCOEF_W-1:0] cfg_next_skp_up_i;
  input wire [EVR_LIMIT_W-1:0] cfg_next_imax_i;
  input wire [EVR_LIMIT_W-1:0] cfg_next_imin_i;
  input wire regs_commit_i;
  input wire tre_active_i;
  input wire tre_handback_i;
  input wire [EVR_INTEG_W-1:0] tre_preset_i;
  input wire pid_state_err_i;
  output wire [EVR_DUTY_W-1:0] rpr_duty_s7_o;
  output wire rpr_vld_s7_o;
  output wire rpr_rollback_o;
  output wire [EVR_INTEG_W-1:0] rpr_rollback_integ_o;
  output wire [EVR_DSTATE_W-1:0] rpr_rollback_dstate_o;
  output wire [EVR_ERR_W-1:0] rpr_rollback_err_o;
  output wire [EVR_GUARD_WORD_W-1:0] rpr_rollback_guard_o;
  output wire rpr_lock_o;
  output wire rpr_violation_o;
  output wire rpr_reject_o;
  output wire rpr_rollback_evt_o;
  output wire rpr_lock_evt_o;
  output wire rpr_stop_o;
  output wire [EVR_ERR_W-1:0] rpr_err_lo_o;
  output wire [EVR_ERR_W-1:0] rpr_err_up_o;
  output wire rpr_tmr_err_o;

  // pipeline strobes
  reg vld_s1;
  reg vld_s2;
  reg vld_s3;
  reg vld_s4;
  reg vld_s5;
  reg vld_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
      vld_s2 <= 1'b0;
      vld_s3 <= 1'b0;
      vld_s4 <= 1'b0;
      vld_s5 <= 1'b0;
      vld_s6 <= 1'b0;
    end else begin
      vld_s1 <= upd_s0_i;
      vld_s2 <= vld_s1;
      vld_s3 <= vld_s2;
      vld_s4 <= vld_s3;
      vld_s5 <= vld_s4;
      vld_s6 <= vld_s5;
    end
  end

  // integrator writers, first that applies wins; a hold still takes the base
  reg  recompute_s3;

  wire take_rollback = run_i && rpr_rollback_o;
  wire take_preset = run_i && !rpr_rollback_o && tre_handback_i;
  wire take_recompute = run_i && !rpr_rollback_o && !tre_handback_i && recompute_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recompute_s3 <= 1'b0;
    end else if (vld_s2) begin
      recompute_s3 <= regs_recompute_i;
    end
  end

  // width limit, scaled like the pair but never below the field, because the
  // guard and the rounding steps do not shrink with f. It takes the smaller
  // channel factor, so that an upset in one channel's vin only narrows it.
  // The product is taken in two halves of the factor and added at edge 5,
  // because the whole multiply with its floor missed the clock.
  wire [EVR_FF_W-1:0] lo_factor;
  wire [EVR_FF_W-1:0] up_factor;
  reg [EVR_FF_W-1:0] factor_s3;
  reg [WHALF_W-1:0] width_hi_s4;
  reg [WHALF_W-1:0] width_lo_s4;
  reg width_scaled_s4;
  reg [LIMIT_W-1:0] width_limit_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_s3 <= FF_ONE;
    end else if (vld_s2) begin
      factor_s3 <= (up_factor < lo_factor) ? up_factor : lo_factor;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_hi_s4 <= {WHALF_W{1'b0}};
      width_lo_s4 <= {WHALF_W{1'b0}};
      width_scaled_s4 <= 1'b0;
    end else if (vld_s3) begin
      width_hi_s4 <= cfg_rpr_width_i * factor_s3[EVR_FF_W-1:FACTOR_HALF_W];
      width_lo_s4 <= cfg_rpr_width_i * factor_s3[FACTOR_HALF_W-1:0];
      width_scaled_s4 <= |factor_s3[EVR_FF_W-1:EVR_FF_FRAC];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WPROD_W-1:0] width_prod = {width_hi_s4, {FACTOR_HALF_W{1'b0}}} +
      {{FACTOR_HALF_W{1'b0}}, width_lo_s4};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_limit_s5 <= {LIMIT_W{1'b0}};
    end else if (vld_s4) begin
      if (width_scaled_s4) begin
        width_limit_s5 <= width_prod[WPROD_W-1:EVR_FF_FRAC];
      end else begin
        width_limit_s5 <= {{(LIMIT_W - GUARD_W) {1'b0}}, cfg_rpr_width_i};
      end
    end
  end

  // channels
  wire [EVR_SINTEG_W-1:0] lo_integ;
  wire [EVR_SINTEG_W-1:0] up_integ;
  wire [SDSTATE_W-1:0] lo_dstate;
  wire [SDSTATE_W-1:0] up_dstate;
  wire [EVR_SATERR_W-1:0] lo_saterr;
  wire [EVR_SATERR_W-1:0] up_saterr;
  wire [EVR_ERR_W-1:0] lo_ep;
  wire [EVR_ERR_W-1:0] up_ep;
  wire [EVR_ERR_W-1:0] lo_err_kd;
  wire [EVR_ERR_W-1:0] up_err_kd;
  wire [EVR_VIN_W-1:0] lo_vin;
  wire [EVR_VIN_W-1:0] up_vin;
  wire lo_run;
  wire up_run;
  wire lo_hold;
  wire up_hold;
  wire lo_mark;
  wire up_mark;
  wire [EVR_SINTEG_W-1:0] lo_recomp;
  wire [EVR_SINTEG_W-1:0] up_recomp;
  wire [P_W-1:0] lo_p;
  wire [P_W-1:0] up_p;
  wire [EVR_DUTY_W-1:0] lo_duty;
  wire [EVR_DUTY_W-1:0] up_duty;
  wire anchor_main;
  wire anchor_copy_lo;
  wire anchor_copy_up;
  wire lo_held;
  wire up_held;
  wire lo_state_out;
  wire up_state_out;
  wire lo_state_far;
  wire up_state_far;
  wire [SDSTATE_W-1:0] rollback_dmid;
  wire [EVR_SINTEG_W-1:0] rollback_base = rpr_rollback_integ_o[EVR_INTEG_W-1:EVR_ACC_FRAC];

  // previous error of a rollback, by majority like the ep of a re-anchor
  wire [EVR_ERR_W-1:0] rollback_err = (lo_ep & up_ep) | (lo_ep & err_s0_i) | (up_ep & err_s0_i);

  // both channel guard words take the main's at every edge 8 outside lock,
  // whatever the vote, so a channel word that differs never outlives the
  // update that reads it
  wire anchor_guard = rpr_vld_s7_o && !rpr_lock_o;

  // guard state of a rollback, by majority of the main's and both channels'
  wire [EVR_GUARD_WORD_W-1:0] lo_guard;
  wire [EVR_GUARD_WORD_W-1:0] up_guard;
  wire [EVR_GUARD_WORD_W-1:0] rollback_guard = (lo_guard & up_guard) | (lo_guard & pid_guard_i) |
      (up_guard & pid_guard_i);

  // Each channel is kept as its own instance, because many registers of the
  // two channels load equal values, and joined they would move both bounds
  // together on one upset.
  (* keep_hierarchy = "yes" *)
  evr_rpr_chan #(
      .UPPER(0)
  ) u_lower (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .vld_s1_i(vld_s1),
      .vld_s2_i(vld_s2),
      .vld_s3_i(vld_s3),
      .vld_s4_i(vld_s4),
      .vld_s5_i(vld_s5),
      .vld_s6_i(vld_s6),
      .adc_err_code_i(adc_err_code_i),
      .adc_vin_code_i(adc_vin_code_i),
      .vin_vld_i(vin_vld_i),
      .main_err_s0_i(err_s0_i),
      .run_i(run_i),
      .regulate_i(regulate_i),
      .ref_value_i(ref_value_i),
      .cfg_vid_i(cfg_vid_i),
      .cfg_dvid_slew_i(cfg_dvid_slew_i),
      .handback_i(tre_handback_i),
      .tre_active_i(tre_active_i),
      .take_rollback_i(take_rollback),
      .take_preset_i(take_preset),
      .take_recompute_i(take_recompute),
      .rollback_base_i(rollback_base),
      .rollback_dstate_i(rollback_dmid),
      .rollback_guard_i(rpr_rollback_guard_o),
      .preset_i(tre_preset_i),
      .cfg_skp_lo_i(cfg_skp_lo_i),
      .cfg_skp_up_i(cfg_skp_up_i),
      .cfg_ski_lo_i(cfg_ski_lo_i),
      .cfg_ski_up_i(cfg_ski_up_i),
      .cfg_skd_lo_i(cfg_skd_lo_i),
      .cfg_skd_up_i(cfg_skd_up_i),
      .cfg_salpha_lo_i(cfg_salpha_lo_i),
      .cfg_salpha_up_i(cfg_salpha_up_i),
      .cfg_skaw_lo_i(cfg_skaw_lo_i),
      .cfg_skaw_up_i(cfg_skaw_up_i),
      .cfg_imax_i(cfg_imax_i),
      .cfg_imin_i(cfg_imin_i),
      .cfg_umax_i(cfg_umax_i),
      .cfg_umin_i(cfg_umin_i),
      .cfg_integ_start_i(cfg_integ_start_i),
      .cfg_dmin_i(cfg_dmin_i),
      .cfg_dmax_i(cfg_dmax_i),
      .cfg_next_skp_lo_i(cfg_next_skp_lo_i),
      .cfg_next_skp_up_i(cfg_next_skp_up_i),
      .cfg_next_imax_i(cfg_next_imax_i),
      .cfg_next_imin_i(cfg_next_imin_i),
      .cfg_rpr_guard_i(cfg_rpr_guard_i),
      .cfg_rpr_fine_i(cfg_rpr_fine_i),
      .cfg_vin_nom_i(cfg_vin_nom_i),
      .cfg_ff_en_i(cfg_ff_en_i),
      .other_p_i(up_p),
      .other_integ_i(up_integ),
      .other_dstate_i(up_dstate),
      .other_saterr_i(up_saterr),
      .other_ep_i(up_ep),
      .other_guard_i(up_guard),
      .pid_integ_i(pid_integ_i),
      .pid_dstate_i(pid_dstate_i),
      .pid_guard_i(pid_guard_i),
      .other_recomp_i(up_recomp),
      .anchor_main_i(anchor_main),
      .anchor_copy_i(anchor_copy_lo),
      .anchor_guard_i(anchor_guard),
      .integ_o(lo_integ),
      .dstate_o(lo_dstate),
      .saterr_o(lo_saterr),
      .ep_o(lo_ep),
      .err_s0_o(rpr_err_lo_o),
      .err_kd_s0_o(lo_err_kd),
      .vin_s0_o(lo_vin),
      .run_s0_o(lo_run),
      .hold_s0_o(lo_hold),
      .mark_o(lo_mark),
      .p_o(lo_p),
      .recomp_o(lo_recomp),
      .duty_o(lo_duty),
      .held_o(lo_held),
      .state_out_o(lo_state_out),
      .state_far_o(lo_state_far),
      .guard_o(lo_guard),
      .factor_o(lo_factor)
  );

  (* keep_hierarchy = "yes" *)
  evr_rpr_chan #(
      .UPPER(1)
  ) u_upper (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .vld_s1_i(vld_s1),
      .vld_s2_i(vld_s2),
      .vld_s3_i(vld_s3),
      .vld_s4_i(vld_s4),
      .vld_s5_i(vld_s5),
      .vld_s6_i(vld_s6),
      .adc_err_code_i(adc_err_code_i),
      .adc_vin_code_i(adc_vin_code_i),
      .vin_vld_i(vin_vld_i),
      .main_err_s0_i(err_s0_i),
      .run_i(run_i),
      .regulate_i(regulate_i),
      .ref_value_i(ref_value_i),
      .cfg_vid_i(cfg_vid_i),
      .cfg_dvid_slew_i(cfg_dvid_slew_i),
      .handback_i(tre_handback_i),
      .tre_active_i(tre_active_i),
      .take_rollback_i(take_rollback),
      .take_preset_i(take_preset),
      .take_recompute_i(take_recompute),
      .rollback_base_i(rollback_base),
      .rollback_dstate_i(rollback_dmid),
      .rollback_guard_i(rpr_rollback_guard_o),
      .preset_i(tre_preset_i),
      .cfg_skp_lo_i(cfg_skp_lo_i),
      .cfg_skp_up_i(cfg_skp_up_i),
      .cfg_ski_lo_i(cfg_ski_lo_i),
      .cfg_ski_up_i(cfg_ski_up_i),
      .cfg_skd_lo_i(cfg_skd_lo_i),
      .cfg_skd_up_i(cfg_skd_up_i),
      .cfg_salpha_lo_i(cfg_salpha_lo_i),
      .cfg_salpha_up_i(cfg_salpha_up_i),
      .cfg_skaw_lo_i(cfg_skaw_lo_i),
      .cfg_skaw_up_i(cfg_skaw_up_i),
      .cfg_imax_i(cfg_imax_i),
      .cfg_imin_i(cfg_imin_i),
      .cfg_umax_i(cfg_umax_i),
      .cfg_umin_i(cfg_umin_i),
      .cfg_integ_start_i(cfg_integ_start_i),
      .cfg_dmin_i(cfg_dmin_i),
      .cfg_dmax_i(cfg_dmax_i),
      .cfg_next_skp_lo_i(cfg_next_skp_lo_i),
      .cfg_next_skp_up_i(cfg_next_skp_up_i),
      .cfg_next_imax_i(cfg_next_imax_i),
      .cfg_next_imin_i(cfg_next_imin_i),
      .cfg_rpr_guard_i(cfg_rpr_guard_i),
      .cfg_rpr_fine_i(cfg_rpr_fine_i),
      .cfg_vin_nom_i(cfg_vin_nom_i),
      .cfg_ff_en_i(cfg_ff_en_i),
      .other_p_i(lo_p),
      .other_integ_i(lo_integ),
      .other_dstate_i(lo_dstate),
      .other_saterr_i(lo_saterr),
      .other_ep_i(lo_ep),
      .other_guard_i(lo_guard),
      .pid_integ_i(pid_integ_i),
      .pid_dstate_i(pid_dstate_i),
      .pid_guard_i(pid_guard_i),
      .other_recomp_i(lo_recomp),
      .anchor_main_i(anchor_main),
      .anchor_copy_i(anchor_copy_up),
      .anchor_guard_i(anchor_guard),
      .integ_o(up_integ),
      .dstate_o(up_dstate),
      .saterr_o(up_saterr),
      .ep_o(up_ep),
      .err_s0_o(rpr_err_up_o),
      .err_kd_s0_o(up_err_kd),
      .vin_s0_o(up_vin),
      .run_s0_o(up_run),
      .hold_s0_o(up_hold),
      .mark_o(up_mark),
      .p_o(up_p),
      .recomp_o(up_recomp),
      .duty_o(up_duty),
      .held_o(up_held),
      .state_out_o(up_state_out),
      .state_far_o(up_state_far),
      .guard_o(up_guard),
      .factor_o(up_factor)
  );

  // copies of the converter codes, the loop flags and the guard mark,
  // compared between the channels at the edges that read them. A difference
  // rejects the pair of the update whose arithmetic read it, the next one for
  // the vin code.
  reg copies_differ;
  reg vin_differ_s1;
  wire codes_differ = (rpr_err_lo_o != rpr_err_up_o) || (lo_err_kd != up_err_kd);
  wire flags_differ = (lo_run != up_run) || (lo_hold != up_hold);
  wire marks_differ = vld_s1 && (lo_mark != up_mark);
  wire flags_read = vld_s1 || vld_s2 || vld_s3 || vld_s4 || vld_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copies_differ <= 1'b0;
      vin_differ_s1 <= 1'b0;
    end else begin
      if (upd_i) begin
        copies_differ <= vin_differ_s1;
      end else if (upd_s0_i) begin
        copies_differ <= copies_differ || codes_differ || flags_differ;
      end else if (flags_read) begin
        copies_differ <= copies_differ || flags_differ || marks_differ;
      end
      if (upd_s0_i) begin
        vin_differ_s1 <= lo_vin != up_vin;
      end
    end
  end

  // bounds and vote
  evr_rpr_vote u_vote (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .vld_s5_i(vld_s5),
      .pid_duty_s6_i(pid_duty_s6_i),
      .pid_vld_s6_i(pid_vld_s6_i),
      .regs_commit_i(regs_commit_i),
      .duty_lo_i(lo_duty),
      .duty_up_i(up_duty),
      .integ_lo_i(lo_integ),
      .integ_up_i(up_integ),
      .dstate_lo_i(lo_dstate),
      .dstate_up_i(up_dstate),
      .rollback_err_i(rollback_err),
      .rollback_guard_i(rollback_guard),
      .recomp_lo_i(lo_recomp),
      .recomp_up_i(up_recomp),
      .recompute_i(recompute_s3),
      .held_lo_i(lo_held),
      .held_up_i(up_held),
      .state_out_lo_i(lo_state_out),
      .state_out_up_i(up_state_out),
      .state_far_lo_i(lo_state_far),
      .state_far_up_i(up_state_far),
      .copies_differ_i(copies_differ),
      .pid_state_err_i(pid_state_err_i),
      .cfg_rpr_guard_i(cfg_rpr_guard_i),
      .width_limit_i(width_limit_s5),
      .cfg_rpr_fine_i(cfg_rpr_fine_i),
      .cfg_rpr_reject_i(cfg_rpr_reject_i),
      .cfg_rpr_relock_i(cfg_rpr_relock_i),
      .cfg_rpr_en_i(cfg_rpr_en_i),
      .rpr_duty_s7_o(rpr_duty_s7_o),
      .rpr_vld_s7_o(rpr_vld_s7_o),
      .rpr_rollback_o(rpr_rollback_o),
      .rpr_rollback_integ_o(rpr_rollback_integ_o),
      .rpr_rollback_dstate_o(rpr_rollback_dstate_o),
      .rpr_rollback_err_o(rpr_rollback_err_o),
      .rpr_rollback_guard_o(rpr_rollback_guard_o),
      .rollback_dmid_o(rollback_dmid),
      .rpr_lock_o(rpr_lock_o),
      .rpr_violation_o(rpr_violation_o),
      .rpr_reject_o(rpr_reject_o),
      .rpr_rollback_evt_o(rpr_rollback_evt_o),
      .rpr_lock_evt_o(rpr_lock_evt_o),
      .rpr_stop_o(rpr_stop_o),
      .rpr_tmr_err_o(rpr_tmr_err_o),
      .anchor_main_o(anchor_main),
      .anchor_copy_lo_o(anchor_copy_lo),
      .anchor_copy_up_o(anchor_copy_up)
  );

endmodule
