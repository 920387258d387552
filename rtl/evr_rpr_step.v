module evr_rpr_step #(
    parameter integer UPPER = 0
) (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    regulate_i,
    cfg_dvid_slew_i,
    ref_value_i,
    cfg_vid_i,
    handback_i,
    guard_load_i,
    guard_load_word_i,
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
    dstate_next_o,
    guard_o
);

  `include "evr_formats.vh"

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
  localparam integer AW_HI_SHIFT = PIECE_W - AW_SHIFT;

  // the low piece of the derivative state is taken again in two, and the
  // pieces are summed with the rounding at full precision at edge 2
  localparam integer DMID_W = 5;
  localparam integer DLOW_W = PIECE_W - DMID_W;
  localparam integer AD_MID_W = EVR_SCOEF_W + DMID_W + 1;
  localparam integer AD_LOW_W = EVR_SCOEF_W + DLOW_W + 1;

  localparam integer ISUM_W = EVR_SINTEG_W + 6;
  localparam integer DSUM_W = KD_W + 2;
  localparam integer DFULL_W = DSUM_W + ALPHA_SHIFT;
  localparam integer D_LIMIT = 1 << (EVR_DSTATE_W - EVR_ACC_FRAC - 1);
  localparam UP = (UPPER != 0);

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire upd_s0_i;
  input wire regulate_i;
  input wire [EVR_SLEW_W-1:0] cfg_dvid_slew_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_DAC_W-1:0] cfg_vid_i;
  input wire handback_i;
  input wire guard_load_i;
  input wire [EVR_GUARD_WORD_W-1:0] guard_load_word_i;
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
  output wire [EVR_GUARD_WORD_W-1:0] guard_o;

  reg signed [KE_W-1:0] ki_e_s1;
  reg signed [KE_W-1:0] kd_lo_e_s1;
  reg signed [KE_W-1:0] kd_up_e_s1;
  reg signed [KE_W-1:0] kd_lo_ep_s1;
  reg signed [KE_W-1:0] kd_up_ep_s1;
  reg de_neg_s1;
  reg signed [AD_HI_W-1:0] alpha_lo_dhi_s1;
  reg signed [AD_HI_W-1:0] alpha_up_dhi_s1;
  reg signed [AD_MID_W-1:0] alpha_lo_dmid_s1;
  reg signed [AD_MID_W-1:0] alpha_up_dmid_s1;
  reg signed [AD_LOW_W-1:0] alpha_lo_dlow_s1;
  reg signed [AD_LOW_W-1:0] alpha_up_dlow_s1;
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
  wire signed [DFULL_W-1:0] dstate_cand;
  wire signed [DFULL_W-1:0] dstate_above;
  wire signed [DFULL_W-1:0] dstate_below;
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

  // windup guard, as in the main, from the channel's own flags. The shadow
  // is checked against the main by the bounds, so the parity shares are left
  // open and synthesis removes their trees.
  wire ki_slow_s1;

  /* verilator lint_off PINCONNECTEMPTY */
  evr_wguard u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .regulate_i(regulate_i),
      .dvid_slew_i(cfg_dvid_slew_i),
      .ref_value_i(ref_value_i),
      .cfg_vid_i(cfg_vid_i),
      .handback_i(handback_i),
      .err_i(err_s0_i),
      .load_i(guard_load_i),
      .load_word_i(guard_load_word_i),
      .word_o(guard_o),
      .mark_next_o(),
      .mark_o(ki_slow_s1),
      .flags_parity_next_o(),
      .flags_parity_seen_o(),
      .state_parity_next_o(),
      .state_parity_seen_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
  wire signed [DMID_W:0] dstate_mid = {1'b0, dstate[PIECE_W-1:DLOW_W]};
  wire signed [DLOW_W:0] dstate_low = {1'b0, dstate[DLOW_W-1:0]};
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
      alpha_lo_dmid_s1 <= {AD_MID_W{1'b0}};
      alpha_up_dmid_s1 <= {AD_MID_W{1'b0}};
      alpha_lo_dlow_s1 <= {AD_LOW_W{1'b0}};
      alpha_up_dlow_s1 <= {AD_LOW_W{1'b0}};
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
      alpha_lo_dmid_s1 <= alpha_lo_word * dstate_mid;
      alpha_up_dmid_s1 <= alpha_up_word * dstate_mid;
      alpha_lo_dlow_s1 <= alpha_lo_word * dstate_low;
      alpha_up_dlow_s1 <= alpha_up_word * dstate_low;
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
  // that synthesis cannot share one multiplier behind the pick. The sum is
  // formed with the 9 bits below the binary point of the alpha term, and the
  // upper channel adds 2^9 - 1 there, so that the floor of the sum rounds
  // the alpha term as rnd_x does and no detect of the low bits is needed.
  wire signed [AD_HI_W-1:0] alpha_dhi_s1 = alpha_up_pick_s1 ? alpha_up_dhi_s1 : alpha_lo_dhi_s1;
  wire signed [AD_MID_W-1:0] alpha_dmid_s1 = alpha_up_pick_s1 ? alpha_up_dmid_s1 : alpha_lo_dmid_s1;
  wire signed [AD_LOW_W-1:0] alpha_dlow_s1 = alpha_up_pick_s1 ? alpha_up_dlow_s1 : alpha_lo_dlow_s1;
  wire signed [DFULL_W-1:0] alpha_hi_term = {
    {(DFULL_W - AD_HI_W - ALPHA_SHIFT) {alpha_dhi_s1[AD_HI_W-1]}}, alpha_dhi_s1, {ALPHA_SHIFT{1'b0}}
  };
  wire signed [DFULL_W-1:0] alpha_mid_term = {
    {(DFULL_W - AD_MID_W - DLOW_W) {alpha_dmid_s1[AD_MID_W-1]}}, alpha_dmid_s1, {DLOW_W{1'b0}}
  };
  wire signed [DFULL_W-1:0] alpha_low_term = {
    {(DFULL_W - AD_LOW_W) {alpha_dlow_s1[AD_LOW_W-1]}}, alpha_dlow_s1
  };
  // kd x (e - ep) is taken as two products with each word, and the word is
  // picked afterwards by the sign of e - ep, so that neither a subtract nor
  // the pick sits in front of the multiply
  wire kd_take_up = de_neg_s1 ^ UP;
  wire signed [KE_W-1:0] kd_e = kd_take_up ? kd_up_e_s1 : kd_lo_e_s1;
  wire signed [KE_W-1:0] kd_ep = kd_take_up ? kd_up_ep_s1 : kd_lo_ep_s1;
  wire signed [DFULL_W-1:0] kd_term = {
    {(DFULL_W - KE_W - D_SHIFT - ALPHA_SHIFT) {kd_e[KE_W-1]}},
    kd_e,
    {(D_SHIFT + ALPHA_SHIFT) {1'b0}}
  };
  wire signed [DFULL_W-1:0] kd_prev_term = {
    {(DFULL_W - KE_W - D_SHIFT - ALPHA_SHIFT) {kd_ep[KE_W-1]}},
    kd_ep,
    {(D_SHIFT + ALPHA_SHIFT) {1'b0}}
  };
  wire signed [DFULL_W-1:0] d_frac_max = {{(DFULL_W - ALPHA_SHIFT) {1'b0}}, {ALPHA_SHIFT{1'b1}}};
  wire signed [DFULL_W-1:0] d_round = UP ? d_frac_max : {DFULL_W{1'b0}};
  wire signed [DSUM_W-1:0] d_limit = D_LIMIT[DSUM_W-1:0];
  wire signed [DFULL_W-1:0] d_limit_full = {d_limit, {ALPHA_SHIFT{1'b0}}};

  assign dstate_cand = alpha_hi_term + alpha_mid_term + alpha_low_term + kd_term - kd_prev_term
      + d_round;
  assign dstate_above = d_limit_full + d_frac_max - alpha_hi_term - alpha_mid_term - alpha_low_term
      - kd_term + kd_prev_term - d_round;
  assign dstate_below = alpha_hi_term + alpha_mid_term + alpha_low_term + kd_term - kd_prev_term
      + d_round + d_limit_full;

  always @(*) begin
    if (!run_s0_i) begin
      dstate_next_o = {SDSTATE_W{1'b0}};
    end else if (hold_s0_i) begin
      dstate_next_o = dstate;
    end else if (dstate_above[DFULL_W-1]) begin
      dstate_next_o = d_limit[SDSTATE_W-1:0];
    end else if (dstate_below[DFULL_W-1]) begin
      dstate_next_o = -d_limit[SDSTATE_W-1:0];
    end else begin
      dstate_next_o = dstate_cand[ALPHA_SHIFT+SDSTATE_W-1:ALPHA_SHIFT];
    end
  end

  // mark of the update, for the copy check of evr_rpr
  assign mark_o = ki_slow_s1;

endmodule
