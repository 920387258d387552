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
  localparam integer FF_PIECE_W = EVR_FF_W / 2;
  localparam integer DUTY_PIECE_W = UI_W + FF_PIECE_W;
  localparam integer DUTY_PROD_W = UI_W + EVR_FF_W;
  localparam integer DUTY_SHIFT = EVR_FF_FRAC + UI_FRAC;
  localparam integer DROOM_W = DUTY_PROD_W + 1;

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
  reg [DUTY_PIECE_W-1:0] duty_hi_s5;
  reg [DUTY_PIECE_W-1:0] duty_lo_s5;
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

  wire [DUTY_PIECE_W-1:0] duty_hi_next = ui * factor_i[EVR_FF_W-1:FF_PIECE_W];
  wire [DUTY_PIECE_W-1:0] duty_lo_next = ui * factor_i[FF_PIECE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_hi_s5 <= {DUTY_PIECE_W{1'b0}};
      duty_lo_s5 <= {DUTY_PIECE_W{1'b0}};
      saterr <= {EVR_SATERR_W{1'b0}};
    end else if (vld_s4_i) begin
      duty_hi_s5 <= duty_hi_next;
      duty_lo_s5 <= duty_lo_next;
      saterr <= saterr_next;
    end
  end

  // edge 6: duty product with the clamp compares beside it
  // the raw duty passes DMAX exactly when the product passes {DMAX, all ones}
  wire signed [DROOM_W-1:0] duty_hi_term = {1'b0, duty_hi_s5, {FF_PIECE_W{1'b0}}};
  wire signed [DROOM_W-1:0] duty_lo_term = {{(DROOM_W - DUTY_PIECE_W) {1'b0}}, duty_lo_s5};
  wire signed [DROOM_W-1:0] dmax_edge = {
    {(DROOM_W - EVR_DUTY_W - DUTY_SHIFT) {1'b0}}, cfg_dmax_i, {DUTY_SHIFT{1'b1}}
  };
  wire signed [DROOM_W-1:0] dmin_edge = {
    {(DROOM_W - EVR_DUTY_W - DUTY_SHIFT) {1'b0}}, cfg_dmin_i, {DUTY_SHIFT{1'b0}}
  };

  assign duty_prod = {duty_hi_s5, {FF_PIECE_W{1'b0}}} + {{FF_PIECE_W{1'b0}}, duty_lo_s5};
  wire signed [DROOM_W-1:0] duty_above = dmax_edge - duty_hi_term - duty_lo_term;
  wire signed [DROOM_W-1:0] duty_below = duty_hi_term + duty_lo_term - dmin_edge;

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

  assign s5_parity_next_o = ^{duty_hi_next, duty_lo_next, saterr_next};
  assign s5_parity_seen_o = ^{duty_hi_s5, duty_lo_s5, saterr};

  assign cmd_parity_next_o = ^duty_next;
  assign cmd_parity_seen_o = ^duty_s6_o;

endmodule
