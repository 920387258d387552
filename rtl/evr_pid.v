module evr_pid (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        upd_i,
    input  wire        upd_s0_i,
    input  wire [ 8:0] err_s0_i,
    input  wire        run_i,
    input  wire [ 9:0] vin_i,
    input  wire [17:0] cfg_kp_i,
    input  wire [17:0] cfg_ki_i,
    input  wire [17:0] cfg_kd_i,
    input  wire [17:0] cfg_alpha_i,
    input  wire [17:0] cfg_kaw_i,
    input  wire [17:0] cfg_imax_i,
    input  wire [17:0] cfg_imin_i,
    input  wire [15:0] cfg_umax_i,
    input  wire [15:0] cfg_umin_i,
    input  wire [17:0] cfg_integ_start_i,
    input  wire [ 9:0] cfg_vin_nom_i,
    input  wire        cfg_ff_en_i,
    input  wire [15:0] cfg_dmin_i,
    input  wire [15:0] cfg_dmax_i,
    output reg  [15:0] pid_duty_s5_o,
    output reg         pid_vld_s5_o,
    output wire [35:0] pid_integ_o
);

  `include "evr_formats.vh"

  // product widths
  localparam integer DERR_W = EVR_ERR_W + 1;
  localparam integer KE_W = EVR_COEF_W + EVR_ERR_W;
  localparam integer KDE_W = EVR_COEF_W + DERR_W;
  localparam integer KS_W = EVR_COEF_W + EVR_SATERR_W;
  localparam integer DHALF_W = EVR_DSTATE_W - EVR_ALPHA_FRAC;
  localparam integer AD_W = EVR_COEF_W + DHALF_W;
  localparam integer ADLO_W = AD_W - EVR_ALPHA_FRAC;

  // alignment to the accumulator binary point
  localparam integer P_SHIFT = EVR_ACC_FRAC - EVR_KP_FRAC;
  localparam integer I_SHIFT = EVR_ACC_FRAC - EVR_KI_FRAC;
  localparam integer D_SHIFT = EVR_ACC_FRAC - EVR_KD_FRAC;
  localparam integer AW_SHIFT = EVR_ACC_FRAC - EVR_KAW_FRAC;

  // wide enough that no sum wraps before its clamp
  localparam integer WIDE_W = EVR_SUM_W + 2;
  localparam integer ROOM_W = WIDE_W - EVR_ACC_FRAC;

  // feed-forward
  localparam integer ROM_INDEX_W = 6;
  localparam integer ROM_STEP_W = 16;
  localparam integer ROM_FRAC_W = 4;
  localparam integer INTERP_W = ROM_STEP_W + ROM_FRAC_W;
  localparam integer FFPROD_W = EVR_VIN_W + EVR_RECIP_W;
  localparam integer FFPROD_SHIFT = 10;
  localparam integer UI_FRAC = 2;
  localparam integer UI_W = EVR_CMD_W + UI_FRAC;
  localparam integer RAW_W = UI_W + EVR_FF_W - EVR_FF_FRAC - UI_FRAC;

  localparam [EVR_FF_W-1:0] FF_ONE = EVR_FF_ONE[EVR_FF_W-1:0];
  localparam [EVR_FF_W-1:0] FF_MAX = {EVR_FF_W{1'b1}};
  localparam [EVR_VIN_W-1:0] VIN_FLOOR = EVR_RECIP_VMIN[EVR_VIN_W-1:0];

  // edge 0 captures
  reg run_s0;
  reg [EVR_VIN_W-1:0] vin_s0;
  reg [EVR_RECIP_W-1:0] recip_s0;
  reg recip_ok_s0;

  // pipeline strobes
  reg vld_s1;
  reg vld_s2;
  reg vld_s3;
  reg vld_s4;

  // recursion state
  reg signed [EVR_ERR_W-1:0] err_prev;
  reg signed [EVR_INTEG_W-1:0] integ;
  reg signed [EVR_DSTATE_W-1:0] dstate;
  reg signed [EVR_SATERR_W-1:0] saterr;

  // edge 1 products
  reg signed [KE_W-1:0] kp_e_s1;
  reg signed [KE_W-1:0] ki_e_s1;
  reg signed [KDE_W-1:0] kd_de_s1;
  reg signed [KS_W-1:0] kaw_s_s1;
  reg signed [AD_W-1:0] alpha_dhi_s1;
  reg signed [ADLO_W-1:0] alpha_dlo_s1;
  reg [FFPROD_W-FFPROD_SHIFT-1:0] ffprod_s1;

  // reciprocal interpolation, off the update path
  reg [EVR_RECIP_W-1:0] recip_base_s1;
  reg [ROM_STEP_W-1:0] recip_step_s1;
  reg [ROM_FRAC_W-1:0] recip_frac_s1;
  reg [EVR_RECIP_W-1:0] recip_base_s2;
  reg [ROM_STEP_W-1:0] recip_drop_s2;
  reg [EVR_RECIP_W-1:0] recip_next;
  reg recip_next_ok;

  // later stages
  reg [EVR_FF_W-1:0] factor_s2;
  reg [UI_W-1:0] ui_s3;
  reg signed [ROOM_W-1:0] satroom_s3;
  reg [RAW_W-1:0] duty_raw_s4;

  // these full-width results are only partly used: low bits fall below the
  // kept binary point, and the top bits of a sum in range are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AD_W-1:0] alpha_dlo;
  wire [FFPROD_W-1:0] ffprod;
  wire [INTERP_W-1:0] recip_interp;
  wire signed [WIDE_W-1:0] integ_cand;
  wire signed [WIDE_W-1:0] integ_above;
  wire signed [WIDE_W-1:0] integ_below;
  wire signed [WIDE_W-1:0] sum;
  wire signed [WIDE_W-1:0] sum_room_hi;
  wire [UI_W+EVR_FF_W-1:0] duty_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  // edge 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_s0 <= 1'b0;
      vin_s0 <= {EVR_VIN_W{1'b0}};
      recip_s0 <= {EVR_RECIP_W{1'b0}};
      recip_ok_s0 <= 1'b0;
    end else if (upd_i) begin
      run_s0 <= run_i;
      vin_s0 <= vin_i;
      recip_s0 <= recip_next;
      recip_ok_s0 <= recip_next_ok;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
      vld_s2 <= 1'b0;
      vld_s3 <= 1'b0;
      vld_s4 <= 1'b0;
      pid_vld_s5_o <= 1'b0;
    end else begin
      vld_s1 <= upd_s0_i;
      vld_s2 <= vld_s1;
      vld_s3 <= vld_s2;
      vld_s4 <= vld_s3;
      pid_vld_s5_o <= vld_s4;
    end
  end

  // edge 1: products
  wire signed [EVR_ERR_W-1:0] err = err_s0_i;
  wire signed [DERR_W-1:0] err_diff = err - err_prev;
  wire signed [DHALF_W-1:0] dstate_hi = dstate[EVR_DSTATE_W-1:EVR_ALPHA_FRAC];
  wire signed [EVR_ALPHA_FRAC:0] dstate_lo = {1'b0, dstate[EVR_ALPHA_FRAC-1:0]};

  assign alpha_dlo = $signed(cfg_alpha_i) * dstate_lo;
  assign ffprod = cfg_vin_nom_i * recip_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_prev <= {EVR_ERR_W{1'b0}};
      kp_e_s1 <= {KE_W{1'b0}};
      ki_e_s1 <= {KE_W{1'b0}};
      kd_de_s1 <= {KDE_W{1'b0}};
      kaw_s_s1 <= {KS_W{1'b0}};
      alpha_dhi_s1 <= {AD_W{1'b0}};
      alpha_dlo_s1 <= {ADLO_W{1'b0}};
      ffprod_s1 <= {(FFPROD_W - FFPROD_SHIFT) {1'b0}};
    end else if (upd_s0_i) begin
      err_prev <= err;
      kp_e_s1 <= $signed(cfg_kp_i) * err;
      ki_e_s1 <= $signed(cfg_ki_i) * err;
      kd_de_s1 <= $signed(cfg_kd_i) * err_diff;
      kaw_s_s1 <= $signed(cfg_kaw_i) * saterr;
      alpha_dhi_s1 <= $signed(cfg_alpha_i) * dstate_hi;
      alpha_dlo_s1 <= alpha_dlo[AD_W-1:EVR_ALPHA_FRAC];
      ffprod_s1 <= ffprod[FFPROD_W-1:FFPROD_SHIFT];
    end
  end

  // reciprocal of the vin code captured at edge 0
  wire [  EVR_VIN_W-1:0] vin_floor = (vin_s0 < VIN_FLOOR) ? VIN_FLOOR : vin_s0;
  wire [  EVR_VIN_W-1:0] vin_offset = vin_floor - VIN_FLOOR;
  wire [ROM_INDEX_W-1:0] rom_index = vin_offset[EVR_VIN_W-1:ROM_FRAC_W];
  wire [EVR_RECIP_W-1:0] rom_base;
  wire [ ROM_STEP_W-1:0] rom_step;

  evr_recip_rom u_recip_rom (
      .index_i(rom_index),
      .base_o (rom_base),
      .step_o (rom_step)
  );

  assign recip_interp = recip_step_s1 * recip_frac_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_base_s1 <= {EVR_RECIP_W{1'b0}};
      recip_step_s1 <= {ROM_STEP_W{1'b0}};
      recip_frac_s1 <= {ROM_FRAC_W{1'b0}};
      recip_base_s2 <= {EVR_RECIP_W{1'b0}};
      recip_drop_s2 <= {ROM_STEP_W{1'b0}};
      recip_next <= {EVR_RECIP_W{1'b0}};
      recip_next_ok <= 1'b0;
    end else begin
      if (upd_s0_i) begin
        recip_base_s1 <= rom_base;
        recip_step_s1 <= rom_step;
        recip_frac_s1 <= vin_offset[ROM_FRAC_W-1:0];
      end
      if (vld_s1) begin
        recip_base_s2 <= recip_base_s1;
        recip_drop_s2 <= recip_interp[INTERP_W-1:ROM_FRAC_W];
      end
      if (vld_s2) begin
        recip_next <= recip_base_s2 - {{(EVR_RECIP_W - ROM_STEP_W) {1'b0}}, recip_drop_s2};
        recip_next_ok <= 1'b1;
      end
    end
  end

  // edge 2: feed-forward factor from this update's settings
  wire ffprod_over = |ffprod_s1[FFPROD_W-FFPROD_SHIFT-1:EVR_FF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_s2 <= FF_ONE;
    end else if (vld_s1) begin
      if (!cfg_ff_en_i || !recip_ok_s0) begin
        factor_s2 <= FF_ONE;
      end else if (ffprod_over) begin
        factor_s2 <= FF_MAX;
      end else begin
        factor_s2 <= ffprod_s1[EVR_FF_W-1:0];
      end
    end
  end

  // edge 2: integrator candidate with its limit compares in parallel
  wire signed [EVR_LIMIT_W-1:0] imax = cfg_imax_i;
  wire signed [EVR_LIMIT_W-1:0] imin = cfg_imin_i;
  wire signed [EVR_LIMIT_W-1:0] istart = cfg_integ_start_i;
  wire signed [WIDE_W-1:0] imax_wide = {
    {(WIDE_W - EVR_LIMIT_W - EVR_ACC_FRAC) {imax[EVR_LIMIT_W-1]}}, imax, {EVR_ACC_FRAC{1'b0}}
  };
  wire signed [WIDE_W-1:0] imin_wide = {
    {(WIDE_W - EVR_LIMIT_W - EVR_ACC_FRAC) {imin[EVR_LIMIT_W-1]}}, imin, {EVR_ACC_FRAC{1'b0}}
  };
  wire signed [WIDE_W-1:0] integ_wide = {{(WIDE_W - EVR_INTEG_W) {integ[EVR_INTEG_W-1]}}, integ};
  wire signed [WIDE_W-1:0] ki_term = {
    {(WIDE_W - KE_W - I_SHIFT) {ki_e_s1[KE_W-1]}}, ki_e_s1, {I_SHIFT{1'b0}}
  };
  wire signed [WIDE_W-1:0] kaw_term = {
    {(WIDE_W - KS_W - AW_SHIFT) {kaw_s_s1[KS_W-1]}}, kaw_s_s1, {AW_SHIFT{1'b0}}
  };

  assign integ_cand  = integ_wide + ki_term + kaw_term;
  assign integ_above = imax_wide - integ_wide - ki_term - kaw_term;
  assign integ_below = integ_wide + ki_term + kaw_term - imin_wide;
  wire integ_limits_crossed = imin > imax;

  reg signed [EVR_INTEG_W-1:0] integ_accum;
  always @(*) begin
    if (integ_above[WIDE_W-1] || integ_limits_crossed) begin
      integ_accum = imax_wide[EVR_INTEG_W-1:0];
    end else if (integ_below[WIDE_W-1]) begin
      integ_accum = imin_wide[EVR_INTEG_W-1:0];
    end else begin
      integ_accum = integ_cand[EVR_INTEG_W-1:0];
    end
  end

  reg signed [EVR_LIMIT_W-1:0] istart_clamped;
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

  // integrator writers, the first that applies wins
  reg signed [EVR_INTEG_W-1:0] integ_next;
  always @(*) begin
    if (!run_s0) begin
      integ_next = integ_start;
    end else begin
      integ_next = integ_accum;
    end
  end

  // edge 2: derivative filter
  wire signed [WIDE_W-1:0] alpha_dhi_wide = {
    {(WIDE_W - AD_W) {alpha_dhi_s1[AD_W-1]}}, alpha_dhi_s1
  };
  wire signed [WIDE_W-1:0] alpha_dlo_wide = {
    {(WIDE_W - ADLO_W) {alpha_dlo_s1[ADLO_W-1]}}, alpha_dlo_s1
  };
  wire signed [WIDE_W-1:0] kd_term = {
    {(WIDE_W - KDE_W - D_SHIFT) {kd_de_s1[KDE_W-1]}}, kd_de_s1, {D_SHIFT{1'b0}}
  };
  wire signed [WIDE_W-1:0] dstate_sum = alpha_dhi_wide + alpha_dlo_wide + kd_term;
  wire dstate_fits = &dstate_sum[WIDE_W-1:EVR_DSTATE_W-1] | ~|dstate_sum[WIDE_W-1:EVR_DSTATE_W-1];

  reg signed [EVR_DSTATE_W-1:0] dstate_next;
  always @(*) begin
    if (!run_s0) begin
      dstate_next = {EVR_DSTATE_W{1'b0}};
    end else if (dstate_fits) begin
      dstate_next = dstate_sum[EVR_DSTATE_W-1:0];
    end else begin
      dstate_next = {dstate_sum[WIDE_W-1], {(EVR_DSTATE_W - 1) {~dstate_sum[WIDE_W-1]}}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ  <= {EVR_INTEG_W{1'b0}};
      dstate <= {EVR_DSTATE_W{1'b0}};
    end else if (vld_s1) begin
      integ  <= integ_next;
      dstate <= dstate_next;
    end
  end

  assign pid_integ_o = integ;

  // edge 3: p + i + d with the output clamp compares beside it
  // kp_e_s1 is read two stages after it loads, which is safe because it
  // holds until the next edge 1 a frame later
  wire signed [WIDE_W-1:0] p_term = {
    {(WIDE_W - KE_W - P_SHIFT) {kp_e_s1[KE_W-1]}}, kp_e_s1, {P_SHIFT{1'b0}}
  };
  wire signed [WIDE_W-1:0] dstate_wide = {
    {(WIDE_W - EVR_DSTATE_W) {dstate[EVR_DSTATE_W-1]}}, dstate
  };
  wire signed [WIDE_W-1:0] umax_wide = {
    {(WIDE_W - EVR_CMD_W - EVR_ACC_FRAC) {1'b0}}, cfg_umax_i, {EVR_ACC_FRAC{1'b0}}
  };
  wire signed [WIDE_W-1:0] umin_wide = {
    {(WIDE_W - EVR_CMD_W - EVR_ACC_FRAC) {1'b0}}, cfg_umin_i, {EVR_ACC_FRAC{1'b0}}
  };

  assign sum = p_term + integ_wide + dstate_wide;
  assign sum_room_hi = umax_wide - p_term - integ_wide - dstate_wide;
  wire signed [WIDE_W-1:0] sum_room_lo = umin_wide - p_term - integ_wide - dstate_wide;
  wire sum_over = sum_room_hi[WIDE_W-1] || (cfg_umin_i > cfg_umax_i);
  wire sum_under = !sum_room_lo[WIDE_W-1] && (|sum_room_lo[WIDE_W-2:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ui_s3 <= {UI_W{1'b0}};
      satroom_s3 <= {ROOM_W{1'b0}};
    end else if (vld_s2) begin
      if (sum_over) begin
        ui_s3 <= {cfg_umax_i, {UI_FRAC{1'b0}}};
        satroom_s3 <= sum_room_hi[WIDE_W-1:EVR_ACC_FRAC];
      end else if (sum_under) begin
        ui_s3 <= {cfg_umin_i, {UI_FRAC{1'b0}}};
        satroom_s3 <= sum_room_lo[WIDE_W-1:EVR_ACC_FRAC];
      end else begin
        ui_s3 <= sum[EVR_CMD_W+EVR_ACC_FRAC-1:EVR_ACC_FRAC-UI_FRAC];
        satroom_s3 <= {ROOM_W{1'b0}};
      end
    end
  end

  // edge 4: feed-forward multiply
  assign duty_prod = ui_s3 * factor_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_raw_s4 <= {RAW_W{1'b0}};
    end else if (vld_s3) begin
      duty_raw_s4 <= duty_prod[UI_W+EVR_FF_W-1:EVR_FF_FRAC+UI_FRAC];
    end
  end

  // edge 5: duty clamp and the saturation error for the next update
  wire [RAW_W-1:0] dmax_wide = {{(RAW_W - EVR_DUTY_W) {1'b0}}, cfg_dmax_i};
  wire [RAW_W-1:0] dmin_wide = {{(RAW_W - EVR_DUTY_W) {1'b0}}, cfg_dmin_i};
  wire satroom_fits = &satroom_s3[ROOM_W-1:EVR_SATERR_W-1] | ~|satroom_s3[ROOM_W-1:EVR_SATERR_W-1];

  reg signed [EVR_SATERR_W-1:0] saterr_next;
  always @(*) begin
    if (!run_s0) begin
      saterr_next = {EVR_SATERR_W{1'b0}};
    end else if (satroom_fits) begin
      saterr_next = satroom_s3[EVR_SATERR_W-1:0];
    end else begin
      saterr_next = {satroom_s3[ROOM_W-1], {(EVR_SATERR_W - 1) {~satroom_s3[ROOM_W-1]}}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pid_duty_s5_o <= {EVR_DUTY_W{1'b0}};
      saterr <= {EVR_SATERR_W{1'b0}};
    end else if (vld_s4) begin
      saterr <= saterr_next;
      if (duty_raw_s4 > dmax_wide || cfg_dmin_i > cfg_dmax_i) begin
        pid_duty_s5_o <= cfg_dmax_i;
      end else if (duty_raw_s4 < dmin_wide) begin
        pid_duty_s5_o <= cfg_dmin_i;
      end else begin
        pid_duty_s5_o <= duty_raw_s4[EVR_DUTY_W-1:0];
      end
    end
  end

endmodule
