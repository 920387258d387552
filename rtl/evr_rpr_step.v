module evr_rpr_step #(
    parameter integer UPPER = 0
) (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    regulate_i,
    ref_value_i,
    cfg_vid_i,
    handback_i,
    run_s0_i,
    hold_s0_i,
    err_s0_i,
    err_kd_s0_i,
    ep_i,
    base_i,
    dstate_i,
    saterr_i,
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
    cfg_integ_start_i,
    mark_o,
    integ_next_o,
    dstate_next_o
);

  `include "evr_formats.vh"

  localparam integer GUARD_BAND_NEG = -EVR_GUARD_BAND;
  localparam signed [EVR_ERR_W-1:0] GUARD_BAND_HI = EVR_GUARD_BAND[EVR_ERR_W-1:0];
  localparam signed [EVR_ERR_W-1:0] GUARD_BAND_LO = GUARD_BAND_NEG[EVR_ERR_W-1:0];

  localparam integer SDSTATE_W = EVR_SINTEG_W - 1;
  localparam integer COEF_DROP = EVR_COEF_W - EVR_SCOEF_W;
  localparam integer D_SHIFT = COEF_DROP - EVR_KD_FRAC;
  localparam integer KI_SHIFT = EVR_KI_FRAC - COEF_DROP;
  localparam integer AW_SHIFT = EVR_KAW_FRAC - COEF_DROP;
  localparam integer ALPHA_SHIFT = EVR_ALPHA_FRAC - COEF_DROP;

  localparam integer KE_W = EVR_SCOEF_W + EVR_ERR_W;
  localparam integer KD_W = KE_W + D_SHIFT + 1;
  localparam integer KI_R_W = KE_W - KI_SHIFT;

  // the recursive products are taken in two pieces of the operand, so that
  // the sign pick of the coefficient and the multiply fit one clock
  localparam integer PIECE_W = 9;
  localparam integer SHI_W = EVR_SATERR_W - PIECE_W;
  localparam integer DHI_W = SDSTATE_W - PIECE_W;
  localparam integer AW_HI_W = EVR_SCOEF_W + SHI_W;
  localparam integer AD_HI_W = EVR_SCOEF_W + DHI_W;
  localparam integer LO_W = EVR_SCOEF_W + PIECE_W + 1;
  localparam integer AW_LO_R_W = LO_W - AW_SHIFT;
  localparam integer AD_LO_R_W = LO_W - ALPHA_SHIFT;
  localparam integer AW_HI_SHIFT = PIECE_W - AW_SHIFT;

  localparam integer ISUM_W = EVR_SINTEG_W + 6;
  localparam integer DSUM_W = KD_W + 2;
  localparam integer D_LIMIT = 1 << (EVR_DSTATE_W - EVR_ACC_FRAC - 1);
  localparam UP = (UPPER != 0);

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire upd_s0_i;
  input wire regulate_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_DAC_W-1:0] cfg_vid_i;
  input wire handback_i;
  input wire run_s0_i;
  input wire hold_s0_i;
  input wire [EVR_ERR_W-1:0] err_s0_i;
  input wire [EVR_ERR_W-1:0] err_kd_s0_i;
  input wire [EVR_ERR_W-1:0] ep_i;
  input wire [EVR_SINTEG_W-1:0] base_i;
  input wire [SDSTATE_W-1:0] dstate_i;
  input wire [EVR_SATERR_W-1:0] saterr_i;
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
  input wire [EVR_LIMIT_W-1:0] cfg_integ_start_i;
  output wire mark_o;
  output reg [EVR_SINTEG_W-1:0] integ_next_o;
  output reg [SDSTATE_W-1:0] dstate_next_o;

  reg signed [KE_W-1:0] ki_e_s1;
  reg signed [KE_W-1:0] kd_lo_e_s1;
  reg signed [KE_W-1:0] kd_up_e_s1;
  reg signed [KE_W-1:0] kd_lo_ep_s1;
  reg signed [KE_W-1:0] kd_up_ep_s1;
  reg de_neg_s1;
  reg signed [AD_HI_W-1:0] alpha_lo_dhi_s1;
  reg signed [AD_HI_W-1:0] alpha_up_dhi_s1;
  reg signed [LO_W-1:0] alpha_lo_dlo_s1;
  reg signed [LO_W-1:0] alpha_up_dlo_s1;
  reg alpha_up_pick_s1;
  reg signed [AW_HI_W-1:0] kaw_shi_s1;
  reg signed [LO_W-1:0] kaw_slo_s1;
  reg signed [ISUM_W-1:0] iroom_hi_s1;
  reg signed [ISUM_W-1:0] iroom_lo_s1;

  // full-width sums of which only the sign or a slice is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ISUM_W-1:0] integ_cand;
  wire signed [ISUM_W-1:0] integ_above;
  wire signed [ISUM_W-1:0] integ_below;
  wire signed [DSUM_W-1:0] dstate_cand;
  wire signed [DSUM_W-1:0] dstate_above;
  wire signed [DSUM_W-1:0] dstate_below;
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

  // windup guard, as in the main, from the channel's own flags
  wire [EVR_REF_W-1:0] vid_wide = {cfg_vid_i, {EVR_REF_FRAC_W{1'b0}}};
  reg ramp_up_s0;
  reg ramp_down_s0;
  reg handback_s0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_up_s0   <= 1'b0;
      ramp_down_s0 <= 1'b0;
      handback_s0  <= 1'b0;
    end else if (upd_i) begin
      ramp_up_s0   <= regulate_i && ref_value_i < vid_wide;
      ramp_down_s0 <= regulate_i && ref_value_i > vid_wide;
      handback_s0  <= handback_i;
    end
  end

  reg  guard_neg;
  reg  guard_pos;
  reg  guard_seen;
  reg  ki_slow_s1;
  wire err_neg = err_s0_i[EVR_ERR_W-1];
  wire err_pos = !err_neg && |err_s0_i;
  wire guard_idle = !guard_neg && !guard_pos;

  reg  event_neg;
  reg  event_pos;
  reg  event_seen;
  always @(*) begin
    if (!run_s0_i) begin
      event_neg  = 1'b0;
      event_pos  = 1'b0;
      event_seen = 1'b0;
    end else if (handback_s0) begin
      event_neg  = err_neg;
      event_pos  = err_pos;
      event_seen = 1'b1;
    end else if (guard_idle && (ramp_up_s0 || ramp_down_s0)) begin
      event_neg  = ramp_up_s0;
      event_pos  = ramp_down_s0;
      event_seen = 1'b0;
    end else begin
      event_neg  = guard_neg;
      event_pos  = guard_pos;
      event_seen = guard_seen;
    end
  end

  wire guard_match = (event_neg && err_neg) || (event_pos && err_pos);
  // an error past the band is a load event, not the charge the guard
  // was set for, so it ends the guard as a change of side does
  wire signed [EVR_ERR_W-1:0] guard_err = err_s0_i;
  wire guard_far = (guard_err > GUARD_BAND_HI) || (guard_err < GUARD_BAND_LO);
  wire guard_clear = !guard_match && (event_seen || guard_far);
  wire ki_slow_next = guard_match || (run_s0_i && (ramp_up_s0 || ramp_down_s0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_neg  <= 1'b0;
      guard_pos  <= 1'b0;
      guard_seen <= 1'b0;
      ki_slow_s1 <= 1'b0;
    end else if (upd_s0_i) begin
      guard_neg  <= event_neg && !guard_clear;
      guard_pos  <= event_pos && !guard_clear;
      guard_seen <= (event_seen || guard_match) && !guard_clear;
      ki_slow_s1 <= ki_slow_next;
    end
  end

  // edge 1: products and integrator room
  wire signed [EVR_ERR_W-1:0] err = err_s0_i;
  wire signed [EVR_ERR_W-1:0] err_kd = err_kd_s0_i;
  wire signed [EVR_ERR_W-1:0] ep = ep_i;
  wire signed [EVR_SINTEG_W-1:0] base = base_i;
  wire signed [SDSTATE_W-1:0] dstate = dstate_i;
  wire signed [EVR_SATERR_W-1:0] saterr = saterr_i;
  wire signed [EVR_SCOEF_W-1:0] ki_word = pick(cfg_ski_lo_i, cfg_ski_up_i, err[EVR_ERR_W-1]);
  wire signed [EVR_SCOEF_W-1:0] skd_lo = cfg_skd_lo_i;
  wire signed [EVR_SCOEF_W-1:0] skd_up = cfg_skd_up_i;
  wire signed [EVR_SCOEF_W-1:0] alpha_lo_word = cfg_salpha_lo_i;
  wire signed [EVR_SCOEF_W-1:0] alpha_up_word = cfg_salpha_up_i;
  wire signed [EVR_SCOEF_W-1:0] kaw_word = pick(
      cfg_skaw_lo_i, cfg_skaw_up_i, saterr[EVR_SATERR_W-1]
  );

  wire signed [EVR_LIMIT_W-1:0] imax = cfg_imax_i;
  wire signed [EVR_LIMIT_W-1:0] imin = cfg_imin_i;
  wire signed [ISUM_W-1:0] imax_wide = {{(ISUM_W - EVR_LIMIT_W) {imax[EVR_LIMIT_W-1]}}, imax};
  wire signed [ISUM_W-1:0] imin_wide = {{(ISUM_W - EVR_LIMIT_W) {imin[EVR_LIMIT_W-1]}}, imin};
  wire signed [ISUM_W-1:0] base_wide = {{(ISUM_W - EVR_SINTEG_W) {base[EVR_SINTEG_W-1]}}, base};

  wire signed [DHI_W-1:0] dstate_hi = dstate[SDSTATE_W-1:PIECE_W];
  wire signed [PIECE_W:0] dstate_lo = {1'b0, dstate[PIECE_W-1:0]};
  wire signed [SHI_W-1:0] saterr_hi = saterr[EVR_SATERR_W-1:PIECE_W];
  wire signed [PIECE_W:0] saterr_lo = {1'b0, saterr[PIECE_W-1:0]};

  // a held update clamps the base without the ki and kaw terms
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ki_e_s1 <= {KE_W{1'b0}};
      kd_lo_e_s1 <= {KE_W{1'b0}};
      kd_up_e_s1 <= {KE_W{1'b0}};
      kd_lo_ep_s1 <= {KE_W{1'b0}};
      kd_up_ep_s1 <= {KE_W{1'b0}};
      de_neg_s1 <= 1'b0;
      alpha_lo_dhi_s1 <= {AD_HI_W{1'b0}};
      alpha_up_dhi_s1 <= {AD_HI_W{1'b0}};
      alpha_lo_dlo_s1 <= {LO_W{1'b0}};
      alpha_up_dlo_s1 <= {LO_W{1'b0}};
      alpha_up_pick_s1 <= 1'b0;
      kaw_shi_s1 <= {AW_HI_W{1'b0}};
      kaw_slo_s1 <= {LO_W{1'b0}};
      iroom_hi_s1 <= {ISUM_W{1'b0}};
      iroom_lo_s1 <= {ISUM_W{1'b0}};
    end else if (upd_s0_i) begin
      ki_e_s1 <= ki_word * err;
      kd_lo_e_s1 <= skd_lo * err_kd;
      kd_up_e_s1 <= skd_up * err_kd;
      kd_lo_ep_s1 <= skd_lo * ep;
      kd_up_ep_s1 <= skd_up * ep;
      de_neg_s1 <= err < ep;
      alpha_lo_dhi_s1 <= alpha_lo_word * dstate_hi;
      alpha_up_dhi_s1 <= alpha_up_word * dstate_hi;
      alpha_lo_dlo_s1 <= alpha_lo_word * dstate_lo;
      alpha_up_dlo_s1 <= alpha_up_word * dstate_lo;
      alpha_up_pick_s1 <= dstate[SDSTATE_W-1] ^ UP;
      kaw_shi_s1 <= kaw_word * saterr_hi;
      kaw_slo_s1 <= kaw_word * saterr_lo;
      iroom_hi_s1 <= imax_wide - base_wide;
      iroom_lo_s1 <= base_wide - imin_wide;
      if (hold_s0_i) begin
        ki_e_s1 <= {KE_W{1'b0}};
        kaw_shi_s1 <= {AW_HI_W{1'b0}};
        kaw_slo_s1 <= {LO_W{1'b0}};
      end
    end
  end

  // edge 2: integrator, the clamp compares taken beside the add
  wire signed [ISUM_W-1:0] ki_full_term = {
    {(ISUM_W - KI_R_W) {ki_e_s1[KE_W-1]}}, ki_e_s1[KE_W-1:KI_SHIFT]
  };
  wire signed [ISUM_W-1:0] ki_slow_term = {
    {(ISUM_W - KI_R_W + EVR_GUARD_SHIFT) {ki_e_s1[KE_W-1]}},
    ki_e_s1[KE_W-1:KI_SHIFT+EVR_GUARD_SHIFT]
  };
  wire signed [ISUM_W-1:0] ki_term = ki_slow_s1 ? ki_slow_term : ki_full_term;
  wire ki_frac = ki_slow_s1 ? |ki_e_s1[KI_SHIFT+EVR_GUARD_SHIFT-1:0] : |ki_e_s1[KI_SHIFT-1:0];
  wire signed [ISUM_W-1:0] kaw_hi_term = {
    {(ISUM_W - AW_HI_W - AW_HI_SHIFT) {kaw_shi_s1[AW_HI_W-1]}}, kaw_shi_s1, {AW_HI_SHIFT{1'b0}}
  };
  wire signed [ISUM_W-1:0] kaw_lo_term = {
    {(ISUM_W - AW_LO_R_W) {kaw_slo_s1[LO_W-1]}}, kaw_slo_s1[LO_W-1:AW_SHIFT]
  };
  wire [1:0] inc_round = UP ? {1'b0, ki_frac} + {1'b0, |kaw_slo_s1[AW_SHIFT-1:0]} : 2'd0;
  wire signed [ISUM_W-1:0] inc_round_wide = {{(ISUM_W - 2) {1'b0}}, inc_round};

  assign integ_cand  = base_wide + ki_term + kaw_hi_term + kaw_lo_term + inc_round_wide;
  assign integ_above = iroom_hi_s1 - ki_term - kaw_hi_term - kaw_lo_term - inc_round_wide;
  assign integ_below = iroom_lo_s1 + ki_term + kaw_hi_term + kaw_lo_term + inc_round_wide;
  wire integ_crossed = imin > imax;

  wire signed [EVR_LIMIT_W-1:0] istart = cfg_integ_start_i;
  reg signed [EVR_LIMIT_W-1:0] istart_clamped;
  always @(*) begin
    if (istart > imax || integ_crossed) begin
      istart_clamped = imax;
    end else if (istart < imin) begin
      istart_clamped = imin;
    end else begin
      istart_clamped = istart;
    end
  end

  always @(*) begin
    if (!run_s0_i) begin
      integ_next_o = {
        {(EVR_SINTEG_W - EVR_LIMIT_W) {istart_clamped[EVR_LIMIT_W-1]}}, istart_clamped
      };
    end else if (integ_above[ISUM_W-1] || integ_crossed) begin
      integ_next_o = imax_wide[EVR_SINTEG_W-1:0];
    end else if (integ_below[ISUM_W-1]) begin
      integ_next_o = imin_wide[EVR_SINTEG_W-1:0];
    end else begin
      integ_next_o = integ_cand[EVR_SINTEG_W-1:0];
    end
  end

  // edge 2: derivative filter, saturated beside the add. Both alpha
  // products are registered and the sign of the state picks one here, so
  // that synthesis cannot share one multiplier behind the pick.
  wire signed [AD_HI_W-1:0] alpha_dhi_s1 = alpha_up_pick_s1 ? alpha_up_dhi_s1 : alpha_lo_dhi_s1;
  wire signed [LO_W-1:0] alpha_dlo_s1 = alpha_up_pick_s1 ? alpha_up_dlo_s1 : alpha_lo_dlo_s1;
  wire signed [DSUM_W-1:0] alpha_hi_term = {
    {(DSUM_W - AD_HI_W) {alpha_dhi_s1[AD_HI_W-1]}}, alpha_dhi_s1
  };
  wire signed [DSUM_W-1:0] alpha_lo_term = {
    {(DSUM_W - AD_LO_R_W) {alpha_dlo_s1[LO_W-1]}}, alpha_dlo_s1[LO_W-1:ALPHA_SHIFT]
  };
  // kd x (e - ep) is taken as two products with each word, and the word is
  // picked afterwards by the sign of e - ep, so that neither a subtract nor
  // the pick sits in front of the multiply
  wire kd_take_up = de_neg_s1 ^ UP;
  wire signed [KE_W-1:0] kd_e = kd_take_up ? kd_up_e_s1 : kd_lo_e_s1;
  wire signed [KE_W-1:0] kd_ep = kd_take_up ? kd_up_ep_s1 : kd_lo_ep_s1;
  wire signed [DSUM_W-1:0] kd_term = {
    {(DSUM_W - KE_W - D_SHIFT) {kd_e[KE_W-1]}}, kd_e, {D_SHIFT{1'b0}}
  };
  wire signed [DSUM_W-1:0] kd_prev_term = {
    {(DSUM_W - KE_W - D_SHIFT) {kd_ep[KE_W-1]}}, kd_ep, {D_SHIFT{1'b0}}
  };
  wire signed [DSUM_W-1:0] d_round = {{(DSUM_W - 1) {1'b0}}, UP && |alpha_dlo_s1[ALPHA_SHIFT-1:0]};
  wire signed [DSUM_W-1:0] d_limit = D_LIMIT[DSUM_W-1:0];

  assign dstate_cand  = alpha_hi_term + alpha_lo_term + kd_term - kd_prev_term + d_round;
  assign dstate_above = d_limit - alpha_hi_term - alpha_lo_term - kd_term + kd_prev_term - d_round;
  assign dstate_below = alpha_hi_term + alpha_lo_term + kd_term - kd_prev_term + d_round + d_limit;

  always @(*) begin
    if (!run_s0_i) begin
      dstate_next_o = {SDSTATE_W{1'b0}};
    end else if (hold_s0_i) begin
      dstate_next_o = dstate;
    end else if (dstate_above[DSUM_W-1]) begin
      dstate_next_o = d_limit[SDSTATE_W-1:0];
    end else if (dstate_below[DSUM_W-1]) begin
      dstate_next_o = -d_limit[SDSTATE_W-1:0];
    end else begin
      dstate_next_o = dstate_cand[SDSTATE_W-1:0];
    end
  end

  // mark of the update, for the copy check of evr_rpr
  assign mark_o = ki_slow_s1;

endmodule
