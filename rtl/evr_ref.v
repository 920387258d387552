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
    ref_at_zero_o
);

  `include "evr_formats.vh"
  `include "evr_states.vh"

  // signed working width of the step, one sign bit and one carry bit above the reference
  localparam integer STEP_W = EVR_REF_W + 2;
  localparam integer PRODUCT_W = EVR_ITOT_W + EVR_LL_W + 1;
  localparam integer DROOP_W = PRODUCT_W - EVR_LL_SHIFT;
  localparam integer CODE_W = EVR_DAC_W + 2;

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

  reg [EVR_REF_W-1:0] ref_q;
  reg upd_s0_q;
  reg upd_s1_q;
  reg signed [DROOP_W-1:0] droop_s1_q;
  reg [EVR_DAC_W-1:0] dac_s2_q;

  wire [EVR_REF_W-1:0] target;
  reg [EVR_SLEW_W-1:0] slew;
  wire signed [STEP_W-1:0] ref_wide;
  wire signed [STEP_W-1:0] target_wide;
  wire signed [STEP_W-1:0] slew_wide;
  wire [EVR_REF_W-1:0] step_up;
  wire [EVR_REF_W-1:0] step_down;
  wire signed [STEP_W-1:0] up_past;
  wire signed [STEP_W-1:0] down_past;
  wire signed [STEP_W-1:0] zero_past;
  wire below;
  reg [EVR_REF_W-1:0] ref_next;

  assign target = {cfg_vid_i, {EVR_REF_FRAC_W{1'b0}}};

  always @(*) begin
    case (ramp_i)
      EVR_RAMP_START: slew = cfg_ss_slew_i;
      EVR_RAMP_TRACK: slew = cfg_dvid_slew_i;
      default:        slew = cfg_sd_slew_i;
    endcase
  end

  // the landing compares are formed beside the step adds, not after them
  assign ref_wide = $signed({2'b00, ref_q});
  assign target_wide = $signed({2'b00, target});
  assign slew_wide = $signed({{(STEP_W - EVR_SLEW_W) {1'b0}}, slew});
  assign step_up = ref_q + {{(EVR_REF_W - EVR_SLEW_W) {1'b0}}, slew};
  assign step_down = ref_q - {{(EVR_REF_W - EVR_SLEW_W) {1'b0}}, slew};
  assign up_past = target_wide - ref_wide - slew_wide;
  assign down_past = ref_wide - slew_wide - target_wide;
  assign zero_past = slew_wide - ref_wide;
  assign below = (ref_q < target);

  always @(*) begin
    case (ramp_i)
      EVR_RAMP_ZERO: ref_next = {EVR_REF_W{1'b0}};
      EVR_RAMP_STOP: begin
        if (zero_past >= 0) begin
          ref_next = {EVR_REF_W{1'b0}};
        end else begin
          ref_next = step_down;
        end
      end
      default: begin
        if (below) begin
          ref_next = (up_past <= 0) ? target : step_up;
        end else begin
          ref_next = (down_past <= 0) ? target : step_down;
        end
      end
    endcase
  end

  // reference steps at edge 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_q <= {EVR_REF_W{1'b0}};
    end else if (upd_i) begin
      ref_q <= ref_next;
    end
  end

  assign ref_value_o = ref_q;
  assign ref_at_target_o = (ref_q == target);
  assign ref_at_zero_o = (ref_q == {EVR_REF_W{1'b0}});

  // load line droop at edge 1
  // the low product bits are the fraction that the floor drops
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] droop_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign droop_product = $signed(itot_i) * $signed({1'b0, cfg_loadline_i});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_s0_q   <= 1'b0;
      upd_s1_q   <= 1'b0;
      droop_s1_q <= {DROOP_W{1'b0}};
    end else begin
      upd_s0_q <= upd_i;
      upd_s1_q <= upd_s0_q;
      if (upd_s0_q) begin
        droop_s1_q <= droop_product[PRODUCT_W-1:EVR_LL_SHIFT];
      end
    end
  end

  // dac code at edge 2, clamped to the converter range
  wire signed [CODE_W-1:0] code_wide;

  assign code_wide = $signed(
      {2'b00, ref_q[EVR_REF_W-1:EVR_REF_FRAC_W]}
  ) - $signed(
      {{(CODE_W - DROOP_W) {droop_s1_q[DROOP_W-1]}}, droop_s1_q}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dac_s2_q <= {EVR_DAC_W{1'b0}};
    end else if (upd_s1_q) begin
      if (code_wide[CODE_W-1]) begin
        dac_s2_q <= {EVR_DAC_W{1'b0}};
      end else if (code_wide[CODE_W-2]) begin
        dac_s2_q <= {EVR_DAC_W{1'b1}};
      end else begin
        dac_s2_q <= code_wide[EVR_DAC_W-1:0];
      end
    end
  end

  assign ref_dac_o = dac_s2_q;

endmodule
