module evr_ref_chk #(
    parameter integer DAC_W   = 12,
    parameter integer FRAC_W  = 16,
    parameter integer SLEW_W  = 18,
    parameter integer DROOP_W = 11
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    upd_i,
    input wire                    upd_s0,
    input wire                    upd_s1,
    input wire                    zero_s1,
    input wire [             1:0] ramp_i,
    input wire [       DAC_W-1:0] cfg_vid_i,
    input wire [      SLEW_W-1:0] cfg_dvid_slew_i,
    input wire [      SLEW_W-1:0] cfg_ss_slew_i,
    input wire [      SLEW_W-1:0] cfg_sd_slew_i,
    input wire [     DROOP_W-1:0] droop_s1,
    input wire [       DAC_W-1:0] ref_dac_o,
    input wire [DAC_W+FRAC_W-1:0] ref_value_o,
    input wire                    ref_at_target_o,
    input wire                    ref_at_zero_o
);

  localparam integer REF_W = DAC_W + FRAC_W;
  localparam integer WIDE_W = REF_W + 2;
  localparam integer CODE_W = DAC_W + 2;
  localparam [1:0] RAMP_ZERO = 2'd0;
  localparam [1:0] RAMP_START = 2'd1;
  localparam [1:0] RAMP_TRACK = 2'd2;
  localparam [1:0] RAMP_STOP = 2'd3;
  localparam [DAC_W-1:0] DAC_MAX = {DAC_W{1'b1}};

  wire [WIDE_W-1:0] ref_wide = WIDE_W'(ref_value_o);
  wire [WIDE_W-1:0] target_wide = WIDE_W'({cfg_vid_i, {FRAC_W{1'b0}}});
  wire [SLEW_W-1:0] slew_set = (ramp_i == RAMP_START) ? cfg_ss_slew_i :
      (ramp_i == RAMP_TRACK) ? cfg_dvid_slew_i : cfg_sd_slew_i;
  // a soft-start or soft-stop slew of 0 acts as 1, so that the ramp ends
  wire [SLEW_W-1:0] slew = (ramp_i != RAMP_TRACK && slew_set == '0) ? SLEW_W'(1) : slew_set;
  wire [WIDE_W-1:0] slew_wide = WIDE_W'(slew);
  wire ramping = (ramp_i == RAMP_START) || (ramp_i == RAMP_TRACK);

  // dac code before its clamp
  localparam signed [CODE_W-1:0] CODE_MAX = (1 << DAC_W) - 1;
  wire signed [CODE_W-1:0] ref_code = {2'b00, ref_value_o[REF_W-1:FRAC_W]};
  wire signed [CODE_W-1:0] droop_wide = {{(CODE_W - DROOP_W) {droop_s1[DROOP_W-1]}}, droop_s1};
  wire signed [CODE_W-1:0] code = ref_code - droop_wide;
  wire [DAC_W-1:0] code_clamped = (code < 0) ? '0 : (code > CODE_MAX) ? DAC_MAX : code[DAC_W-1:0];

  // values held before the last edge
  reg [WIDE_W-1:0] ref_past;
  reg [WIDE_W-1:0] target_past;
  reg [WIDE_W-1:0] slew_past;
  reg [DAC_W-1:0] code_past;

  always @(posedge clk) begin
    ref_past <= ref_wide;
    target_past <= target_wide;
    slew_past <= slew_wide;
    code_past <= code_clamped;
  end

  // update strobes
  a_upd_s0 :
  assert property (@(posedge clk) disable iff (!rst_n) upd_i |=> upd_s0);
  a_upd_s0_only :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_i |=> !upd_s0);
  a_upd_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) upd_s0 |=> upd_s1);
  a_upd_s1_only :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_s0 |=> !upd_s1);
  a_zero_s1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && (ramp_i == RAMP_ZERO)) |=> ##1 zero_s1);
  a_zero_s1_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(upd_i && (ramp_i == RAMP_ZERO)) |=> ##1 !zero_s1);

  // registers move only on their own edges
  a_ref_on_edge0 :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_i |=> $stable(ref_value_o));
  a_droop_on_edge1 :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_s0 |=> $stable(droop_s1));
  a_dac_on_edge2 :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_s1 |=> $stable(ref_dac_o));

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_at_target_o == (ref_wide == target_wide)) && (ref_at_zero_o == (ref_wide == '0)));

  // dac code
  a_dac_zero_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && (ramp_i == RAMP_ZERO)) |-> ##3 (ref_dac_o == '0));
  a_dac_clamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_s1 && !zero_s1) |=> (ref_dac_o == code_past));

  // ramp modes
  a_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && (ramp_i == RAMP_ZERO)) |=> (ref_value_o == '0));

  a_stop_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && (ramp_i == RAMP_STOP)) |=>
      (ref_wide <= ref_past) && (ref_wide + slew_past >= ref_past) &&
      ((ref_wide == '0) || (ref_wide + slew_past == ref_past)));

  a_ramp_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && ramping && (ref_wide <= target_wide)) |=>
      (ref_wide <= target_past) && (ref_wide >= ref_past) &&
      ((ref_wide == target_past) || (ref_wide == ref_past + slew_past)));

  a_ramp_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && ramping && (ref_wide >= target_wide)) |=>
      (ref_wide >= target_past) && (ref_wide <= ref_past) &&
      ((ref_wide == target_past) || (ref_wide + slew_past == ref_past)));

endmodule

bind evr_ref evr_ref_chk #(
    .DAC_W  (EVR_DAC_W),
    .FRAC_W (EVR_REF_FRAC_W),
    .SLEW_W (EVR_SLEW_W),
    .DROOP_W(DROOP_W)
) u_ref_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_i(upd_i),
    .upd_s0(upd_s0),
    .upd_s1(upd_s1),
    .zero_s1(zero_s1),
    .ramp_i(ramp_i),
    .cfg_vid_i(cfg_vid_i),
    .cfg_dvid_slew_i(cfg_dvid_slew_i),
    .cfg_ss_slew_i(cfg_ss_slew_i),
    .cfg_sd_slew_i(cfg_sd_slew_i),
    .droop_s1(droop_s1),
    .ref_dac_o(ref_dac_o),
    .ref_value_o(ref_value_o),
    .ref_at_target_o(ref_at_target_o),
    .ref_at_zero_o(ref_at_zero_o)
);
