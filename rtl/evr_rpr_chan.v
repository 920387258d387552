module evr_rpr_chan #(
    parameter integer UPPER = 0
) (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    vld_s1_i,
    vld_s2_i,
    vld_s3_i,
    vld_s4_i,
    vld_s5_i,
    vld_s6_i,
    adc_err_code_i,
    adc_vin_code_i,
    vin_vld_i,
    main_err_s0_i,
    run_i,
    regulate_i,
    cfg_dvid_slew_i,
    ref_value_i,
    cfg_vid_i,
    handback_i,
    tre_active_i,
    take_rollback_i,
    take_preset_i,
    take_recompute_i,
    rollback_base_i,
    rollback_dstate_i,
    rollback_guard_i,
    preset_i,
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
    cfg_dmin_i,
    cfg_dmax_i,
    cfg_next_skp_lo_i,
    cfg_next_skp_up_i,
    cfg_next_imax_i,
    cfg_next_imin_i,
    cfg_rpr_guard_i,
    cfg_rpr_fine_i,
    cfg_vin_nom_i,
    cfg_ff_en_i,
    other_p_i,
    other_integ_i,
    other_dstate_i,
    other_saterr_i,
    other_ep_i,
    other_guard_i,
    pid_integ_i,
    pid_dstate_i,
    pid_guard_i,
    other_recomp_i,
    anchor_main_i,
    anchor_copy_i,
    anchor_guard_i,
    integ_o,
    dstate_o,
    saterr_o,
    ep_o,
    err_s0_o,
    err_kd_s0_o,
    vin_s0_o,
    run_s0_o,
    hold_s0_o,
    mark_o,
    p_o,
    recomp_o,
    duty_o,
    held_o,
    state_out_o,
    state_far_o,
    guard_o,
    factor_o
);

  `include "evr_formats.vh"

  // shadow widths and the binary points left after the dropped coefficient bits
  localparam integer SDSTATE_W = EVR_SINTEG_W - 1;
  localparam integer COEF_DROP = EVR_COEF_W - EVR_SCOEF_W;
  localparam integer P_SHIFT = COEF_DROP - EVR_KP_FRAC;

  // products
  localparam integer KE_W = EVR_SCOEF_W + EVR_ERR_W;
  localparam integer P_W = KE_W + P_SHIFT;

  // sums, each wide enough not to wrap before its clamp
  localparam integer UROOM_W = P_W + 3;
  localparam integer FF_PIECE_W = 5;
  localparam integer FF_TOP_W = EVR_FF_W - 2 * FF_PIECE_W;
  localparam integer DPIECE_W = EVR_CMD_W + FF_PIECE_W;
  localparam integer DTOP_W = EVR_CMD_W + FF_TOP_W;
  localparam integer DPROD_W = EVR_CMD_W + EVR_FF_W + 1;
  localparam integer GUARD_W = 16;
  localparam integer FINE_W = 8;

  localparam [DPROD_W-1:0] DUTY_ROUND = (UPPER != 0) ? ((1 << EVR_FF_FRAC) - 1) : 0;
  localparam UP = (UPPER != 0);

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire upd_s0_i;
  input wire vld_s1_i;
  input wire vld_s2_i;
  input wire vld_s3_i;
  input wire vld_s4_i;
  input wire vld_s5_i;
  input wire vld_s6_i;
  input wire [EVR_ERR_W-1:0] adc_err_code_i;
  input wire [EVR_VIN_W-1:0] adc_vin_code_i;
  input wire vin_vld_i;
  input wire [EVR_ERR_W-1:0] main_err_s0_i;
  input wire run_i;
  input wire regulate_i;
  input wire [EVR_SLEW_W-1:0] cfg_dvid_slew_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_DAC_W-1:0] cfg_vid_i;
  input wire handback_i;
  input wire tre_active_i;
  input wire take_rollback_i;
  input wire take_preset_i;
  input wire take_recompute_i;
  input wire [EVR_SINTEG_W-1:0] rollback_base_i;
  input wire [SDSTATE_W-1:0] rollback_dstate_i;
  input wire [EVR_GUARD_WORD_W-1:0] rollback_guard_i;
  input wire [EVR_INTEG_W-1:0] preset_i;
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
  input wire [EVR_DUTY_W-1:0] cfg_dmin_i;
  input wire [EVR_DUTY_W-1:0] cfg_dmax_i;
  input wire [EVR_SCOEF_W-1:0] cfg_next_skp_lo_i;
  input wire [EVR_SCOEF_W-1:0] cfg_next_skp_up_i;
  input wire [EVR_LIMIT_W-1:0] cfg_next_imax_i;
  input wire [EVR_LIMIT_W-1:0] cfg_next_imin_i;
  input wire [GUARD_W-1:0] cfg_rpr_guard_i;
  input wire [FINE_W-1:0] cfg_rpr_fine_i;
  input wire [EVR_VIN_W-1:0] cfg_vin_nom_i;
  input wire cfg_ff_en_i;
  input wire [P_W-1:0] other_p_i;
  input wire [EVR_SINTEG_W-1:0] other_integ_i;
  input wire [SDSTATE_W-1:0] other_dstate_i;
  input wire [EVR_SATERR_W-1:0] other_saterr_i;
  input wire [EVR_ERR_W-1:0] other_ep_i;
  input wire [EVR_GUARD_WORD_W-1:0] other_guard_i;
  input wire [EVR_INTEG_W-1:0] pid_integ_i;
  input wire [EVR_DSTATE_W-1:0] pid_dstate_i;
  input wire [EVR_GUARD_WORD_W-1:0] pid_guard_i;
  input wire [EVR_SINTEG_W-1:0] other_recomp_i;
  input wire anchor_main_i;
  input wire anchor_copy_i;
  input wire anchor_guard_i;
  output wire [EVR_SINTEG_W-1:0] integ_o;
  output wire [SDSTATE_W-1:0] dstate_o;
  output wire [EVR_SATERR_W-1:0] saterr_o;
  output wire [EVR_ERR_W-1:0] ep_o;
  output wire [EVR_ERR_W-1:0] err_s0_o;
  output wire [EVR_ERR_W-1:0] err_kd_s0_o;
  output wire [EVR_VIN_W-1:0] vin_s0_o;
  output wire run_s0_o;
  output wire hold_s0_o;
  output wire mark_o;
  output wire [P_W-1:0] p_o;
  output wire [EVR_SINTEG_W-1:0] recomp_o;
  output reg [EVR_DUTY_W-1:0] duty_o;
  output reg held_o;
  output wire state_out_o;
  output wire state_far_o;
  output wire [EVR_GUARD_WORD_W-1:0] guard_o;
  output wire [EVR_FF_W-1:0] factor_o;

  // channel state
  reg signed [EVR_SINTEG_W-1:0] integ;
  reg signed [SDSTATE_W-1:0] dstate;
  reg signed [EVR_SATERR_W-1:0] saterr;
  reg signed [EVR_ERR_W-1:0] ep;
  reg signed [EVR_SINTEG_W-1:0] base;
  reg signed [EVR_SINTEG_W-1:0] recomp;

  // pipeline
  reg signed [KE_W-1:0] kp_e_s1;
  reg u_crossed_s1;
  reg signed [UROOM_W-1:0] proom_hi_s2;
  reg signed [UROOM_W-1:0] proom_lo_s2;
  reg signed [UROOM_W-1:0] mroom_hi_s2;
  reg signed [UROOM_W-1:0] mroom_lo_s2;
  reg [EVR_CMD_W-1:0] u_s3;
  reg [EVR_CMD_W-1:0] v_s3;
  reg signed [UROOM_W-1:0] vroom_hi_s3;
  reg signed [UROOM_W-1:0] vroom_lo_s3;
  reg signed [UROOM_W-1:0] uroom_hi_s3;
  reg signed [UROOM_W-1:0] uroom_lo_s3;
  reg signed [UROOM_W-1:0] mroom_hi_s3;
  reg signed [UROOM_W-1:0] mroom_lo_s3;
  reg signed [KE_W-1:0] kp_next_s3;
  reg signed [EVR_ERR_W-1:0] err_vote_s2;
  reg signed [KE_W-1:0] kp_vote_s3;
  reg signed [KE_W-1:0] kp_cross_s3;
  reg signed [UROOM_W-1:0] pvroom_hi_s4;
  reg signed [UROOM_W-1:0] pvroom_lo_s4;
  reg signed [UROOM_W-1:0] mvroom_hi_s4;
  reg signed [UROOM_W-1:0] mvroom_lo_s4;
  reg [EVR_FF_W-1:0] factor_s3;
  reg [DTOP_W-1:0] duty_hi_s4;
  reg [DPIECE_W-1:0] duty_mid_s4;
  reg [DPIECE_W-1:0] duty_lo_s4;
  reg held_u_s4;

  // integrator and derivative step
  wire signed [EVR_SINTEG_W-1:0] integ_next;
  wire signed [SDSTATE_W-1:0] dstate_next;

  // recompute and re-anchor values
  wire signed [EVR_SINTEG_W-1:0] recomp_next;
  wire signed [EVR_SINTEG_W-1:0] anchor_integ_s4;
  wire signed [SDSTATE_W-1:0] anchor_dstate_s4;
  wire signed [EVR_SATERR_W-1:0] anchor_saterr_s6;
  wire signed [EVR_ERR_W-1:0] anchor_ep_s6;
  wire signed [EVR_SINTEG_W-1:0] anchor_recomp_s7;
  wire [EVR_GUARD_WORD_W-1:0] anchor_guard_s4;

  // full-width sums of which only the sign or a slice is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DPROD_W:0] duty_sum;
  wire signed [DPROD_W:0] duty_above;
  wire signed [DPROD_W:0] duty_below;
  /* verilator lint_on UNUSEDSIGNAL */

  // coefficient word by the sign of its operand: the lower channel takes the
  // lower word for an operand of 0 or more, the upper channel the upper word
  function [EVR_SCOEF_W-1:0] pick;
    input [EVR_SCOEF_W-1:0] word_lo;
    input [EVR_SCOEF_W-1:0] word_up;
    input operand_neg;
    begin
      pick = (operand_neg ^ UP) ? word_up : word_lo;
    end
  endfunction

  // the word that the other channel picks for the same operand
  function [EVR_SCOEF_W-1:0] pick_other;
    input [EVR_SCOEF_W-1:0] word_lo;
    input [EVR_SCOEF_W-1:0] word_up;
    input operand_neg;
    begin
      pick_other = (operand_neg ^ UP) ? word_lo : word_up;
    end
  endfunction

  // converter codes and loop flags, captured apart from the main's. The vin
  // code is registered in every clock and taken one clock after evr_adc_if
  // takes it, which still lands before the edge 1 that reads it.
  reg [EVR_ERR_W-1:0] err_s0;
  reg [EVR_ERR_W-1:0] err_kd_s0;
  reg [EVR_VIN_W-1:0] vin_code;
  reg [EVR_VIN_W-1:0] vin_s0;
  reg run_s0;
  reg hold_s0;

  // A second capture feeds the two kd products, to halve the fan-out of the
  // code into the edge-1 multiplies. It resets to all ones so that synthesis
  // does not join it with err_s0, and every edge 0 loads it before a product
  // reads it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_s0 <= {EVR_ERR_W{1'b0}};
      err_kd_s0 <= {EVR_ERR_W{1'b1}};
      run_s0 <= 1'b0;
      hold_s0 <= 1'b0;
    end else if (upd_i) begin
      err_s0 <= adc_err_code_i;
      err_kd_s0 <= adc_err_code_i;
      run_s0 <= run_i;
      hold_s0 <= tre_active_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vin_code <= {EVR_VIN_W{1'b0}};
      vin_s0   <= {EVR_VIN_W{1'b0}};
    end else begin
      vin_code <= adc_vin_code_i;
      if (vin_vld_i) begin
        vin_s0 <= vin_code;
      end
    end
  end

  // feed-forward factor of this channel
  evr_rpr_ff u_ff (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .vld_s1_i(vld_s1_i),
      .vld_s2_i(vld_s2_i),
      .vin_i(vin_s0),
      .cfg_vin_nom_i(cfg_vin_nom_i),
      .cfg_ff_en_i(cfg_ff_en_i),
      .factor_o(factor_o)
  );

  // edge 0: integrator base
  wire signed [EVR_SINTEG_W-1:0] preset_floor = preset_i[EVR_INTEG_W-1:EVR_ACC_FRAC];
  wire preset_frac = |preset_i[EVR_ACC_FRAC-1:0];
  wire preset_top = (preset_floor == {1'b0, {(EVR_SINTEG_W - 1) {1'b1}}});
  wire signed [EVR_SINTEG_W-1:0] preset_base =
      (UP && preset_frac && !preset_top) ? preset_floor + 1'b1 : preset_floor;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base <= {EVR_SINTEG_W{1'b0}};
    end else if (upd_i) begin
      if (take_rollback_i) begin
        base <= rollback_base_i;
      end else if (take_preset_i) begin
        base <= preset_base;
      end else if (take_recompute_i) begin
        base <= recomp;
      end else begin
        base <= integ;
      end
    end
  end

  // edge 1: proportional product
  wire signed [  EVR_ERR_W-1:0] err = err_s0;
  wire signed [EVR_SCOEF_W-1:0] kp_word = pick(cfg_skp_lo_i, cfg_skp_up_i, err[EVR_ERR_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kp_e_s1 <= {KE_W{1'b0}};
      u_crossed_s1 <= 1'b0;
    end else if (upd_s0_i) begin
      kp_e_s1 <= kp_word * err;
      u_crossed_s1 <= cfg_umin_i > cfg_umax_i;
    end
  end

  // guard state: the main's at every edge 8 outside lock, the other
  // channel's on a re-anchor in lock, and the rollback word at edge 0
  wire guard_load = anchor_guard_i || anchor_copy_i || (upd_i && take_rollback_i);
  reg [EVR_GUARD_WORD_W-1:0] guard_load_word;
  always @(*) begin
    if (anchor_copy_i) begin
      guard_load_word = other_guard_i;
    end else if (anchor_guard_i) begin
      guard_load_word = anchor_guard_s4;
    end else begin
      guard_load_word = rollback_guard_i;
    end
  end

  // edges 1 and 2: windup guard, integrator and derivative step
  evr_rpr_step #(
      .UPPER(UPPER)
  ) u_step (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .regulate_i(regulate_i),
      .cfg_dvid_slew_i(cfg_dvid_slew_i),
      .ref_value_i(ref_value_i),
      .cfg_vid_i(cfg_vid_i),
      .handback_i(handback_i),
      .guard_load_i(guard_load),
      .guard_load_word_i(guard_load_word),
      .run_s0_i(run_s0),
      .hold_s0_i(hold_s0),
      .err_s0_i(err_s0),
      .err_kd_s0_i(err_kd_s0),
      .ep_i(ep),
      .base_i(base),
      .dstate_i(dstate),
      .saterr_i(saterr),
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
      .cfg_integ_start_i(cfg_integ_start_i),
      .mark_o(mark_o),
      .integ_next_o(integ_next),
      .dstate_next_o(dstate_next),
      .guard_o(guard_o)
  );

  // edge 2: room from p to each output limit, for this channel's sum and for
  // the mixed sum of the anti-windup, which takes p from the other channel
  wire signed [UROOM_W-1:0] p_term = {
    {(UROOM_W - KE_W - P_SHIFT) {kp_e_s1[KE_W-1]}}, kp_e_s1, {P_SHIFT{1'b0}}
  };
  wire signed [UROOM_W-1:0] p_other = {{(UROOM_W - P_W) {other_p_i[P_W-1]}}, other_p_i};
  wire signed [UROOM_W-1:0] umax_wide = {{(UROOM_W - EVR_CMD_W) {1'b0}}, cfg_umax_i};
  wire signed [UROOM_W-1:0] umin_wide = {{(UROOM_W - EVR_CMD_W) {1'b0}}, cfg_umin_i};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proom_hi_s2 <= {UROOM_W{1'b0}};
      proom_lo_s2 <= {UROOM_W{1'b0}};
      mroom_hi_s2 <= {UROOM_W{1'b0}};
      mroom_lo_s2 <= {UROOM_W{1'b0}};
    end else if (vld_s1_i) begin
      proom_hi_s2 <= umax_wide - p_term;
      proom_lo_s2 <= umin_wide - p_term;
      mroom_hi_s2 <= umax_wide - p_other;
      mroom_lo_s2 <= umin_wide - p_other;
    end
  end

  // edge 2: this channel's own majority error of the update. Every
  // proportional term of its recompute and re-anchor values, the other
  // channel's words included, is formed from it, so that neither an upset
  // capture nor an upset of one majority reaches both channels.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_vote_s2 <= {EVR_ERR_W{1'b0}};
    end else if (vld_s1_i) begin
      err_vote_s2 <= (ep & other_ep_i) | (ep & main_err_s0_i) | (other_ep_i & main_err_s0_i);
    end
  end

  // edge 3: u and its room to each output limit; recompute product; a copy of
  // the factor for each channel, to halve the fan-out into the duty multiply
  wire signed [UROOM_W-1:0] integ_u = {{(UROOM_W - EVR_SINTEG_W) {integ[EVR_SINTEG_W-1]}}, integ};
  wire signed [UROOM_W-1:0] dstate_u = {{(UROOM_W - SDSTATE_W) {dstate[SDSTATE_W-1]}}, dstate};

  // only the low bits of u reach the command, so it is formed at that width
  wire [EVR_CMD_W-1:0] u_sum = p_term[EVR_CMD_W-1:0] + integ[EVR_CMD_W-1:0] + dstate[EVR_CMD_W-1:0];
  wire [EVR_CMD_W-1:0] v_sum = p_term[EVR_CMD_W-1:0] + integ[EVR_CMD_W-1:0];
  wire signed [EVR_SCOEF_W-1:0] kp_next_word = pick_other(
      cfg_next_skp_lo_i, cfg_next_skp_up_i, err_vote_s2[EVR_ERR_W-1]
  );
  wire signed [EVR_SCOEF_W-1:0] kp_vote_word = pick(
      cfg_skp_lo_i, cfg_skp_up_i, err_vote_s2[EVR_ERR_W-1]
  );
  wire signed [EVR_SCOEF_W-1:0] kp_cross_word = pick_other(
      cfg_skp_lo_i, cfg_skp_up_i, err_vote_s2[EVR_ERR_W-1]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_s3 <= {EVR_CMD_W{1'b0}};
      v_s3 <= {EVR_CMD_W{1'b0}};
      vroom_hi_s3 <= {UROOM_W{1'b0}};
      vroom_lo_s3 <= {UROOM_W{1'b0}};
      uroom_hi_s3 <= {UROOM_W{1'b0}};
      uroom_lo_s3 <= {UROOM_W{1'b0}};
      mroom_hi_s3 <= {UROOM_W{1'b0}};
      mroom_lo_s3 <= {UROOM_W{1'b0}};
      kp_next_s3 <= {KE_W{1'b0}};
      kp_vote_s3 <= {KE_W{1'b0}};
      kp_cross_s3 <= {KE_W{1'b0}};
      factor_s3 <= {EVR_FF_W{1'b0}};
    end else if (vld_s2_i) begin
      u_s3 <= u_sum;
      v_s3 <= v_sum;
      vroom_hi_s3 <= proom_hi_s2 - integ_u;
      vroom_lo_s3 <= proom_lo_s2 - integ_u;
      uroom_hi_s3 <= proom_hi_s2 - integ_u - dstate_u;
      uroom_lo_s3 <= proom_lo_s2 - integ_u - dstate_u;
      mroom_hi_s3 <= mroom_hi_s2 - integ_u;
      mroom_lo_s3 <= mroom_lo_s2 - integ_u;
      kp_next_s3 <= kp_next_word * err_vote_s2;
      kp_vote_s3 <= kp_vote_word * err_vote_s2;
      kp_cross_s3 <= kp_cross_word * err_vote_s2;
      factor_s3 <= factor_o;
    end
  end

  assign p_o = p_term[P_W-1:0];
  wire [P_W-1:0] pnext_other = {kp_next_s3, {P_SHIFT{1'b0}}};

  // edge 4: room from the majority p to each output limit, with this
  // channel's word for the anchored recompute and with the other channel's
  // word for the anchored saturation error
  wire signed [UROOM_W-1:0] pvote_term = {
    {(UROOM_W - KE_W - P_SHIFT) {kp_vote_s3[KE_W-1]}}, kp_vote_s3, {P_SHIFT{1'b0}}
  };
  wire signed [UROOM_W-1:0] pvote_other = {
    {(UROOM_W - KE_W - P_SHIFT) {kp_cross_s3[KE_W-1]}}, kp_cross_s3, {P_SHIFT{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pvroom_hi_s4 <= {UROOM_W{1'b0}};
      pvroom_lo_s4 <= {UROOM_W{1'b0}};
      mvroom_hi_s4 <= {UROOM_W{1'b0}};
      mvroom_lo_s4 <= {UROOM_W{1'b0}};
    end else if (vld_s3_i) begin
      pvroom_hi_s4 <= umax_wide - pvote_term;
      pvroom_lo_s4 <= umin_wide - pvote_term;
      mvroom_hi_s4 <= umax_wide - pvote_other;
      mvroom_lo_s4 <= umin_wide - pvote_other;
    end
  end

  // edge 4: output clamp
  wire u_over = uroom_hi_s3[UROOM_W-1] || u_crossed_s1;
  wire u_under = !uroom_lo_s3[UROOM_W-1] && |uroom_lo_s3;

  reg [EVR_CMD_W-1:0] uc;
  always @(*) begin
    if (u_over) begin
      uc = cfg_umax_i;
    end else if (u_under) begin
      uc = cfg_umin_i;
    end else begin
      uc = u_s3;
    end
  end

  // edge 4: saturation error of the mixed sum, this channel's integrator with
  // the other channel's p, as the main's is formed from p + i. The integrator
  // update rises with its own integrator and falls with p, so this keeps the
  // pair in order where the other channel's whole sum would make the pair
  // part on every update
  wire m_over = mroom_hi_s3[UROOM_W-1] || u_crossed_s1;
  wire m_under = !mroom_lo_s3[UROOM_W-1] && |mroom_lo_s3;

  reg signed [UROOM_W-1:0] satroom;
  always @(*) begin
    if (m_over) begin
      satroom = mroom_hi_s3;
    end else if (m_under) begin
      satroom = mroom_lo_s3;
    end else begin
      satroom = {UROOM_W{1'b0}};
    end
  end

  wire satroom_fits = &satroom[UROOM_W-1:EVR_SATERR_W-1] | ~|satroom[UROOM_W-1:EVR_SATERR_W-1];

  reg [EVR_SATERR_W-1:0] sat_next;
  always @(*) begin
    if (!run_s0) begin
      sat_next = {EVR_SATERR_W{1'b0}};
    end else if (satroom_fits) begin
      sat_next = satroom[EVR_SATERR_W-1:0];
    end else begin
      sat_next = {satroom[UROOM_W-1], {(EVR_SATERR_W - 1) {~satroom[UROOM_W-1]}}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_u_s4   <= 1'b0;
      duty_hi_s4  <= {DTOP_W{1'b0}};
      duty_mid_s4 <= {DPIECE_W{1'b0}};
      duty_lo_s4  <= {DPIECE_W{1'b0}};
    end else if (vld_s3_i) begin
      held_u_s4   <= u_over || u_under;
      duty_hi_s4  <= uc * factor_s3[EVR_FF_W-1:2*FF_PIECE_W];
      duty_mid_s4 <= uc * factor_s3[2*FF_PIECE_W-1:FF_PIECE_W];
      duty_lo_s4  <= uc * factor_s3[FF_PIECE_W-1:0];
    end
  end

  // edge 5: channel command, rounded and clamped beside the sum
  wire signed [DPROD_W:0] duty_hi_term = {2'b00, duty_hi_s4, {(2 * FF_PIECE_W) {1'b0}}};
  wire signed [DPROD_W:0] duty_mid_term = {
    {(DPROD_W + 1 - DPIECE_W - FF_PIECE_W) {1'b0}}, duty_mid_s4, {FF_PIECE_W{1'b0}}
  };
  wire signed [DPROD_W:0] duty_lo_term = {{(DPROD_W + 1 - DPIECE_W) {1'b0}}, duty_lo_s4};
  wire signed [DPROD_W:0] duty_round = {1'b0, DUTY_ROUND};
  wire signed [DPROD_W:0] dmax_edge = {
    {(DPROD_W + 1 - EVR_DUTY_W - EVR_FF_FRAC) {1'b0}}, cfg_dmax_i, {EVR_FF_FRAC{1'b1}}
  };
  wire signed [DPROD_W:0] dmin_edge = {
    {(DPROD_W + 1 - EVR_DUTY_W - EVR_FF_FRAC) {1'b0}}, cfg_dmin_i, {EVR_FF_FRAC{1'b0}}
  };

  assign duty_sum   = duty_hi_term + duty_mid_term + duty_lo_term + duty_round;
  assign duty_above = dmax_edge - duty_hi_term - duty_mid_term - duty_lo_term - duty_round;
  assign duty_below = duty_hi_term + duty_mid_term + duty_lo_term + duty_round - dmin_edge;
  wire duty_crossed = cfg_dmin_i > cfg_dmax_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_o <= 1'b0;
    end else if (vld_s4_i) begin
      held_o <= held_u_s4 || duty_above[DPROD_W] || duty_below[DPROD_W] || duty_crossed;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_o <= {EVR_DUTY_W{1'b0}};
    end else if (vld_s4_i) begin
      if (duty_above[DPROD_W] || duty_crossed) begin
        duty_o <= cfg_dmax_i;
      end else if (duty_below[DPROD_W]) begin
        duty_o <= cfg_dmin_i;
      end else begin
        duty_o <= duty_sum[EVR_DUTY_W+EVR_FF_FRAC-1:EVR_FF_FRAC];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recomp <= {EVR_SINTEG_W{1'b0}};
    end else if (anchor_main_i) begin
      recomp <= anchor_recomp_s7;
    end else if (anchor_copy_i) begin
      recomp <= other_recomp_i;
    end else if (vld_s4_i) begin
      recomp <= recomp_next;
    end
  end

  // recompute value, re-anchor from the main, and the main state checked
  // against this channel
  evr_rpr_anchor #(
      .UPPER(UPPER)
  ) u_anchor (
      .clk(clk),
      .rst_n(rst_n),
      .vld_s3_i(vld_s3_i),
      .vld_s4_i(vld_s4_i),
      .vld_s5_i(vld_s5_i),
      .vld_s6_i(vld_s6_i),
      .run_s0_i(run_s0),
      .ep_i(ep),
      .other_ep_i(other_ep_i),
      .main_err_s0_i(main_err_s0_i),
      .integ_i(integ),
      .dstate_i(dstate),
      .pid_integ_i(pid_integ_i),
      .pid_dstate_i(pid_dstate_i),
      .pid_guard_i(pid_guard_i),
      .cfg_imax_i(cfg_imax_i),
      .cfg_imin_i(cfg_imin_i),
      .cfg_umax_i(cfg_umax_i),
      .cfg_umin_i(cfg_umin_i),
      .cfg_next_imax_i(cfg_next_imax_i),
      .cfg_next_imin_i(cfg_next_imin_i),
      .cfg_rpr_guard_i(cfg_rpr_guard_i),
      .cfg_rpr_fine_i(cfg_rpr_fine_i),
      .u_crossed_i(u_crossed_s1),
      .v_i(v_s3),
      .vroom_hi_i(vroom_hi_s3),
      .vroom_lo_i(vroom_lo_s3),
      .p_i(pvote_term[EVR_CMD_W-1:0]),
      .proom_hi_i(pvroom_hi_s4),
      .proom_lo_i(pvroom_lo_s4),
      .mroom_hi_i(mvroom_hi_s4),
      .mroom_lo_i(mvroom_lo_s4),
      .pnext_i(pnext_other),
      .state_out_o(state_out_o),
      .state_far_o(state_far_o),
      .recomp_next_o(recomp_next),
      .integ_o(anchor_integ_s4),
      .dstate_o(anchor_dstate_s4),
      .saterr_o(anchor_saterr_s6),
      .ep_o(anchor_ep_s6),
      .guard_o(anchor_guard_s4),
      .recomp_o(anchor_recomp_s7)
  );

  // state writers: re-anchor at edge 8, accumulate at edge 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ  <= {EVR_SINTEG_W{1'b0}};
      dstate <= {SDSTATE_W{1'b0}};
    end else if (anchor_main_i) begin
      integ  <= anchor_integ_s4;
      dstate <= anchor_dstate_s4;
    end else if (anchor_copy_i) begin
      integ  <= other_integ_i;
      dstate <= other_dstate_i;
    end else if (upd_i && take_rollback_i) begin
      dstate <= rollback_dstate_i;
    end else if (vld_s1_i) begin
      integ  <= integ_next;
      dstate <= dstate_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saterr <= {EVR_SATERR_W{1'b0}};
    end else if (anchor_main_i) begin
      saterr <= anchor_saterr_s6;
    end else if (anchor_copy_i) begin
      saterr <= other_saterr_i;
    end else if (vld_s3_i) begin
      saterr <= sat_next;
    end else if (upd_i && (take_rollback_i || take_preset_i || take_recompute_i)) begin
      saterr <= {EVR_SATERR_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep <= {EVR_ERR_W{1'b0}};
    end else if (anchor_main_i) begin
      ep <= anchor_ep_s6;
    end else if (anchor_copy_i) begin
      ep <= other_ep_i;
    end else if (upd_s0_i) begin
      ep <= err;
    end
  end

  assign integ_o  = integ;
  assign dstate_o = dstate;
  assign saterr_o = saterr;
  assign ep_o     = ep;
  assign err_s0_o = err_s0;
  assign err_kd_s0_o = err_kd_s0;
  assign vin_s0_o = vin_s0;
  assign run_s0_o = run_s0;
  assign hold_s0_o = hold_s0;
  assign recomp_o = recomp;

endmodule
