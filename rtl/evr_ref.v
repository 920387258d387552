module evr_ref (
    clk,
    rst_n,
    upd_i,
    ramp_i,
    cfg_vid_i,
    cfg_dvid_slew_i,
    cfg_ss_slew_i,
    cfg_sd_slew_i,
    cfg_loadline_i,
    itot_i,
    ref_dac_o,
    ref_value_o,
    ref_at_target_o,
    ref_at_zero_o,
    ref_tmr_err_o
);

  `include "evr_formats.vh"
  `include "evr_states.vh"

  // signed working width of the step, one sign bit and one carry bit above the reference
  localparam integer STEP_W = EVR_REF_W + 2;
  localparam integer PRODUCT_W = EVR_ITOT_W + EVR_LL_W + 1;
  localparam integer DROOP_W = PRODUCT_W - EVR_LL_SHIFT;
  localparam integer CODE_W = EVR_DAC_W + 2;

  // update strobes and the zero-mode flag carried to edge 2
  localparam integer STAGE_W = 4;
  localparam integer STAGE_UPD_S0 = 0;
  localparam integer STAGE_ZERO_S0 = 1;
  localparam integer STAGE_UPD_S1 = 2;
  localparam integer STAGE_ZERO_S1 = 3;

  // triplicated registers
  localparam integer TMR_NUM = 4;
  localparam integer TMR_REF = 0;
  localparam integer TMR_DROOP = 1;
  localparam integer TMR_DAC = 2;
  localparam integer TMR_STAGE = 3;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire [EVR_RAMP_W-1:0] ramp_i;
  input wire [EVR_DAC_W-1:0] cfg_vid_i;
  input wire [EVR_SLEW_W-1:0] cfg_dvid_slew_i;
  input wire [EVR_SLEW_W-1:0] cfg_ss_slew_i;
  input wire [EVR_SLEW_W-1:0] cfg_sd_slew_i;
  input wire [EVR_LL_W-1:0] cfg_loadline_i;
  input wire [EVR_ITOT_W-1:0] itot_i;
  output wire [EVR_DAC_W-1:0] ref_dac_o;
  output wire [EVR_REF_W-1:0] ref_value_o;
  output wire ref_at_target_o;
  output wire ref_at_zero_o;
  output reg ref_tmr_err_o;

  wire [EVR_REF_W-1:0] ref_s0;
  wire signed [DROOP_W-1:0] droop_s1;
  wire [EVR_DAC_W-1:0] dac_s2;
  wire [STAGE_W-1:0] stage_q;
  wire [STAGE_W-1:0] stage_d;

  wire [TMR_NUM-1:0] mismatch;

  wire upd_s0;
  wire upd_s1;
  wire zero_s1;

  assign upd_s0  = stage_q[STAGE_UPD_S0];
  assign upd_s1  = stage_q[STAGE_UPD_S1];
  assign zero_s1 = stage_q[STAGE_ZERO_S1];

  // step toward the target, landing exactly on it
  // the landing takes the signs of target - ref - slew - 1 and ref - slew - target - 1, so that no
  // zero detect follows the carry chains, and the sign on the far side of the target is always set
  function [EVR_REF_W-1:0] ramp_toward;
    input [EVR_REF_W-1:0] from;
    input [EVR_REF_W-1:0] to;
    input [EVR_SLEW_W-1:0] slew;
    input from_below;
    reg [STEP_W-1:0] from_wide;
    reg [STEP_W-1:0] to_wide;
    reg [STEP_W-1:0] slew_wide;
    reg [STEP_W-1:0] up_short;
    reg [STEP_W-1:0] down_short;
    reg landed;
    begin
      from_wide = {2'b00, from};
      to_wide = {2'b00, to};
      slew_wide = {{(STEP_W - EVR_SLEW_W) {1'b0}}, slew};
      up_short = to_wide + ~from_wide + ~slew_wide + 1'b1;
      down_short = from_wide + ~slew_wide + ~to_wide + 1'b1;
      landed = up_short[STEP_W-1] & down_short[STEP_W-1];

      if (landed) begin
        ramp_toward = to;
      end else if (from_below) begin
        ramp_toward = from + {{(EVR_REF_W - EVR_SLEW_W) {1'b0}}, slew};
      end else begin
        ramp_toward = from - {{(EVR_REF_W - EVR_SLEW_W) {1'b0}}, slew};
      end
    end
  endfunction

  // next reference for each run state
  // every candidate comes from registered values, and the run state, which arrives late through
  // the sequencer vote, only selects among them
  wire [EVR_REF_W-1:0] target;
  wire [EVR_SLEW_W-1:0] start_slew;
  wire [EVR_SLEW_W-1:0] stop_slew;
  wire below;
  wire [EVR_REF_W-1:0] start_next;
  wire [EVR_REF_W-1:0] track_next;
  wire [EVR_REF_W-1:0] stop_slew_wide;
  wire [EVR_REF_W-1:0] stop_step;
  wire stop_landed;
  reg [EVR_REF_W-1:0] ref_next;

  assign target = {cfg_vid_i, {EVR_REF_FRAC_W{1'b0}}};
  assign below = (ref_s0 < target);

  // a zero ramp slew would never end soft start or soft stop
  assign start_slew = {cfg_ss_slew_i[EVR_SLEW_W-1:1], cfg_ss_slew_i[0] | ~|cfg_ss_slew_i};
  assign stop_slew = {cfg_sd_slew_i[EVR_SLEW_W-1:1], cfg_sd_slew_i[0] | ~|cfg_sd_slew_i};

  assign start_next = ramp_toward(ref_s0, target, start_slew, below);
  assign track_next = ramp_toward(ref_s0, target, cfg_dvid_slew_i, below);

  assign stop_slew_wide = {{(EVR_REF_W - EVR_SLEW_W) {1'b0}}, stop_slew};
  assign stop_step = ref_s0 - stop_slew_wide;
  assign stop_landed = (ref_s0 <= stop_slew_wide);

  always @(*) begin
    case (ramp_i)
      EVR_RAMP_ZERO:  ref_next = {EVR_REF_W{1'b0}};
      EVR_RAMP_START: ref_next = start_next;
      EVR_RAMP_TRACK: ref_next = track_next;
      default: begin
        if (stop_landed) begin
          ref_next = {EVR_REF_W{1'b0}};
        end else begin
          ref_next = stop_step;
        end
      end
    endcase
  end

  // reference at edge 0
  evr_tmr_reg #(
      .WIDTH(EVR_REF_W),
      .RESET_VALUE({EVR_REF_W{1'b0}})
  ) u_reference (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_i),
      .d_i(ref_next),
      .q_o(ref_s0),
      .mismatch_o(mismatch[TMR_REF])
  );

  assign ref_value_o = ref_s0;
  assign ref_at_target_o = (ref_s0 == target);
  assign ref_at_zero_o = (ref_s0 == {EVR_REF_W{1'b0}});

  // update strobes
  assign stage_d[STAGE_UPD_S0] = upd_i;
  assign stage_d[STAGE_ZERO_S0] = upd_i & (ramp_i == EVR_RAMP_ZERO);
  assign stage_d[STAGE_UPD_S1] = upd_s0;
  assign stage_d[STAGE_ZERO_S1] = stage_q[STAGE_ZERO_S0];

  evr_tmr_reg #(
      .WIDTH(STAGE_W),
      .RESET_VALUE({STAGE_W{1'b0}})
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(stage_d),
      .q_o(stage_q),
      .mismatch_o(mismatch[TMR_STAGE])
  );

  // load line droop at edge 1
  // the low product bits are the fraction that the floor drops
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] droop_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign droop_product = $signed(itot_i) * $signed({1'b0, cfg_loadline_i});

  evr_tmr_reg #(
      .WIDTH(DROOP_W),
      .RESET_VALUE({DROOP_W{1'b0}})
  ) u_droop (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_s0),
      .d_i(droop_product[PRODUCT_W-1:EVR_LL_SHIFT]),
      .q_o(droop_s1),
      .mismatch_o(mismatch[TMR_DROOP])
  );

  // dac code at edge 2, clamped to the converter range
  wire signed [CODE_W-1:0] code_wide;
  reg [EVR_DAC_W-1:0] dac_next;

  assign code_wide = $signed(
      {2'b00, ref_s0[EVR_REF_W-1:EVR_REF_FRAC_W]}
  ) - $signed(
      {{(CODE_W - DROOP_W) {droop_s1[DROOP_W-1]}}, droop_s1}
  );

  // an update taken with the rail off drives code 0, whatever the droop
  always @(*) begin
    if (zero_s1 || code_wide[CODE_W-1]) begin
      dac_next = {EVR_DAC_W{1'b0}};
    end else if (code_wide[CODE_W-2]) begin
      dac_next = {EVR_DAC_W{1'b1}};
    end else begin
      dac_next = code_wide[EVR_DAC_W-1:0];
    end
  end

  evr_tmr_reg #(
      .WIDTH(EVR_DAC_W),
      .RESET_VALUE({EVR_DAC_W{1'b0}})
  ) u_dac (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_s1),
      .d_i(dac_next),
      .q_o(dac_s2),
      .mismatch_o(mismatch[TMR_DAC])
  );

  assign ref_dac_o = dac_s2;

  // upset status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_tmr_err_o <= 1'b0;
    end else begin
      ref_tmr_err_o <= |mismatch;
    end
  end

endmodule
