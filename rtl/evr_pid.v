module evr_pid (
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

  // Every product wider than 18 x 10 is taken in pieces at edge 1 and the
  // pieces are added in the next stage, because a whole 18 x 18 multiply does
  // not close at the slow corner.
  localparam integer PIECE_W = 9;
  localparam integer PIECE_LO_W = 8;

  // products
  localparam integer KE_W = EVR_COEF_W + EVR_ERR_W;
  localparam integer SAT_LO_W = PIECE_W;
  localparam integer SAT_HI_W = EVR_SATERR_W - SAT_LO_W;
  localparam integer KS_PIECE_W = EVR_COEF_W + PIECE_W;
  localparam integer DHALF_W = EVR_DSTATE_W - EVR_ALPHA_FRAC;
  localparam integer DHALF_HI_W = DHALF_W - PIECE_LO_W;
  localparam integer AD_PIECE_W = EVR_COEF_W + PIECE_W;
  localparam integer AD_PIECE_LO_W = EVR_COEF_W + PIECE_LO_W;
  localparam integer AD_HALF_W = EVR_COEF_W + DHALF_W;
  localparam integer ADLO_W = AD_HALF_W - EVR_ALPHA_FRAC;

  // alignment to the accumulator binary point
  localparam integer I_SHIFT = EVR_ACC_FRAC - EVR_KI_FRAC;
  localparam integer D_SHIFT = EVR_ACC_FRAC - EVR_KD_FRAC;
  localparam integer AW_SHIFT = EVR_ACC_FRAC - EVR_KAW_FRAC;

  // sums, each wide enough not to wrap before its clamp
  localparam integer IROOM_W = EVR_INTEG_W + 1;
  localparam integer INC_W = EVR_INTEG_W + 2;
  localparam integer ICAND_W = EVR_INTEG_W + 3;
  localparam integer DPART_W = EVR_SUM_W;
  localparam integer DHIGH_W = DPART_W - EVR_ALPHA_FRAC;
  localparam integer DFIT_W = EVR_DSTATE_W - EVR_ALPHA_FRAC;

  // p + i clamped, for the continuity recompute
  localparam integer UC_W = EVR_CMD_W + EVR_ACC_FRAC;

  // parity groups
  localparam integer PARITY_N = 8;
  localparam integer PAR_S0 = 0;
  localparam integer PAR_ERR = 1;
  localparam integer PAR_S2 = 2;
  localparam integer PAR_S3 = 3;
  localparam integer PAR_DSTATE = 4;
  localparam integer PAR_S4 = 5;
  localparam integer PAR_S5 = 6;
  localparam integer PAR_CMD = 7;
  localparam integer WRITER_PARITY_N = 9;

  // widths of the parity groups, the shares of the feed-forward and output
  // blocks apart
  localparam integer S1_N = 19;
  localparam integer S1_FF_N = 5;
  localparam integer S2_W = INC_W + DPART_W + ADLO_W + 3;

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

  // high part of the derivative sum that still fits the state
  localparam signed [DHIGH_W-1:0] DHIGH_MAX = (1 <<< (DFIT_W - 1)) - 1;
  localparam signed [DHIGH_W-1:0] DHIGH_MIN = -(1 <<< (DFIT_W - 1));

  // edge 0 capture
  reg run_s0;

  // pipeline strobes
  localparam integer STROBE_W = 6;
  wire [STROBE_W-1:0] strobes;
  wire strobe_mismatch;
  wire vld_s1 = strobes[0];
  wire vld_s2 = strobes[1];
  wire vld_s3 = strobes[2];
  wire vld_s4 = strobes[3];
  wire vld_s5 = strobes[4];

  // recursion state
  reg signed [EVR_ERR_W-1:0] err_prev;
  reg signed [EVR_INTEG_W-1:0] integ;
  reg signed [EVR_DSTATE_W-1:0] dstate;
  wire signed [EVR_SATERR_W-1:0] saterr;

  // integrator writers
  wire [EVR_INTEG_W-1:0] integ_base;
  wire ki_on;
  wire kaw_on;
  wire ki_slow;
  wire ki_round;
  wire restore;
  wire [EVR_DSTATE_W-1:0] restore_dstate;
  wire [EVR_ERR_W-1:0] restore_err;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EVR_INTEG_W-1:0] recompute;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UC_W-1:0] vc;
  wire [WRITER_PARITY_N-1:0] writer_parity_err;

  // edge 1
  reg signed [KE_W-1:0] kp_e_s1;
  reg signed [KE_W-1:0] ki_e_s1;
  reg signed [KE_W-1:0] kd_e_s1;
  reg signed [KE_W-1:0] kd_eprev_s1;
  reg signed [KS_PIECE_W-1:0] kaw_shi_s1;
  reg signed [KS_PIECE_W-1:0] kaw_slo_s1;
  reg signed [AD_PIECE_W-1:0] alpha_dhh_s1;
  reg signed [AD_PIECE_LO_W-1:0] alpha_dhl_s1;
  reg signed [AD_PIECE_W-1:0] alpha_dlh_s1;
  reg signed [AD_PIECE_LO_W-1:0] alpha_dll_s1;
  reg signed [IROOM_W-1:0] iroom_hi_s1;
  reg signed [IROOM_W-1:0] iroom_lo_s1;
  reg u_crossed_s1;
  reg d_crossed_s1;

  // feed-forward factor, loaded at edge 2
  wire [EVR_FF_W-1:0] factor;
  wire s0_parity_ff_next;
  wire s0_parity_ff_seen;
  wire [S1_FF_N-1:0] s1_parity_ff_next;
  wire [S1_FF_N-1:0] s1_parity_ff_seen;
  wire s2_parity_ff_next;
  wire s2_parity_ff_seen;
  wire s3_parity_ff_next;
  wire s3_parity_ff_seen;

  // edge 2
  reg signed [INC_W-1:0] integ_inc_s2;
  reg signed [DPART_W-1:0] dpart_hi_s2;
  reg signed [ADLO_W-1:0] dpart_lo_s2;
  reg dfit_s2;
  reg dfit_up_s2;
  reg dfit_down_s2;

  // output clamp and duty, edges 2 to 6
  wire s2_parity_out_next;
  wire s2_parity_out_seen;
  wire s4_parity_next;
  wire s4_parity_seen;
  wire s5_parity_next;
  wire s5_parity_seen;
  wire cmd_parity_next;
  wire cmd_parity_seen;

  // full-width products and sums of which only a slice is kept: the low bits
  // fall below the binary point, and the top bits of a term in range are sign
  // copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [KS_PIECE_W:0] kaw_slo_full;
  wire signed [AD_PIECE_LO_W:0] alpha_dhl_full;
  wire signed [AD_PIECE_W:0] alpha_dlh_full;
  wire signed [AD_PIECE_LO_W:0] alpha_dll_full;
  wire signed [AD_HALF_W-1:0] alpha_dlo_sum;
  wire signed [ICAND_W-1:0] integ_cand;
  /* verilator lint_on UNUSEDSIGNAL */

  // edge 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_s0 <= 1'b0;
    end else if (upd_i) begin
      run_s0 <= run_i;
    end
  end

  // the strobes are triplicated because a stray one re-clocks a stage with stale
  // operands. Every copy reloads each clock, so a copy that differs is repaired at
  // the next edge and its mismatch is not reported.
  evr_tmr_reg #(
      .WIDTH(STROBE_W)
  ) u_strobes (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i({strobes[STROBE_W-2:0], upd_s0_i}),
      .q_o(strobes),
      .mismatch_o(strobe_mismatch)
  );

  assign pid_vld_s6_o = strobes[5];

  // edge 1: product pieces
  // kd x (e[n] - e[n-1]) is taken as two products, so that no subtract sits in
  // front of the multiply
  // a held or written integrator takes no Ki or Kaw term, so the operands are
  // zeroed in front of the multipliers
  wire signed [EVR_ERR_W-1:0] err = err_s0_i;
  wire signed [EVR_ERR_W-1:0] err_ki = ki_on ? err : {EVR_ERR_W{1'b0}};
  wire signed [EVR_SATERR_W-1:0] saterr_aw = kaw_on ? saterr : {EVR_SATERR_W{1'b0}};
  wire signed [SAT_HI_W-1:0] saterr_hi = saterr_aw[EVR_SATERR_W-1:SAT_LO_W];
  wire signed [SAT_LO_W:0] saterr_lo = {1'b0, saterr_aw[SAT_LO_W-1:0]};
  wire signed [DHALF_HI_W-1:0] dstate_hh = dstate[EVR_DSTATE_W-1:EVR_ALPHA_FRAC+PIECE_LO_W];
  wire signed [PIECE_LO_W:0] dstate_hl = {1'b0, dstate[EVR_ALPHA_FRAC+PIECE_LO_W-1:EVR_ALPHA_FRAC]};
  wire signed [PIECE_W:0] dstate_lh = {1'b0, dstate[EVR_ALPHA_FRAC-1:PIECE_LO_W]};
  wire signed [PIECE_LO_W:0] dstate_ll = {1'b0, dstate[PIECE_LO_W-1:0]};

  assign kaw_slo_full   = $signed(cfg_kaw_i) * saterr_lo;
  assign alpha_dhl_full = $signed(cfg_alpha_i) * dstate_hl;
  assign alpha_dlh_full = $signed(cfg_alpha_i) * dstate_lh;
  assign alpha_dll_full = $signed(cfg_alpha_i) * dstate_ll;

  // edge 1: integrator room to each limit, from the base
  wire signed [EVR_LIMIT_W-1:0] imax = cfg_imax_i;
  wire signed [EVR_LIMIT_W-1:0] imin = cfg_imin_i;
  wire signed [IROOM_W-1:0] imax_wide = {
    {(IROOM_W - EVR_LIMIT_W - EVR_ACC_FRAC) {imax[EVR_LIMIT_W-1]}}, imax, {EVR_ACC_FRAC{1'b0}}
  };
  wire signed [IROOM_W-1:0] imin_wide = {
    {(IROOM_W - EVR_LIMIT_W - EVR_ACC_FRAC) {imin[EVR_LIMIT_W-1]}}, imin, {EVR_ACC_FRAC{1'b0}}
  };
  wire signed [IROOM_W-1:0] integ_room = {
    {(IROOM_W - EVR_INTEG_W) {integ_base[EVR_INTEG_W-1]}}, integ_base
  };

  // a rollback that is not dropped for the start value also replaces D[n-1]
  // and e[n-1], at the edge 0 that takes its base
  wire restore_take = upd_i && run_i && restore;
  wire err_prev_en = restore_take || upd_s0_i;
  wire [EVR_ERR_W-1:0] err_prev_next = restore_take ? restore_err : err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_prev <= {EVR_ERR_W{1'b0}};
    end else if (restore_take) begin
      err_prev <= restore_err;
    end else if (upd_s0_i) begin
      err_prev <= err;
    end
  end

  wire signed [KE_W-1:0] kp_e_next = $signed(cfg_kp_i) * err;
  wire signed [KE_W-1:0] ki_e_next = $signed(cfg_ki_i) * err_ki;
  wire signed [KE_W-1:0] kd_e_next = $signed(cfg_kd_i) * err;
  wire signed [KE_W-1:0] kd_eprev_next = $signed(cfg_kd_i) * err_prev;
  wire signed [KS_PIECE_W-1:0] kaw_shi_next = $signed(cfg_kaw_i) * saterr_hi;
  wire signed [AD_PIECE_W-1:0] alpha_dhh_next = $signed(cfg_alpha_i) * dstate_hh;
  wire signed [IROOM_W-1:0] iroom_hi_next = imax_wide - integ_room;
  wire signed [IROOM_W-1:0] iroom_lo_next = integ_room - imin_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kp_e_s1 <= {KE_W{1'b0}};
      ki_e_s1 <= {KE_W{1'b0}};
      kd_e_s1 <= {KE_W{1'b0}};
      kd_eprev_s1 <= {KE_W{1'b0}};
      kaw_shi_s1 <= {KS_PIECE_W{1'b0}};
      kaw_slo_s1 <= {KS_PIECE_W{1'b0}};
      alpha_dhh_s1 <= {AD_PIECE_W{1'b0}};
      alpha_dhl_s1 <= {AD_PIECE_LO_W{1'b0}};
      alpha_dlh_s1 <= {AD_PIECE_W{1'b0}};
      alpha_dll_s1 <= {AD_PIECE_LO_W{1'b0}};
      iroom_hi_s1 <= {IROOM_W{1'b0}};
      iroom_lo_s1 <= {IROOM_W{1'b0}};
      u_crossed_s1 <= 1'b0;
      d_crossed_s1 <= 1'b0;
    end else if (upd_s0_i) begin
      kp_e_s1 <= kp_e_next;
      ki_e_s1 <= ki_e_next;
      kd_e_s1 <= kd_e_next;
      kd_eprev_s1 <= kd_eprev_next;
      kaw_shi_s1 <= kaw_shi_next;
      kaw_slo_s1 <= kaw_slo_full[KS_PIECE_W-1:0];
      alpha_dhh_s1 <= alpha_dhh_next;
      alpha_dhl_s1 <= alpha_dhl_full[AD_PIECE_LO_W-1:0];
      alpha_dlh_s1 <= alpha_dlh_full[AD_PIECE_W-1:0];
      alpha_dll_s1 <= alpha_dll_full[AD_PIECE_LO_W-1:0];
      iroom_hi_s1 <= iroom_hi_next;
      iroom_lo_s1 <= iroom_lo_next;
      u_crossed_s1 <= cfg_umin_i > cfg_umax_i;
      d_crossed_s1 <= cfg_dmin_i > cfg_dmax_i;
    end
  end

  evr_pid_ff u_ff (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .vld_s1_i(vld_s1),
      .vld_s2_i(vld_s2),
      .vin_i(vin_i),
      .cfg_vin_nom_i(cfg_vin_nom_i),
      .cfg_ff_en_i(cfg_ff_en_i),
      .factor_o(factor),
      .s0_parity_next_o(s0_parity_ff_next),
      .s0_parity_seen_o(s0_parity_ff_seen),
      .s1_parity_next_o(s1_parity_ff_next),
      .s1_parity_seen_o(s1_parity_ff_seen),
      .s2_parity_next_o(s2_parity_ff_next),
      .s2_parity_seen_o(s2_parity_ff_seen),
      .s3_parity_next_o(s3_parity_ff_next),
      .s3_parity_seen_o(s3_parity_ff_seen)
  );

  // edge 2: integrator increment
  wire signed [INC_W-1:0] ki_wide = {{(INC_W - KE_W) {ki_e_s1[KE_W-1]}}, ki_e_s1};
  wire signed [INC_W-1:0] kaw_hi_wide = {
    {(INC_W - KS_PIECE_W) {kaw_shi_s1[KS_PIECE_W-1]}}, kaw_shi_s1
  };
  wire signed [INC_W-1:0] kaw_lo_wide = {
    {(INC_W - KS_PIECE_W) {kaw_slo_s1[KS_PIECE_W-1]}}, kaw_slo_s1
  };
  wire signed [INC_W-1:0] ki_cut_term = ki_wide >>> (EVR_GUARD_SHIFT - I_SHIFT);
  wire signed [INC_W-1:0] ki_full_term = ki_wide <<< I_SHIFT;
  wire signed [INC_W-1:0] kaw_hi_term = kaw_hi_wide <<< (SAT_LO_W + AW_SHIFT);
  wire signed [INC_W-1:0] kaw_lo_term = kaw_lo_wide <<< AW_SHIFT;
  wire signed [INC_W-1:0] ki_round_term = {{(INC_W - 1) {1'b0}}, ki_round};

  // edge 2: derivative in two parts, the high half of alpha x D with the kd
  // terms, and the low half of alpha x D below its binary point
  wire signed [DPART_W-1:0] alpha_dhh_wide = {
    {(DPART_W - AD_PIECE_W) {alpha_dhh_s1[AD_PIECE_W-1]}}, alpha_dhh_s1
  };
  wire signed [DPART_W-1:0] alpha_dhl_term = {
    {(DPART_W - AD_PIECE_LO_W) {alpha_dhl_s1[AD_PIECE_LO_W-1]}}, alpha_dhl_s1
  };
  wire signed [DPART_W-1:0] kd_e_wide = {{(DPART_W - KE_W) {kd_e_s1[KE_W-1]}}, kd_e_s1};
  wire signed [DPART_W-1:0] kd_eprev_wide = {{(DPART_W - KE_W) {kd_eprev_s1[KE_W-1]}}, kd_eprev_s1};
  wire signed [DPART_W-1:0] alpha_dhh_term = alpha_dhh_wide <<< PIECE_LO_W;
  wire signed [DPART_W-1:0] kd_e_term = kd_e_wide <<< D_SHIFT;
  wire signed [DPART_W-1:0] kd_eprev_term = kd_eprev_wide <<< D_SHIFT;
  wire signed [AD_HALF_W-1:0] alpha_dlh_wide = {
    {(AD_HALF_W - AD_PIECE_W) {alpha_dlh_s1[AD_PIECE_W-1]}}, alpha_dlh_s1
  };
  wire signed [AD_HALF_W-1:0] alpha_dll_term = {
    {(AD_HALF_W - AD_PIECE_LO_W) {alpha_dll_s1[AD_PIECE_LO_W-1]}}, alpha_dll_s1
  };
  wire signed [AD_HALF_W-1:0] alpha_dlh_term = alpha_dlh_wide <<< PIECE_LO_W;

  wire signed [DPART_W-1:0] dpart_hi = alpha_dhh_term + alpha_dhl_term + kd_e_term - kd_eprev_term;
  assign alpha_dlo_sum = alpha_dlh_term + alpha_dll_term;

  // D[n] is dpart_hi + dpart_lo saturated to the state width. Above the alpha
  // binary point that sum is the high part of dpart_hi moved by -1, 0 or +1,
  // so whether each of the three fits is settled here and at edge 3 the low
  // carry only picks one. The saturation select is then ready long before the
  // sum, which keeps its fan-out off the end of the carry chain.
  wire signed [DHIGH_W-1:0] dpart_high = dpart_hi[DPART_W-1:EVR_ALPHA_FRAC];
  wire dhigh_fits = &dpart_high[DHIGH_W-1:DFIT_W-1] | ~|dpart_high[DHIGH_W-1:DFIT_W-1];
  wire dhigh_up_fits = (dhigh_fits && dpart_high != DHIGH_MAX) || dpart_high == DHIGH_MIN - 1;
  wire dhigh_down_fits = (dhigh_fits && dpart_high != DHIGH_MIN) || dpart_high == DHIGH_MAX + 1;

  // both increments are summed and the mark only picks one, so that it stays
  // off the carry chain and the parity tree behind it
  wire signed [INC_W-1:0] kaw_term = kaw_hi_term + kaw_lo_term;
  wire signed [INC_W-1:0] integ_inc_full = ki_full_term + kaw_term;
  wire signed [INC_W-1:0] integ_inc_cut = ki_cut_term + kaw_term + ki_round_term;
  wire integ_inc_full_parity = ^integ_inc_full;
  wire integ_inc_cut_parity = ^integ_inc_cut;
  wire signed [INC_W-1:0] integ_inc_next = ki_slow ? integ_inc_cut : integ_inc_full;
  wire integ_inc_parity = ki_slow ? integ_inc_cut_parity : integ_inc_full_parity;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_inc_s2 <= {INC_W{1'b0}};
      dpart_hi_s2 <= {DPART_W{1'b0}};
      dpart_lo_s2 <= {ADLO_W{1'b0}};
      dfit_s2 <= 1'b0;
      dfit_up_s2 <= 1'b0;
      dfit_down_s2 <= 1'b0;
    end else if (vld_s1) begin
      integ_inc_s2 <= integ_inc_next;
      dpart_hi_s2 <= dpart_hi;
      dpart_lo_s2 <= alpha_dlo_sum[AD_HALF_W-1:EVR_ALPHA_FRAC];
      dfit_s2 <= dhigh_fits;
      dfit_up_s2 <= dhigh_up_fits;
      dfit_down_s2 <= dhigh_down_fits;
    end
  end

  // edge 3: integrator add, its limit compares taken beside it from the rooms
  wire signed [ICAND_W-1:0] integ_wide = {
    {(ICAND_W - EVR_INTEG_W) {integ_base[EVR_INTEG_W-1]}}, integ_base
  };
  wire signed [ICAND_W-1:0] inc_wide = {{(ICAND_W - INC_W) {integ_inc_s2[INC_W-1]}}, integ_inc_s2};
  wire signed [ICAND_W-1:0] iroom_hi_wide = {
    {(ICAND_W - IROOM_W) {iroom_hi_s1[IROOM_W-1]}}, iroom_hi_s1
  };
  wire signed [ICAND_W-1:0] iroom_lo_wide = {
    {(ICAND_W - IROOM_W) {iroom_lo_s1[IROOM_W-1]}}, iroom_lo_s1
  };

  assign integ_cand = integ_wide + inc_wide;
  wire signed [ICAND_W-1:0] integ_above = iroom_hi_wide - inc_wide;
  wire signed [ICAND_W-1:0] integ_below = iroom_lo_wide + inc_wide;
  wire integ_limits_crossed = imin > imax;

  reg signed [EVR_INTEG_W-1:0] integ_accum;
  always @(*) begin
    if (integ_above[ICAND_W-1] || integ_limits_crossed) begin
      integ_accum = imax_wide[EVR_INTEG_W-1:0];
    end else if (integ_below[ICAND_W-1]) begin
      integ_accum = imin_wide[EVR_INTEG_W-1:0];
    end else begin
      integ_accum = integ_cand[EVR_INTEG_W-1:0];
    end
  end

  wire signed [EVR_LIMIT_W-1:0] istart = cfg_integ_start_i;
  reg signed  [EVR_LIMIT_W-1:0] istart_clamped;
  always @(*) begin
    if (istart > imax || integ_limits_crossed) begin
      istart_clamped = imax;
    end else if (istart < imin) begin
      istart_clamped = imin;
    end else begin
      istart_clamped = istart;
    end
  end

  wire signed [EVR_INTEG_W-1:0] integ_start = {
    {(EVR_INTEG_W - EVR_LIMIT_W - EVR_ACC_FRAC) {istart_clamped[EVR_LIMIT_W-1]}},
    istart_clamped,
    {EVR_ACC_FRAC{1'b0}}
  };

  // the start value outranks every other writer
  reg signed [EVR_INTEG_W-1:0] integ_next;
  always @(*) begin
    if (!run_s0) begin
      integ_next = integ_start;
    end else begin
      integ_next = integ_accum;
    end
  end

  // edge 3: derivative filter, saturated to the state width
  wire signed [EVR_DSTATE_W-1:0] dpart_lo_wide = {
    {(EVR_DSTATE_W - ADLO_W) {dpart_lo_s2[ADLO_W-1]}}, dpart_lo_s2
  };
  wire signed [EVR_DSTATE_W-1:0] dstate_sum = dpart_hi_s2[EVR_DSTATE_W-1:0] + dpart_lo_wide;
  wire [EVR_ALPHA_FRAC:0] dlow_sum = {1'b0, dpart_hi_s2[EVR_ALPHA_FRAC-1:0]} +
      {1'b0, dpart_lo_s2[EVR_ALPHA_FRAC-1:0]};
  wire dlow_carry = dlow_sum[EVR_ALPHA_FRAC];
  wire dpart_lo_neg = dpart_lo_s2[ADLO_W-1];
  wire dpart_hi_neg = dpart_hi_s2[DPART_W-1];

  reg dstate_fits;
  always @(*) begin
    if (dlow_carry == dpart_lo_neg) begin
      dstate_fits = dfit_s2;
    end else if (dlow_carry) begin
      dstate_fits = dfit_up_s2;
    end else begin
      dstate_fits = dfit_down_s2;
    end
  end

  reg signed [EVR_DSTATE_W-1:0] dstate_next;
  always @(*) begin
    if (!run_s0) begin
      dstate_next = {EVR_DSTATE_W{1'b0}};
    end else if (!ki_on) begin
      dstate_next = dstate;
    end else if (dstate_fits) begin
      dstate_next = dstate_sum;
    end else begin
      dstate_next = {dpart_hi_neg, {(EVR_DSTATE_W - 1) {~dpart_hi_neg}}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ <= {EVR_INTEG_W{1'b0}};
    end else if (vld_s2) begin
      integ <= integ_next;
    end
  end

  wire dstate_en = restore_take || vld_s2;
  wire [EVR_DSTATE_W-1:0] dstate_write = restore_take ? restore_dstate : dstate_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dstate <= {EVR_DSTATE_W{1'b0}};
    end else if (dstate_en) begin
      dstate <= dstate_write;
    end
  end

  assign pid_integ_o  = integ;
  assign pid_dstate_o = dstate;

  // residue checks of the four duty product pieces, each followed as a group
  localparam integer RESIDUE_N = 4;
  wire [RESIDUE_N-1:0] duty_residue_bad;

  evr_pid_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .vld_s1_i(vld_s1),
      .vld_s3_i(vld_s3),
      .vld_s4_i(vld_s4),
      .vld_s5_i(vld_s5),
      .run_s0_i(run_s0),
      .kp_e_i(kp_e_s1),
      .integ_i(integ),
      .dstate_i(dstate),
      .cfg_umax_i(cfg_umax_i),
      .cfg_umin_i(cfg_umin_i),
      .u_crossed_i(u_crossed_s1),
      .cfg_dmin_i(cfg_dmin_i),
      .cfg_dmax_i(cfg_dmax_i),
      .d_crossed_i(d_crossed_s1),
      .factor_i(factor),
      .vc_o(vc),
      .saterr_o(saterr),
      .duty_s6_o(pid_duty_s6_o),
      .s2_parity_next_o(s2_parity_out_next),
      .s2_parity_seen_o(s2_parity_out_seen),
      .s4_parity_next_o(s4_parity_next),
      .s4_parity_seen_o(s4_parity_seen),
      .s5_parity_next_o(s5_parity_next),
      .s5_parity_seen_o(s5_parity_seen),
      .duty_residue_bad_o(duty_residue_bad),
      .cmd_parity_next_o(cmd_parity_next),
      .cmd_parity_seen_o(cmd_parity_seen)
  );

  assign pid_saterr_o = saterr;

  evr_pid_writer u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .vld_s4_i(vld_s4),
      .vld_s5_i(vld_s5),
      .vld_s6_i(pid_vld_s6_o),
      .run_s0_i(run_s0),
      .regulate_i(regulate_i),
      .cfg_dvid_slew_i(cfg_dvid_slew_i),
      .ref_value_i(ref_value_i),
      .cfg_vid_i(cfg_vid_i),
      .err_now_i(err_s0_i),
      .ki_lsb_i(cfg_ki_i[0]),
      .tre_active_i(tre_active_i),
      .tre_handback_i(tre_handback_i),
      .tre_preset_i(tre_preset_i),
      .rpr_rollback_i(rpr_rollback_i),
      .rpr_rollback_integ_i(rpr_rollback_integ_i),
      .rpr_rollback_dstate_i(rpr_rollback_dstate_i),
      .rpr_rollback_err_i(rpr_rollback_err_i),
      .rpr_rollback_guard_i(rpr_rollback_guard_i),
      .restore_take_i(restore_take),
      .regs_recompute_i(regs_recompute_i),
      .cfg_next_kp_i(cfg_next_kp_i),
      .cfg_next_imax_i(cfg_next_imax_i),
      .cfg_next_imin_i(cfg_next_imin_i),
      .vc_i(vc),
      .err_i(err_prev),
      .integ_i(integ),
      .base_o(integ_base),
      .ki_on_o(ki_on),
      .kaw_on_o(kaw_on),
      .ki_slow_o(ki_slow),
      .ki_round_s1(ki_round),
      .guard_o(pid_guard_o),
      .recompute_o(recompute),
      .restore_o(restore),
      .restore_dstate_o(restore_dstate),
      .restore_err_o(restore_err),
      .parity_err_o(writer_parity_err)
  );

  // parity groups, each loaded from the values written and compared with the
  // registers every clock. The edge-1 registers take one bit each, so that the
  // tree after each product stays short.
  wire [S1_N-1:0] s1_next = {
    ^kp_e_next,
    ^ki_e_next,
    ^kd_e_next,
    ^kd_eprev_next,
    ^kaw_shi_next,
    ^kaw_slo_full[KS_PIECE_W-1:0],
    ^alpha_dhh_next,
    ^alpha_dhl_full[AD_PIECE_LO_W-1:0],
    ^alpha_dlh_full[AD_PIECE_W-1:0],
    ^alpha_dll_full[AD_PIECE_LO_W-1:0],
    ^iroom_hi_next,
    ^iroom_lo_next,
    (cfg_umin_i > cfg_umax_i),
    (cfg_dmin_i > cfg_dmax_i),
    s1_parity_ff_next
  };
  wire [S1_N-1:0] s1_seen = {
    ^kp_e_s1,
    ^ki_e_s1,
    ^kd_e_s1,
    ^kd_eprev_s1,
    ^kaw_shi_s1,
    ^kaw_slo_s1,
    ^alpha_dhh_s1,
    ^alpha_dhl_s1,
    ^alpha_dlh_s1,
    ^alpha_dll_s1,
    ^iroom_hi_s1,
    ^iroom_lo_s1,
    ^u_crossed_s1,
    ^d_crossed_s1,
    s1_parity_ff_seen
  };

  wire [S2_W-INC_W-1:0] s2_rest_next = {
    dpart_hi, alpha_dlo_sum[AD_HALF_W-1:EVR_ALPHA_FRAC], dhigh_fits, dhigh_up_fits, dhigh_down_fits
  };
  wire [S2_W-1:0] s2_q = {
    integ_inc_s2, dpart_hi_s2, dpart_lo_s2, dfit_s2, dfit_up_s2, dfit_down_s2
  };

  wire [PARITY_N-1:0] parity_write;
  wire [PARITY_N-1:0] parity_next;
  wire [PARITY_N-1:0] parity_seen;

  assign parity_write[PAR_S0] = upd_i;
  assign parity_write[PAR_ERR] = err_prev_en;
  assign parity_write[PAR_S2] = vld_s1;
  assign parity_write[PAR_S3] = vld_s2;
  assign parity_write[PAR_DSTATE] = dstate_en;
  assign parity_write[PAR_S4] = vld_s3;
  assign parity_write[PAR_S5] = vld_s4;
  assign parity_write[PAR_CMD] = vld_s5;

  assign parity_next[PAR_S0] = run_i ^ s0_parity_ff_next;
  assign parity_next[PAR_ERR] = ^err_prev_next;
  assign parity_next[PAR_S2] = integ_inc_parity ^ (^s2_rest_next) ^ s2_parity_ff_next ^
      s2_parity_out_next;
  assign parity_next[PAR_S3] = ^integ_next ^ s3_parity_ff_next;
  assign parity_next[PAR_DSTATE] = ^dstate_write;
  assign parity_next[PAR_S4] = s4_parity_next;
  assign parity_next[PAR_S5] = s5_parity_next;
  assign parity_next[PAR_CMD] = cmd_parity_next;

  assign parity_seen[PAR_S0] = run_s0 ^ s0_parity_ff_seen;
  assign parity_seen[PAR_ERR] = ^err_prev;
  assign parity_seen[PAR_S2] = ^s2_q ^ s2_parity_ff_seen ^ s2_parity_out_seen;
  assign parity_seen[PAR_S3] = ^integ ^ s3_parity_ff_seen;
  assign parity_seen[PAR_DSTATE] = ^dstate;
  assign parity_seen[PAR_S4] = s4_parity_seen;
  assign parity_seen[PAR_S5] = s5_parity_seen;
  assign parity_seen[PAR_CMD] = cmd_parity_seen;

  // the feed-forward factor resets to 1.0, which has odd parity
  localparam integer GROUP_N = PARITY_N + S1_N;
  localparam [GROUP_N-1:0] PARITY_RESET = 1 << PAR_S2;

  evr_pid_check #(
      .GROUP_N(GROUP_N),
      .OTHER_N(RESIDUE_N + WRITER_PARITY_N),
      .RESET_PARITY(PARITY_RESET)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .write_i({{S1_N{upd_s0_i}}, parity_write}),
      .parity_next_i({s1_next, parity_next}),
      .parity_seen_i({s1_seen, parity_seen}),
      .other_bad_i({duty_residue_bad, writer_parity_err}),
      .report_i(vld_s5),
      .state_err_o(pid_state_err_o)
  );

endmodule
