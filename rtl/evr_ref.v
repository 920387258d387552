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

  // target - reference, and the landing compare once it lies within one largest slew
  localparam integer DIFF_W = EVR_REF_W + 1;
  localparam integer NEAR_W = EVR_SLEW_W + 2;

  // a step adds into the low part, and the high part takes the carry or the borrow
  localparam integer HIGH_W = EVR_REF_W - EVR_SLEW_W;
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
  localparam integer TMR_NUM = 5;
  localparam integer TMR_REF = 0;
  localparam integer TMR_DROOP = 1;
  localparam integer TMR_DAC = 2;
  localparam integer TMR_STAGE = 3;
  localparam integer TMR_DIFF = 4;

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

  // reference plus or minus a slew
  function [EVR_REF_W-1:0] step_up;
    input [EVR_REF_W-1:0] from;
    input [EVR_SLEW_W-1:0] slew;
    reg [EVR_SLEW_W:0] low;
    reg [  HIGH_W-1:0] high;
    begin
      low = {1'b0, from[EVR_SLEW_W-1:0]} + {1'b0, slew};
      high = from[EVR_REF_W-1:EVR_SLEW_W];
      step_up = {low[EVR_SLEW_W] ? high + 1'b1 : high, low[EVR_SLEW_W-1:0]};
    end
  endfunction

  function [EVR_REF_W-1:0] step_down;
    input [EVR_REF_W-1:0] from;
    input [EVR_SLEW_W-1:0] slew;
    reg [EVR_SLEW_W:0] low;
    reg [  HIGH_W-1:0] high;
    begin
      low = {1'b0, from[EVR_SLEW_W-1:0]} - {1'b0, slew};
      high = from[EVR_REF_W-1:EVR_SLEW_W];
      step_down = {low[EVR_SLEW_W] ? high - 1'b1 : high, low[EVR_SLEW_W-1:0]};
    end
  endfunction

  // step toward the target, landing exactly on it
  // it lands when -slew <= target - ref <= slew, which needs target - ref within one slew, so
  // the compares are taken on its low bits only
  function [EVR_REF_W-1:0] ramp_toward;
    input [EVR_REF_W-1:0] from;
    input [EVR_REF_W-1:0] to;
    input [EVR_SLEW_W-1:0] slew;
    input [DIFF_W-1:0] diff;
    reg near;
    reg [NEAR_W-1:0] diff_short;
    reg [NEAR_W-1:0] slew_short;
    reg [NEAR_W-1:0] above_room;
    reg [NEAR_W-1:0] below_room;
    reg landed;
    reg from_below;
    begin
      near = &diff[DIFF_W-1:EVR_SLEW_W] | ~|diff[DIFF_W-1:EVR_SLEW_W];
      diff_short = {diff[EVR_SLEW_W], diff[EVR_SLEW_W:0]};
      slew_short = {2'b00, slew};
      above_room = slew_short - diff_short;
      below_room = diff_short + slew_short;
      landed = near & ~above_room[NEAR_W-1] & ~below_room[NEAR_W-1];
      from_below = ~diff[DIFF_W-1] & |diff;

      if (landed) begin
        ramp_toward = to;
      end else if (from_below) begin
        ramp_toward = step_up(from, slew);
      end else begin
        ramp_toward = step_down(from, slew);
      end
    end
  endfunction

  // next reference for each run state
  // the reference and its settings move only at edge 0, so the distance to the target is
  // registered in every clock and has settled long before the next update strobe, and the
  // landing compares and the steps behind it are each one carry chain of the slew width
  // the distance is triplicated, because an upset in it before edge 0 would move the rail
  wire [EVR_REF_W-1:0] target;
  wire [EVR_SLEW_W-1:0] start_slew;
  wire [EVR_SLEW_W-1:0] stop_slew;
  wire [DIFF_W-1:0] diff_d;
  wire [DIFF_W-1:0] diff_q;
  wire [EVR_REF_W-1:0] start_next;
  wire [EVR_REF_W-1:0] track_next;
  wire [EVR_SLEW_W:0] stop_room;
  wire stop_landed;
  reg [EVR_REF_W-1:0] stop_next;
  reg [EVR_REF_W-1:0] ref_next;

  assign target = {cfg_vid_i, {EVR_REF_FRAC_W{1'b0}}};
  assign diff_d = {1'b0, target} - {1'b0, ref_s0};

  evr_tmr_reg #(
      .WIDTH(DIFF_W),
      .RESET_VALUE({DIFF_W{1'b0}})
  ) u_diff (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(diff_d),
      .q_o(diff_q),
      .mismatch_o(mismatch[TMR_DIFF])
  );

  // a zero ramp slew would never end soft start or soft stop
  assign start_slew  = {cfg_ss_slew_i[EVR_SLEW_W-1:1], cfg_ss_slew_i[0] | ~|cfg_ss_slew_i};
  assign stop_slew   = {cfg_sd_slew_i[EVR_SLEW_W-1:1], cfg_sd_slew_i[0] | ~|cfg_sd_slew_i};

  assign start_next  = ramp_toward(ref_s0, target, start_slew, diff_q);
  assign track_next  = ramp_toward(ref_s0, target, cfg_dvid_slew_i, diff_q);

  assign stop_room   = {1'b0, stop_slew} - {1'b0, ref_s0[EVR_SLEW_W-1:0]};
  assign stop_landed = ~|ref_s0[EVR_REF_W-1:EVR_SLEW_W] & ~stop_room[EVR_SLEW_W];

  always @(*) begin
    if (stop_landed) begin
      stop_next = {EVR_REF_W{1'b0}};
    end else begin
      stop_next = step_down(ref_s0, stop_slew);
    end
  end

  always @(*) begin
    case (ramp_i)
      EVR_RAMP_ZERO:  ref_next = {EVR_REF_W{1'b0}};
      EVR_RAMP_START: ref_next = start_next;
      EVR_RAMP_TRACK: ref_next = track_next;
      default:        ref_next = stop_next;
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
