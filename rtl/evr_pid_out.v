module evr_pid_out (
    clk,
    rst_n,
    vld_s1_i,
    vld_s3_i,
    vld_s4_i,
    vld_s5_i,
    run_s0_i,
    kp_e_i,
    integ_i,
    dstate_i,
    cfg_umax_i,
    cfg_umin_i,
    u_crossed_i,
    cfg_dmin_i,
    cfg_dmax_i,
    d_crossed_i,
    factor_i,
    vc_o,
    saterr_o,
    duty_s6_o,
    s2_parity_next_o,
    s2_parity_seen_o,
    s4_parity_next_o,
    s4_parity_seen_o,
    s5_parity_next_o,
    s5_parity_seen_o,
    duty_residue_bad_o,
    cmd_parity_next_o,
    cmd_parity_seen_o
);

  `include "evr_formats.vh"

  localparam integer KE_W = EVR_COEF_W + EVR_ERR_W;
  localparam integer P_SHIFT = EVR_ACC_FRAC - EVR_KP_FRAC;

  // rooms to the output limits
  localparam integer UROOM_W = EVR_SUM_W;
  localparam integer UROOM_HI_W = UROOM_W - EVR_ACC_FRAC;

  // clamped command and duty product
  localparam integer UI_FRAC = 2;
  localparam integer UI_W = EVR_CMD_W + UI_FRAC;
  localparam integer U_LOW = EVR_ACC_FRAC - UI_FRAC;
  localparam integer U_TOP = EVR_CMD_W + EVR_ACC_FRAC;
  localparam integer UC_W = EVR_CMD_W + EVR_ACC_FRAC;
  localparam integer DUTY_PROD_W = UI_W + EVR_FF_W;
  localparam integer DUTY_SHIFT = EVR_FF_FRAC + UI_FRAC;
  localparam integer DROOM_W = DUTY_PROD_W + 1;

  // duty product in four pieces of 9 x 8 bits, each with its residue
  // modulo 3
  localparam integer UI_LO_W = 9;
  localparam integer UI_HI_W = UI_W - UI_LO_W;
  localparam integer FF_LO_W = 8;
  localparam integer FF_HI_W = EVR_FF_W - FF_LO_W;
  localparam integer DUTY_HH_W = UI_HI_W + FF_HI_W;
  localparam integer DUTY_HL_W = UI_HI_W + FF_LO_W;
  localparam integer DUTY_LH_W = UI_LO_W + FF_HI_W;
  localparam integer DUTY_LL_W = UI_LO_W + FF_LO_W;
  localparam integer DUTY_PIECE_N = 4;
  localparam integer RESIDUE_W = 2;
  localparam integer DIGIT_N = 16;
  localparam integer DIGITS_W = 2 * DIGIT_N;

  input wire clk;
  input wire rst_n;
  input wire vld_s1_i;
  input wire vld_s3_i;
  input wire vld_s4_i;
  input wire vld_s5_i;
  input wire run_s0_i;
  input wire [KE_W-1:0] kp_e_i;
  input wire [EVR_INTEG_W-1:0] integ_i;
  input wire [EVR_DSTATE_W-1:0] dstate_i;
  input wire [EVR_CMD_W-1:0] cfg_umax_i;
  input wire [EVR_CMD_W-1:0] cfg_umin_i;
  input wire u_crossed_i;
  input wire [EVR_DUTY_W-1:0] cfg_dmin_i;
  input wire [EVR_DUTY_W-1:0] cfg_dmax_i;
  input wire d_crossed_i;
  input wire [EVR_FF_W-1:0] factor_i;
  output reg [UC_W-1:0] vc_o;
  output wire [EVR_SATERR_W-1:0] saterr_o;
  output reg [EVR_DUTY_W-1:0] duty_s6_o;
  output wire s2_parity_next_o;
  output wire s2_parity_seen_o;
  output wire s4_parity_next_o;
  output wire s4_parity_seen_o;
  output wire s5_parity_next_o;
  output wire s5_parity_seen_o;
  output wire [DUTY_PIECE_N-1:0] duty_residue_bad_o;
  output wire cmd_parity_next_o;
  output wire cmd_parity_seen_o;

  // edge 2
  reg signed [UROOM_W-1:0] proom_hi_s2;
  reg signed [UROOM_W-1:0] proom_lo_s2;

  // edge 4
  reg [UI_W-1:0] u_s4;
  reg u_above_s4;
  reg u_under_s4;
  reg signed [UROOM_HI_W-1:0] vroom_hi_s4;
  reg signed [UROOM_HI_W-1:0] vroom_lo_s4;
  reg v_under_s4;
  reg [UC_W-1:0] v_s4;

  // edge 5
  reg [DUTY_HH_W-1:0] duty_hh_s5;
  reg [DUTY_HL_W-1:0] duty_hl_s5;
  reg [DUTY_LH_W-1:0] duty_lh_s5;
  reg [DUTY_LL_W-1:0] duty_ll_s5;
  reg [RESIDUE_W-1:0] duty_hh_res_s5;
  reg [RESIDUE_W-1:0] duty_hl_res_s5;
  reg [RESIDUE_W-1:0] duty_lh_res_s5;
  reg [RESIDUE_W-1:0] duty_ll_res_s5;
  reg signed [EVR_SATERR_W-1:0] saterr;

  // full-width sums of which only a slice is kept: the low bits fall below
  // the binary point, and the top bits of a term in range are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire [U_TOP-1:0] u_sum;
  wire [U_TOP-1:0] v_sum;
  wire signed [UROOM_W-1:0] uroom_hi;
  wire signed [UROOM_W-1:0] uroom_lo;
  wire signed [UROOM_W-1:0] vroom_hi;
  wire signed [UROOM_W-1:0] vroom_lo;
  wire [DUTY_PROD_W-1:0] duty_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  // sum of two residues modulo 3
  function [RESIDUE_W-1:0] mod3_add;
    input [RESIDUE_W-1:0] a;
    input [RESIDUE_W-1:0] b;
    reg [RESIDUE_W:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      mod3_add = (sum >= 3'd3) ? sum[RESIDUE_W-1:0] - 2'd3 : sum[RESIDUE_W-1:0];
    end
  endfunction

  // every base-4 digit weighs 1 modulo 3, so the digits are summed in a
  // balanced tree, in place
  function [RESIDUE_W-1:0] mod3_of;
    input [DIGITS_W-1:0] value;
    reg [DIGITS_W-1:0] node;
    integer count;
    integer i;
    begin
      for (i = 0; i < DIGIT_N; i = i + 1) begin
        node[2*i+:2] = (value[2*i+:2] == 2'd3) ? 2'd0 : value[2*i+:2];
      end
      for (count = DIGIT_N >> 1; count > 0; count = count >> 1) begin
        for (i = 0; i < count; i = i + 1) begin
          node[2*i+:2] = mod3_add(node[4*i+:2], node[4*i+2+:2]);
        end
      end
      mod3_of = node[1:0];
    end
  endfunction

  function [RESIDUE_W-1:0] mod3_mul;
    input [RESIDUE_W-1:0] a;
    input [RESIDUE_W-1:0] b;
    begin
      if (a == 2'd0 || b == 2'd0) begin
        mod3_mul = 2'd0;
      end else if (a == 2'd1) begin
        mod3_mul = b;
      end else if (b == 2'd1) begin
        mod3_mul = a;
      end else begin
        mod3_mul = 2'd1;
      end
    end
  endfunction

  // edge 2: room from P to each output limit
  wire signed [UROOM_W-1:0] kp_wide = {{(UROOM_W - KE_W) {kp_e_i[KE_W-1]}}, kp_e_i};
  wire signed [UROOM_W-1:0] p_term = kp_wide <<< P_SHIFT;
  wire signed [UROOM_W-1:0] umax_wide = {
    {(UROOM_W - EVR_CMD_W - EVR_ACC_FRAC) {1'b0}}, cfg_umax_i, {EVR_ACC_FRAC{1'b0}}
  };
  wire signed [UROOM_W-1:0] umin_wide = {
    {(UROOM_W - EVR_CMD_W - EVR_ACC_FRAC) {1'b0}}, cfg_umin_i, {EVR_ACC_FRAC{1'b0}}
  };
  wire signed [UROOM_W-1:0] proom_hi_next = umax_wide - p_term;
  wire signed [UROOM_W-1:0] proom_lo_next = umin_wide - p_term;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proom_hi_s2 <= {UROOM_W{1'b0}};
      proom_lo_s2 <= {UROOM_W{1'b0}};
    end else if (vld_s1_i) begin
      proom_hi_s2 <= proom_hi_next;
      proom_lo_s2 <= proom_lo_next;
    end
  end

  // edge 4: p + i + d and its room to each output limit, side by side, with
  // the clamp left to edge 5
  // kp_e_i is read three stages after it loads, which is safe because it
  // holds until the next edge 1 a frame later
  wire signed [UROOM_W-1:0] integ_u_wide = {
    {(UROOM_W - EVR_INTEG_W) {integ_i[EVR_INTEG_W-1]}}, integ_i
  };
  wire signed [UROOM_W-1:0] dstate_u_wide = {
    {(UROOM_W - EVR_DSTATE_W) {dstate_i[EVR_DSTATE_W-1]}}, dstate_i
  };

  // only the bits below U_TOP of u are kept, so it is formed at that width
  assign u_sum = p_term[U_TOP-1:0] + integ_i[U_TOP-1:0] + dstate_i[U_TOP-1:0];
  assign uroom_hi = proom_hi_s2 - integ_u_wide - dstate_u_wide;
  assign uroom_lo = proom_lo_s2 - integ_u_wide - dstate_u_wide;

  // the anti-windup takes the clamp error of p + i, so that a derivative kick
  // in the clamp does not wind the integrator
  assign v_sum = p_term[U_TOP-1:0] + integ_i[U_TOP-1:0];
  assign vroom_hi = proom_hi_s2 - integ_u_wide;
  assign vroom_lo = proom_lo_s2 - integ_u_wide;

  wire u_above_next = uroom_hi[UROOM_W-1];
  wire u_under_next = !uroom_lo[UROOM_W-1] && |uroom_lo;
  wire v_under_next = !vroom_lo[UROOM_W-1] && |vroom_lo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_s4 <= {UI_W{1'b0}};
      u_above_s4 <= 1'b0;
      u_under_s4 <= 1'b0;
      vroom_hi_s4 <= {UROOM_HI_W{1'b0}};
      vroom_lo_s4 <= {UROOM_HI_W{1'b0}};
      v_under_s4 <= 1'b0;
      v_s4 <= {UC_W{1'b0}};
    end else if (vld_s3_i) begin
      u_s4 <= u_sum[U_TOP-1:U_LOW];
      u_above_s4 <= u_above_next;
      u_under_s4 <= u_under_next;
      vroom_hi_s4 <= vroom_hi[UROOM_W-1:EVR_ACC_FRAC];
      vroom_lo_s4 <= vroom_lo[UROOM_W-1:EVR_ACC_FRAC];
      v_under_s4 <= v_under_next;
      v_s4 <= v_sum;
    end
  end

  // edge 5: output clamp, duty product pieces, saturation error for the next
  // update
  wire u_over = u_above_s4 || u_crossed_i;

  reg [UI_W-1:0] ui;
  always @(*) begin
    if (u_over) begin
      ui = {cfg_umax_i, {UI_FRAC{1'b0}}};
    end else if (u_under_s4) begin
      ui = {cfg_umin_i, {UI_FRAC{1'b0}}};
    end else begin
      ui = u_s4;
    end
  end

  wire v_over = vroom_hi_s4[UROOM_HI_W-1] || u_crossed_i;

  // p + i clamped, for the anti-windup and the continuity recompute
  reg signed [UROOM_HI_W-1:0] satroom;
  always @(*) begin
    if (v_over) begin
      satroom = vroom_hi_s4;
      vc_o = {cfg_umax_i, {EVR_ACC_FRAC{1'b0}}};
    end else if (v_under_s4) begin
      satroom = vroom_lo_s4;
      vc_o = {cfg_umin_i, {EVR_ACC_FRAC{1'b0}}};
    end else begin
      satroom = {UROOM_HI_W{1'b0}};
      vc_o = v_s4;
    end
  end

  wire satroom_fits = &satroom[UROOM_HI_W-1:EVR_SATERR_W-1] | ~|satroom[UROOM_HI_W-1:EVR_SATERR_W-1];

  reg signed [EVR_SATERR_W-1:0] saterr_next;
  always @(*) begin
    if (!run_s0_i) begin
      saterr_next = {EVR_SATERR_W{1'b0}};
    end else if (satroom_fits) begin
      saterr_next = satroom[EVR_SATERR_W-1:0];
    end else begin
      saterr_next = {satroom[UROOM_HI_W-1], {(EVR_SATERR_W - 1) {~satroom[UROOM_HI_W-1]}}};
    end
  end

  // The product is taken in four pieces of 9 x 8 bits, because one of 18 x 8
  // bits did not close at the slow corner.
  wire [UI_HI_W-1:0] ui_hi = ui[UI_W-1:UI_LO_W];
  wire [UI_LO_W-1:0] ui_lo = ui[UI_LO_W-1:0];
  wire [FF_HI_W-1:0] factor_hi = factor_i[EVR_FF_W-1:FF_LO_W];
  wire [FF_LO_W-1:0] factor_lo = factor_i[FF_LO_W-1:0];
  wire [DUTY_HH_W-1:0] duty_hh_next = ui_hi * factor_hi;
  wire [DUTY_HL_W-1:0] duty_hl_next = ui_hi * factor_lo;
  wire [DUTY_LH_W-1:0] duty_lh_next = ui_lo * factor_hi;
  wire [DUTY_LL_W-1:0] duty_ll_next = ui_lo * factor_lo;

  // The pieces are checked by their residues modulo 3, which are taken from
  // the operands and not from the products, so that no tree follows the
  // multipliers. The clamp flags pick the residues of the command as well.
  wire [UI_W-1:0] umax_ui = {cfg_umax_i, {UI_FRAC{1'b0}}};
  wire [UI_W-1:0] umin_ui = {cfg_umin_i, {UI_FRAC{1'b0}}};
  wire [RESIDUE_W-1:0] umax_hi_res = mod3_of(
      {{(DIGITS_W - UI_HI_W) {1'b0}}, umax_ui[UI_W-1:UI_LO_W]}
  );
  wire [RESIDUE_W-1:0] umax_lo_res = mod3_of({{(DIGITS_W - UI_LO_W) {1'b0}}, umax_ui[UI_LO_W-1:0]});
  wire [RESIDUE_W-1:0] umin_hi_res = mod3_of(
      {{(DIGITS_W - UI_HI_W) {1'b0}}, umin_ui[UI_W-1:UI_LO_W]}
  );
  wire [RESIDUE_W-1:0] umin_lo_res = mod3_of({{(DIGITS_W - UI_LO_W) {1'b0}}, umin_ui[UI_LO_W-1:0]});
  wire [RESIDUE_W-1:0] u_hi_res = mod3_of({{(DIGITS_W - UI_HI_W) {1'b0}}, u_s4[UI_W-1:UI_LO_W]});
  wire [RESIDUE_W-1:0] u_lo_res = mod3_of({{(DIGITS_W - UI_LO_W) {1'b0}}, u_s4[UI_LO_W-1:0]});
  wire [RESIDUE_W-1:0] factor_hi_res = mod3_of({{(DIGITS_W - FF_HI_W) {1'b0}}, factor_hi});
  wire [RESIDUE_W-1:0] factor_lo_res = mod3_of({{(DIGITS_W - FF_LO_W) {1'b0}}, factor_lo});

  reg [RESIDUE_W-1:0] ui_hi_res;
  reg [RESIDUE_W-1:0] ui_lo_res;
  always @(*) begin
    if (u_over) begin
      ui_hi_res = umax_hi_res;
      ui_lo_res = umax_lo_res;
    end else if (u_under_s4) begin
      ui_hi_res = umin_hi_res;
      ui_lo_res = umin_lo_res;
    end else begin
      ui_hi_res = u_hi_res;
      ui_lo_res = u_lo_res;
    end
  end

  wire [RESIDUE_W-1:0] duty_hh_res_next = mod3_mul(ui_hi_res, factor_hi_res);
  wire [RESIDUE_W-1:0] duty_hl_res_next = mod3_mul(ui_hi_res, factor_lo_res);
  wire [RESIDUE_W-1:0] duty_lh_res_next = mod3_mul(ui_lo_res, factor_hi_res);
  wire [RESIDUE_W-1:0] duty_ll_res_next = mod3_mul(ui_lo_res, factor_lo_res);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_hh_s5 <= {DUTY_HH_W{1'b0}};
      duty_hl_s5 <= {DUTY_HL_W{1'b0}};
      duty_lh_s5 <= {DUTY_LH_W{1'b0}};
      duty_ll_s5 <= {DUTY_LL_W{1'b0}};
      duty_hh_res_s5 <= {RESIDUE_W{1'b0}};
      duty_hl_res_s5 <= {RESIDUE_W{1'b0}};
      duty_lh_res_s5 <= {RESIDUE_W{1'b0}};
      duty_ll_res_s5 <= {RESIDUE_W{1'b0}};
      saterr <= {EVR_SATERR_W{1'b0}};
    end else if (vld_s4_i) begin
      duty_hh_s5 <= duty_hh_next;
      duty_hl_s5 <= duty_hl_next;
      duty_lh_s5 <= duty_lh_next;
      duty_ll_s5 <= duty_ll_next;
      duty_hh_res_s5 <= duty_hh_res_next;
      duty_hl_res_s5 <= duty_hl_res_next;
      duty_lh_res_s5 <= duty_lh_res_next;
      duty_ll_res_s5 <= duty_ll_res_next;
      saterr <= saterr_next;
    end
  end

  // edge 6: duty product with the clamp compares beside it
  // the raw duty passes DMAX exactly when the product passes {DMAX, all ones}
  // the outer pieces do not overlap and are joined without an add
  wire signed [DROOM_W-1:0] duty_outer_term = {1'b0, duty_hh_s5, duty_ll_s5};
  wire signed [DROOM_W-1:0] duty_hl_term = {
    {(DROOM_W - DUTY_HL_W - UI_LO_W) {1'b0}}, duty_hl_s5, {UI_LO_W{1'b0}}
  };
  wire signed [DROOM_W-1:0] duty_lh_term = {
    {(DROOM_W - DUTY_LH_W - FF_LO_W) {1'b0}}, duty_lh_s5, {FF_LO_W{1'b0}}
  };
  wire signed [DROOM_W-1:0] dmax_edge = {
    {(DROOM_W - EVR_DUTY_W - DUTY_SHIFT) {1'b0}}, cfg_dmax_i, {DUTY_SHIFT{1'b1}}
  };
  wire signed [DROOM_W-1:0] dmin_edge = {
    {(DROOM_W - EVR_DUTY_W - DUTY_SHIFT) {1'b0}}, cfg_dmin_i, {DUTY_SHIFT{1'b0}}
  };

  assign duty_prod = {duty_hh_s5, duty_ll_s5} + duty_hl_term[DUTY_PROD_W-1:0] +
      duty_lh_term[DUTY_PROD_W-1:0];
  wire signed [DROOM_W-1:0] duty_above = dmax_edge - duty_outer_term - duty_hl_term - duty_lh_term;
  wire signed [DROOM_W-1:0] duty_below = duty_outer_term + duty_hl_term + duty_lh_term - dmin_edge;

  reg [EVR_DUTY_W-1:0] duty_next;
  always @(*) begin
    if (duty_above[DROOM_W-1] || d_crossed_i) begin
      duty_next = cfg_dmax_i;
    end else if (duty_below[DROOM_W-1]) begin
      duty_next = cfg_dmin_i;
    end else begin
      duty_next = duty_prod[EVR_DUTY_W+DUTY_SHIFT-1:DUTY_SHIFT];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_s6_o <= {EVR_DUTY_W{1'b0}};
    end else if (vld_s5_i) begin
      duty_s6_o <= duty_next;
    end
  end

  assign saterr_o = saterr;

  // shares of the parity groups of evr_pid, next and as held
  assign s2_parity_next_o = ^{proom_hi_next, proom_lo_next};
  assign s2_parity_seen_o = ^{proom_hi_s2, proom_lo_s2};

  assign s4_parity_next_o = ^{
    u_sum[U_TOP-1:U_LOW],
    u_above_next,
    u_under_next,
    vroom_hi[UROOM_W-1:EVR_ACC_FRAC],
    vroom_lo[UROOM_W-1:EVR_ACC_FRAC],
    v_under_next,
    v_sum
  };
  assign s4_parity_seen_o = ^{u_s4, u_above_s4, u_under_s4, vroom_hi_s4, vroom_lo_s4, v_under_s4, v_s4};

  assign s5_parity_next_o = ^saterr_next;
  assign s5_parity_seen_o = ^saterr;

  // residue check of the duty pieces, one group each
  assign duty_residue_bad_o = {
    mod3_of({{(DIGITS_W - DUTY_HH_W) {1'b0}}, duty_hh_s5}) != duty_hh_res_s5,
    mod3_of({{(DIGITS_W - DUTY_HL_W) {1'b0}}, duty_hl_s5}) != duty_hl_res_s5,
    mod3_of({{(DIGITS_W - DUTY_LH_W) {1'b0}}, duty_lh_s5}) != duty_lh_res_s5,
    mod3_of({{(DIGITS_W - DUTY_LL_W) {1'b0}}, duty_ll_s5}) != duty_ll_res_s5
  };

  assign cmd_parity_next_o = ^duty_next;
  assign cmd_parity_seen_o = ^duty_s6_o;

endmodule
