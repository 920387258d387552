module evr_wguard (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    regulate_i,
    ref_value_i,
    cfg_vid_i,
    handback_i,
    run_s0_i,
    err_i,
    mark_o,
    flags_parity_next_o,
    flags_parity_seen_o,
    state_parity_next_o,
    state_parity_seen_o
);

  `include "evr_formats.vh"

  localparam integer GUARD_BAND_NEG = -EVR_GUARD_BAND;
  localparam signed [EVR_ERR_W-1:0] GUARD_BAND_HI = EVR_GUARD_BAND[EVR_ERR_W-1:0];
  localparam signed [EVR_ERR_W-1:0] GUARD_BAND_LO = GUARD_BAND_NEG[EVR_ERR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire upd_s0_i;
  input wire regulate_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_DAC_W-1:0] cfg_vid_i;
  input wire handback_i;
  input wire run_s0_i;
  input wire [EVR_ERR_W-1:0] err_i;
  output reg mark_o;
  output wire flags_parity_next_o;
  output wire flags_parity_seen_o;
  output wire state_parity_next_o;
  output wire state_parity_seen_o;

  // flags, edge 0
  wire [EVR_REF_W-1:0] vid_wide = {cfg_vid_i, {EVR_REF_FRAC_W{1'b0}}};
  wire ramp_up_next = regulate_i && ref_value_i < vid_wide;
  wire ramp_down_next = regulate_i && ref_value_i > vid_wide;

  reg ramp_up_s0;
  reg ramp_down_s0;
  reg handback_s0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_up_s0   <= 1'b0;
      ramp_down_s0 <= 1'b0;
      handback_s0  <= 1'b0;
    end else if (upd_i) begin
      ramp_up_s0   <= ramp_up_next;
      ramp_down_s0 <= ramp_down_next;
      handback_s0  <= handback_i;
    end
  end

  // edge 1: guarded sign and the mark of this update
  reg  guard_neg;
  reg  guard_pos;
  reg  guard_seen;
  wire err_neg = err_i[EVR_ERR_W-1];
  wire err_pos = !err_neg && |err_i;
  wire guard_idle = !guard_neg && !guard_pos;

  reg  event_neg;
  reg  event_pos;
  reg  event_seen;
  always @(*) begin
    if (!run_s0_i) begin
      event_neg  = 1'b0;
      event_pos  = 1'b0;
      event_seen = 1'b0;
    end else if (handback_s0) begin
      event_neg  = err_neg;
      event_pos  = err_pos;
      event_seen = 1'b1;
    end else if (guard_idle && (ramp_up_s0 || ramp_down_s0)) begin
      event_neg  = ramp_up_s0;
      event_pos  = ramp_down_s0;
      event_seen = 1'b0;
    end else begin
      event_neg  = guard_neg;
      event_pos  = guard_pos;
      event_seen = guard_seen;
    end
  end

  wire guard_match = (event_neg && err_neg) || (event_pos && err_pos);
  // an error past the band is a load event, not the charge the guard
  // was set for, so it ends the guard as a change of side does
  wire signed [EVR_ERR_W-1:0] guard_err = err_i;
  wire guard_far = (guard_err > GUARD_BAND_HI) || (guard_err < GUARD_BAND_LO);
  wire guard_clear = !guard_match && (event_seen || guard_far);
  wire mark_next = guard_match || (run_s0_i && (ramp_up_s0 || ramp_down_s0));
  wire guard_neg_next = event_neg && !guard_clear;
  wire guard_pos_next = event_pos && !guard_clear;
  wire guard_seen_next = (event_seen || guard_match) && !guard_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_neg  <= 1'b0;
      guard_pos  <= 1'b0;
      guard_seen <= 1'b0;
      mark_o     <= 1'b0;
    end else if (upd_s0_i) begin
      guard_neg  <= guard_neg_next;
      guard_pos  <= guard_pos_next;
      guard_seen <= guard_seen_next;
      mark_o     <= mark_next;
    end
  end

  // shares of the parity groups of the main, next and as held
  assign flags_parity_next_o = ^{ramp_up_next, ramp_down_next, handback_i};
  assign flags_parity_seen_o = ^{ramp_up_s0, ramp_down_s0, handback_s0};
  assign state_parity_next_o = ^{guard_neg_next, guard_pos_next, guard_seen_next, mark_next};
  assign state_parity_seen_o = ^{guard_neg, guard_pos, guard_seen, mark_o};

endmodule
