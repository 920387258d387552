module evr_rpr_anchor #(
    parameter integer UPPER = 0
) (
    clk,
    rst_n,
    vld_s3_i,
    vld_s4_i,
    vld_s5_i,
    vld_s6_i,
    run_s0_i,
    ep_i,
    other_ep_i,
    main_err_s0_i,
    integ_i,
    dstate_i,
    pid_integ_i,
    pid_dstate_i,
    pid_guard_i,
    cfg_imax_i,
    cfg_imin_i,
    cfg_umax_i,
    cfg_umin_i,
    cfg_next_imax_i,
    cfg_next_imin_i,
    cfg_rpr_guard_i,
    cfg_rpr_fine_i,
    u_crossed_i,
    v_i,
    vroom_hi_i,
    vroom_lo_i,
    p_i,
    proom_hi_i,
    proom_lo_i,
    mroom_hi_i,
    mroom_lo_i,
    pnext_i,
    state_out_o,
    state_far_o,
    recomp_next_o,
    integ_o,
    dstate_o,
    saterr_o,
    ep_o,
    guard_o,
    recomp_o
);

  `include "evr_formats.vh"

  localparam integer SDSTATE_W = EVR_SINTEG_W - 1;
  localparam integer COEF_DROP = EVR_COEF_W - EVR_SCOEF_W;
  localparam integer P_SHIFT = COEF_DROP - EVR_KP_FRAC;
  localparam integer KE_W = EVR_SCOEF_W + EVR_ERR_W;
  localparam integer P_W = KE_W + P_SHIFT;
  localparam integer UROOM_W = P_W + 3;
  localparam integer RSUM_W = P_W + 3;
  localparam integer GUARD_W = 16;
  localparam integer FINE_W = 8;
  localparam integer ICHECK_W = EVR_SINTEG_W + 2;
  localparam UP = (UPPER != 0);

  input wire clk;
  input wire rst_n;
  input wire vld_s3_i;
  input wire vld_s4_i;
  input wire vld_s5_i;
  input wire vld_s6_i;
  input wire run_s0_i;
  input wire [EVR_ERR_W-1:0] ep_i;
  input wire [EVR_ERR_W-1:0] other_ep_i;
  input wire [EVR_ERR_W-1:0] main_err_s0_i;
  input wire [EVR_SINTEG_W-1:0] integ_i;
  input wire [SDSTATE_W-1:0] dstate_i;
  input wire [EVR_INTEG_W-1:0] pid_integ_i;
  input wire [EVR_DSTATE_W-1:0] pid_dstate_i;
  input wire [EVR_GUARD_WORD_W-1:0] pid_guard_i;
  input wire [EVR_LIMIT_W-1:0] cfg_imax_i;
  input wire [EVR_LIMIT_W-1:0] cfg_imin_i;
  input wire [EVR_CMD_W-1:0] cfg_umax_i;
  input wire [EVR_CMD_W-1:0] cfg_umin_i;
  input wire [EVR_LIMIT_W-1:0] cfg_next_imax_i;
  input wire [EVR_LIMIT_W-1:0] cfg_next_imin_i;
  input wire [GUARD_W-1:0] cfg_rpr_guard_i;
  input wire [FINE_W-1:0] cfg_rpr_fine_i;
  input wire u_crossed_i;
  input wire [EVR_CMD_W-1:0] v_i;
  input wire [UROOM_W-1:0] vroom_hi_i;
  input wire [UROOM_W-1:0] vroom_lo_i;
  input wire [EVR_CMD_W-1:0] p_i;
  input wire [UROOM_W-1:0] proom_hi_i;
  input wire [UROOM_W-1:0] proom_lo_i;
  input wire [UROOM_W-1:0] mroom_hi_i;
  input wire [UROOM_W-1:0] mroom_lo_i;
  input wire [P_W-1:0] pnext_i;
  output reg state_out_o;
  output reg state_far_o;
  output reg [EVR_SINTEG_W-1:0] recomp_next_o;
  output reg [EVR_SINTEG_W-1:0] integ_o;
  output reg [SDSTATE_W-1:0] dstate_o;
  output reg [EVR_SATERR_W-1:0] saterr_o;
  output reg [EVR_ERR_W-1:0] ep_o;
  output reg [EVR_GUARD_WORD_W-1:0] guard_o;
  output reg [EVR_SINTEG_W-1:0] recomp_o;

  reg [EVR_CMD_W-1:0] vc_s4;
  reg signed [UROOM_W-1:0] aroom_hi_s5;
  reg signed [UROOM_W-1:0] aroom_lo_s5;
  reg [EVR_CMD_W-1:0] anchor_v_s5;
  reg signed [UROOM_W-1:0] anchor_vroom_hi_s5;
  reg signed [UROOM_W-1:0] anchor_vroom_lo_s5;
  reg signed [EVR_LIMIT_W-1:0] next_imax_s5;
  reg signed [EVR_LIMIT_W-1:0] next_imin_s5;
  reg [EVR_CMD_W-1:0] anchor_vc_s6;

  // full-width sums of which only the sign or a slice is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [RSUM_W-1:0] recomp_cand;
  wire signed [RSUM_W-1:0] recomp_above;
  wire signed [RSUM_W-1:0] recomp_below;
  wire signed [EVR_SINTEG_W+1:0] anchor_above;
  wire signed [EVR_SINTEG_W+1:0] anchor_below;
  wire signed [ICHECK_W-1:0] integ_room;
  wire signed [ICHECK_W-1:0] dstate_room;
  wire signed [ICHECK_W-1:0] integ_fine_room;
  wire signed [ICHECK_W-1:0] dstate_fine_room;
  wire signed [RSUM_W-1:0] anchor_recomp_cand;
  wire signed [RSUM_W-1:0] anchor_recomp_above;
  wire signed [RSUM_W-1:0] anchor_recomp_below;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [EVR_LIMIT_W-1:0] imax = cfg_imax_i;
  wire signed [EVR_LIMIT_W-1:0] imin = cfg_imin_i;
  wire signed [EVR_SINTEG_W+1:0] imax_wide = {
    {(EVR_SINTEG_W + 2 - EVR_LIMIT_W) {imax[EVR_LIMIT_W-1]}}, imax
  };
  wire signed [EVR_SINTEG_W+1:0] imin_wide = {
    {(EVR_SINTEG_W + 2 - EVR_LIMIT_W) {imin[EVR_LIMIT_W-1]}}, imin
  };
  wire integ_crossed = imin > imax;
  wire signed [EVR_LIMIT_W-1:0] next_imax = cfg_next_imax_i;
  wire signed [EVR_LIMIT_W-1:0] next_imin = cfg_next_imin_i;
  wire signed [RSUM_W-1:0] pnext_wide = {{(RSUM_W - P_W) {pnext_i[P_W-1]}}, pnext_i};
  wire signed [RSUM_W-1:0] next_imax_wide = {
    {(RSUM_W - EVR_LIMIT_W) {next_imax[EVR_LIMIT_W-1]}}, next_imax
  };
  wire signed [RSUM_W-1:0] next_imin_wide = {
    {(RSUM_W - EVR_LIMIT_W) {next_imin[EVR_LIMIT_W-1]}}, next_imin
  };

  // previous error of a re-anchor, by majority over both channels and the
  // main's captured code, so that an upset in any one of them is not loaded
  wire [EVR_ERR_W-1:0] err_vote = (ep_i & other_ep_i) | (ep_i & main_err_s0_i) |
      (other_ep_i & main_err_s0_i);

  // edge 4: clamp of p + i for the recompute, which leaves d out as the
  // main's does
  wire v_over = vroom_hi_i[UROOM_W-1] || u_crossed_i;
  wire v_under = !vroom_lo_i[UROOM_W-1] && |vroom_lo_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_s4 <= {EVR_CMD_W{1'b0}};
    end else if (vld_s3_i) begin
      if (v_over) begin
        vc_s4 <= cfg_umax_i;
      end else if (v_under) begin
        vc_s4 <= cfg_umin_i;
      end else begin
        vc_s4 <= v_i;
      end
    end
  end

  // edge 5: recompute value, subtracting the other channel's next p
  wire signed [RSUM_W-1:0] vc_wide = {{(RSUM_W - EVR_CMD_W) {1'b0}}, vc_s4};

  assign recomp_cand  = vc_wide - pnext_wide;
  assign recomp_above = next_imax_wide - vc_wide + pnext_wide;
  assign recomp_below = vc_wide - pnext_wide - next_imin_wide;
  wire recomp_crossed = next_imin > next_imax;

  always @(*) begin
    if (recomp_above[RSUM_W-1] || recomp_crossed) begin
      recomp_next_o = next_imax_wide[EVR_SINTEG_W-1:0];
    end else if (recomp_below[RSUM_W-1]) begin
      recomp_next_o = next_imin_wide[EVR_SINTEG_W-1:0];
    end else begin
      recomp_next_o = recomp_cand[EVR_SINTEG_W-1:0];
    end
  end

  // edge 4: main state with this channel's rounding, for a re-anchor. It is
  // taken at the edge where the main forms u from it, so that an upset in the
  // main state after its command was voted is never copied into the channels
  wire signed [EVR_SINTEG_W-1:0] main_integ = pid_integ_i[EVR_INTEG_W-1:EVR_ACC_FRAC];
  wire signed [EVR_SINTEG_W+1:0] main_integ_wide = {{2{main_integ[EVR_SINTEG_W-1]}}, main_integ};
  wire signed [EVR_SINTEG_W+1:0] main_integ_round = {
    {(EVR_SINTEG_W + 1) {1'b0}}, UP && |pid_integ_i[EVR_ACC_FRAC-1:0]
  };
  wire signed [EVR_SINTEG_W+1:0] imax_anchor = imax_wide[EVR_SINTEG_W+1:0];
  wire signed [EVR_SINTEG_W+1:0] imin_anchor = imin_wide[EVR_SINTEG_W+1:0];
  wire signed [EVR_SINTEG_W-1:0] main_integ_up = main_integ + main_integ_round[EVR_SINTEG_W-1:0];

  assign anchor_above = imax_anchor - main_integ_wide - main_integ_round;
  assign anchor_below = main_integ_wide + main_integ_round - imin_anchor;

  wire signed [SDSTATE_W-1:0] main_dstate = {
    pid_dstate_i[EVR_DSTATE_W-1], pid_dstate_i[EVR_DSTATE_W-1:EVR_ACC_FRAC]
  };
  wire main_dstate_round = UP && |pid_dstate_i[EVR_ACC_FRAC-1:0];

  // edge 4: main integrator and derivative state against this channel's,
  // widened by the guard for the check and by the fine band for the
  // agreement, below them for the lower channel and above them for the upper
  wire signed [ICHECK_W-1:0] guard_check = {{(ICHECK_W - GUARD_W) {1'b0}}, cfg_rpr_guard_i};
  wire signed [ICHECK_W-1:0] fine_check = {{(ICHECK_W - FINE_W) {1'b0}}, cfg_rpr_fine_i};
  wire signed [ICHECK_W-1:0] main_integ_check = {{2{main_integ[EVR_SINTEG_W-1]}}, main_integ};
  wire signed [ICHECK_W-1:0] integ_check = {{2{integ_i[EVR_SINTEG_W-1]}}, integ_i};
  wire signed [ICHECK_W-1:0] integ_round_check = {{(ICHECK_W - 1) {1'b0}}, main_integ_round[0]};
  wire signed [ICHECK_W-1:0] main_dstate_check = {{3{main_dstate[SDSTATE_W-1]}}, main_dstate};
  wire signed [ICHECK_W-1:0] dstate_check = {{3{dstate_i[SDSTATE_W-1]}}, dstate_i};
  wire signed [ICHECK_W-1:0] dstate_round_check = {{(ICHECK_W - 1) {1'b0}}, main_dstate_round};

  assign integ_room = UP ? integ_check + guard_check - main_integ_check - integ_round_check :
      main_integ_check - integ_check + guard_check;
  assign dstate_room = UP ? dstate_check + guard_check - main_dstate_check - dstate_round_check :
      main_dstate_check - dstate_check + guard_check;
  assign integ_fine_room = UP ? integ_check + fine_check - main_integ_check - integ_round_check :
      main_integ_check - integ_check + fine_check;
  assign dstate_fine_room = UP ? dstate_check + fine_check - main_dstate_check - dstate_round_check :
      main_dstate_check - dstate_check + fine_check;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_out_o <= 1'b0;
      state_far_o <= 1'b0;
    end else if (vld_s3_i) begin
      state_out_o <= integ_room[ICHECK_W-1] || dstate_room[ICHECK_W-1];
      state_far_o <= integ_fine_room[ICHECK_W-1] || dstate_fine_room[ICHECK_W-1];
    end
  end

  // edge 4: main guard state, copied as it is
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_o <= {EVR_GUARD_WORD_W{1'b0}};
    end else if (vld_s3_i) begin
      guard_o <= pid_guard_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_o  <= {EVR_SINTEG_W{1'b0}};
      dstate_o <= {SDSTATE_W{1'b0}};
    end else if (vld_s3_i) begin
      if (anchor_above[EVR_SINTEG_W+1] || integ_crossed) begin
        integ_o <= imax_wide[EVR_SINTEG_W-1:0];
      end else if (anchor_below[EVR_SINTEG_W+1]) begin
        integ_o <= imin_wide[EVR_SINTEG_W-1:0];
      end else begin
        integ_o <= main_integ_up;
      end
      dstate_o <= main_dstate + {{(SDSTATE_W - 1) {1'b0}}, main_dstate_round};
    end
  end

  // edges 5 and 6: saturation error of the anchored integrator, from the
  // mixed sum as on any update, rather than a copy of the main's
  wire signed [UROOM_W-1:0] anchor_integ_u = {
    {(UROOM_W - EVR_SINTEG_W) {integ_o[EVR_SINTEG_W-1]}}, integ_o
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aroom_hi_s5 <= {UROOM_W{1'b0}};
      aroom_lo_s5 <= {UROOM_W{1'b0}};
    end else if (vld_s4_i) begin
      aroom_hi_s5 <= mroom_hi_i - anchor_integ_u;
      aroom_lo_s5 <= mroom_lo_i - anchor_integ_u;
    end
  end

  wire a_over = aroom_hi_s5[UROOM_W-1] || u_crossed_i;
  wire a_under = !aroom_lo_s5[UROOM_W-1] && |aroom_lo_s5;

  reg signed [UROOM_W-1:0] anchor_room;
  always @(*) begin
    if (a_over) begin
      anchor_room = aroom_hi_s5;
    end else if (a_under) begin
      anchor_room = aroom_lo_s5;
    end else begin
      anchor_room = {UROOM_W{1'b0}};
    end
  end

  wire anchor_room_fits = &anchor_room[UROOM_W-1:EVR_SATERR_W-1] |
      ~|anchor_room[UROOM_W-1:EVR_SATERR_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saterr_o <= {EVR_SATERR_W{1'b0}};
      ep_o <= {EVR_ERR_W{1'b0}};
    end else if (vld_s5_i) begin
      if (!run_s0_i) begin
        saterr_o <= {EVR_SATERR_W{1'b0}};
      end else if (anchor_room_fits) begin
        saterr_o <= anchor_room[EVR_SATERR_W-1:0];
      end else begin
        saterr_o <= {anchor_room[UROOM_W-1], {(EVR_SATERR_W - 1) {~anchor_room[UROOM_W-1]}}};
      end
      ep_o <= err_vote;
    end
  end

  // edges 5 to 7: recompute value of the anchored state. A re-anchor loads it
  // with the state, because the next update may take the recompute, and the
  // value of edge 5 was formed from the state before the re-anchor.
  wire [EVR_CMD_W-1:0] anchor_v_sum = p_i + integ_o[EVR_CMD_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_v_s5 <= {EVR_CMD_W{1'b0}};
      anchor_vroom_hi_s5 <= {UROOM_W{1'b0}};
      anchor_vroom_lo_s5 <= {UROOM_W{1'b0}};
      next_imax_s5 <= {EVR_LIMIT_W{1'b0}};
      next_imin_s5 <= {EVR_LIMIT_W{1'b0}};
    end else if (vld_s4_i) begin
      anchor_v_s5 <= anchor_v_sum;
      anchor_vroom_hi_s5 <= proom_hi_i - anchor_integ_u;
      anchor_vroom_lo_s5 <= proom_lo_i - anchor_integ_u;
      next_imax_s5 <= next_imax;
      next_imin_s5 <= next_imin;
    end
  end

  wire av_over = anchor_vroom_hi_s5[UROOM_W-1] || u_crossed_i;
  wire av_under = !anchor_vroom_lo_s5[UROOM_W-1] && |anchor_vroom_lo_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_vc_s6 <= {EVR_CMD_W{1'b0}};
    end else if (vld_s5_i) begin
      if (av_over) begin
        anchor_vc_s6 <= cfg_umax_i;
      end else if (av_under) begin
        anchor_vc_s6 <= cfg_umin_i;
      end else begin
        anchor_vc_s6 <= anchor_v_s5;
      end
    end
  end

  wire signed [RSUM_W-1:0] anchor_vc_wide = {{(RSUM_W - EVR_CMD_W) {1'b0}}, anchor_vc_s6};
  wire signed [RSUM_W-1:0] next_imax_s5_wide = {
    {(RSUM_W - EVR_LIMIT_W) {next_imax_s5[EVR_LIMIT_W-1]}}, next_imax_s5
  };
  wire signed [RSUM_W-1:0] next_imin_s5_wide = {
    {(RSUM_W - EVR_LIMIT_W) {next_imin_s5[EVR_LIMIT_W-1]}}, next_imin_s5
  };

  assign anchor_recomp_cand  = anchor_vc_wide - pnext_wide;
  assign anchor_recomp_above = next_imax_s5_wide - anchor_vc_wide + pnext_wide;
  assign anchor_recomp_below = anchor_vc_wide - pnext_wide - next_imin_s5_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recomp_o <= {EVR_SINTEG_W{1'b0}};
    end else if (vld_s6_i) begin
      if (anchor_recomp_above[RSUM_W-1] || next_imin_s5 > next_imax_s5) begin
        recomp_o <= next_imax_s5_wide[EVR_SINTEG_W-1:0];
      end else if (anchor_recomp_below[RSUM_W-1]) begin
        recomp_o <= next_imin_s5_wide[EVR_SINTEG_W-1:0];
      end else begin
        recomp_o <= anchor_recomp_cand[EVR_SINTEG_W-1:0];
      end
    end
  end

endmodule
