module evr_wguard (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    regulate_i,
    dvid_slew_i,
    ref_value_i,
    cfg_vid_i,
    handback_i,
    err_i,
    load_i,
    load_word_i,
    word_o,
    mark_next_o,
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
  localparam [EVR_GUARD_WAIT_W-1:0] WAIT_LAST = {EVR_GUARD_WAIT_W{1'b1}};

  // guard state word
  localparam integer RAMP_ACTIVE = EVR_GUARD_WORD_W - 1;
  localparam integer RAMP_NEG = EVR_GUARD_WORD_W - 2;
  localparam integer RAMP_SEEN = EVR_GUARD_WORD_W - 3;
  localparam integer WAIT_LSB = 2;
  localparam integer BACK_ACTIVE = 1;
  localparam integer BACK_NEG = 0;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire upd_s0_i;
  input wire regulate_i;
  input wire [EVR_SLEW_W-1:0] dvid_slew_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_DAC_W-1:0] cfg_vid_i;
  input wire handback_i;
  input wire [EVR_ERR_W-1:0] err_i;
  input wire load_i;
  input wire [EVR_GUARD_WORD_W-1:0] load_word_i;
  output wire [EVR_GUARD_WORD_W-1:0] word_o;
  output wire mark_next_o;
  output wire mark_o;
  output wire flags_parity_next_o;
  output wire flags_parity_seen_o;
  output wire state_parity_next_o;
  output wire state_parity_seen_o;

  // flags, edge 0: a ramp flag is set on the updates at which the reference moves
  wire [EVR_REF_W-1:0] vid_wide = {cfg_vid_i, {EVR_REF_FRAC_W{1'b0}}};
  wire moving = regulate_i && |dvid_slew_i;
  wire ramp_up_next = moving && ref_value_i < vid_wide;
  wire ramp_down_next = moving && ref_value_i > vid_wide;

  reg regulate_s0;
  reg ramp_up_s0;
  reg ramp_down_s0;
  reg handback_s0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regulate_s0  <= 1'b0;
      ramp_up_s0   <= 1'b0;
      ramp_down_s0 <= 1'b0;
      handback_s0  <= 1'b0;
    end else if (upd_i) begin
      regulate_s0  <= regulate_i;
      ramp_up_s0   <= ramp_up_next;
      ramp_down_s0 <= ramp_down_next;
      handback_s0  <= handback_i;
    end
  end

  // guard state
  reg ramp_active;
  reg ramp_neg;
  reg ramp_seen;
  reg [EVR_GUARD_WAIT_W-1:0] ramp_wait;
  reg back_active;
  reg back_neg;

  assign word_o = {ramp_active, ramp_neg, ramp_seen, ramp_wait, back_active, back_neg};

  // edge 1: matches, from the state as it stands
  wire err_neg = err_i[EVR_ERR_W-1];
  wire err_zero = ~|err_i;
  wire err_pos = !err_neg && !err_zero;
  wire signed [EVR_ERR_W-1:0] err = err_i;
  // an error past the band is a load event, not the charge the guard was set
  // for, so it ends a ramp guard as a change of side does
  wire err_far = (err > GUARD_BAND_HI) || (err < GUARD_BAND_LO);
  wire ramp = ramp_up_s0 || ramp_down_s0;
  wire ramp_match = ramp_active && (ramp_neg ? err_neg : err_pos);
  // 2 codes or more on the other side; one code at the crossing can be the
  // ripple of a phase edge, so it does not end a seen guard on its own
  wire ramp_crossed = ramp_neg ? (err > 1) : (err < -1);
  wire back_match = back_active && (back_neg ? err_neg : err_pos);

  // ramp guard, first row that applies
  reg ramp_active_next;
  reg ramp_neg_next;
  reg ramp_seen_next;
  reg [EVR_GUARD_WAIT_W-1:0] ramp_wait_next;
  always @(*) begin
    ramp_active_next = 1'b0;
    ramp_neg_next = 1'b0;
    ramp_seen_next = 1'b0;
    ramp_wait_next = {EVR_GUARD_WAIT_W{1'b0}};
    if (!regulate_s0) begin
      ramp_active_next = 1'b0;
    end else if (ramp) begin
      ramp_active_next = 1'b1;
      ramp_neg_next = ramp_up_s0;
    end else if (ramp_match) begin
      ramp_active_next = 1'b1;
      ramp_neg_next = ramp_neg;
      ramp_seen_next = 1'b1;
    end else if (!ramp_active || err_far) begin
      ramp_active_next = 1'b0;
    end else if (ramp_seen && (ramp_crossed || |ramp_wait)) begin
      ramp_active_next = 1'b0;
    end else if (ramp_seen) begin
      ramp_active_next = 1'b1;
      ramp_neg_next = ramp_neg;
      ramp_seen_next = 1'b1;
      ramp_wait_next = {{(EVR_GUARD_WAIT_W - 1) {1'b0}}, 1'b1};
    end else if (ramp_wait == WAIT_LAST) begin
      ramp_active_next = 1'b0;
    end else begin
      ramp_active_next = 1'b1;
      ramp_neg_next = ramp_neg;
      ramp_wait_next = ramp_wait + 1'b1;
    end
  end

  // hand-back guard, first row that applies
  reg back_active_next;
  reg back_neg_next;
  always @(*) begin
    if (!regulate_s0) begin
      back_active_next = 1'b0;
      back_neg_next = 1'b0;
    end else if (handback_s0) begin
      back_active_next = !err_zero;
      back_neg_next = err_neg;
    end else if (back_match) begin
      back_active_next = 1'b1;
      back_neg_next = back_neg;
    end else begin
      back_active_next = 1'b0;
      back_neg_next = 1'b0;
    end
  end

  assign mark_next_o = regulate_s0 && (ramp || ramp_match || back_match ||
      (handback_s0 && !err_zero));

  wire [EVR_GUARD_WORD_W-1:0] step_word = {
    ramp_active_next, ramp_neg_next, ramp_seen_next, ramp_wait_next, back_active_next, back_neg_next
  };

  // a rollback or a re-anchor loads the word between edge 2 and the next edge 1
  wire state_en = load_i || upd_s0_i;
  wire [EVR_GUARD_WORD_W-1:0] word_next = load_i ? load_word_i : step_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_active <= 1'b0;
      ramp_neg <= 1'b0;
      ramp_seen <= 1'b0;
      ramp_wait <= {EVR_GUARD_WAIT_W{1'b0}};
      back_active <= 1'b0;
      back_neg <= 1'b0;
    end else if (state_en) begin
      ramp_active <= word_next[RAMP_ACTIVE];
      ramp_neg <= word_next[RAMP_NEG];
      ramp_seen <= word_next[RAMP_SEEN];
      ramp_wait <= word_next[RAMP_SEEN-1:WAIT_LSB];
      back_active <= word_next[BACK_ACTIVE];
      back_neg <= word_next[BACK_NEG];
    end
  end

  reg mark_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_s1 <= 1'b0;
    end else if (upd_s0_i) begin
      mark_s1 <= mark_next_o;
    end
  end

  assign mark_o = mark_s1;

  // shares of the parity groups of the main, next and as held
  assign flags_parity_next_o = ^{regulate_i, ramp_up_next, ramp_down_next, handback_i};
  assign flags_parity_seen_o = ^{regulate_s0, ramp_up_s0, ramp_down_s0, handback_s0};
  assign state_parity_next_o = ^word_next;
  assign state_parity_seen_o = ^word_o;

endmodule
