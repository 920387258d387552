module evr_phmgr_filter (
    clk,
    rst_n,
    upd_i,
    itot_i,
    count_i,
    cfg_ph_filter_i,
    cfg_ph_add_i,
    cfg_ph_drop_i,
    add_o,
    drop_o,
    tmr_err_o
);

  `include "evr_formats.vh"

  localparam integer DIFF_W = EVR_PH_FILT_W + 1;
  localparam integer LEVELS_W = EVR_PH_LEVELS * EVR_ITOT_W;
  localparam integer STROBE_W = 2;
  localparam integer FLAG_W = 2;
  localparam integer TMR_NUM = 4;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire [EVR_ITOT_W-1:0] itot_i;
  input wire [EVR_PH_COUNT_W-1:0] count_i;
  input wire [EVR_PH_FILTER_W-1:0] cfg_ph_filter_i;
  input wire [LEVELS_W-1:0] cfg_ph_add_i;
  input wire [LEVELS_W-1:0] cfg_ph_drop_i;
  output wire add_o;
  output wire drop_o;
  output wire tmr_err_o;

  wire [TMR_NUM-1:0] mismatch;

  // edge 1 and edge 2 strobes
  wire [STROBE_W-1:0] strobe_q;
  wire [STROBE_W-1:0] strobe_d = {strobe_q[0], upd_i};
  wire upd_s1 = strobe_q[0];
  wire upd_s2 = strobe_q[1];

  // difference at edge 1
  wire [EVR_PH_FILT_W-1:0] state_q;
  wire [DIFF_W-1:0] diff_q;
  wire signed [DIFF_W-1:0] sample_wide = {itot_i[EVR_ITOT_W-1], itot_i, {EVR_PH_FILT_FRAC{1'b0}}};
  wire signed [DIFF_W-1:0] state_wide = {state_q[EVR_PH_FILT_W-1], state_q};
  wire [DIFF_W-1:0] diff_d = sample_wide - state_wide;

  // state step at edge 2
  // the new state lies between the old one and the sample, so it fits without the carry bit
  wire signed [DIFF_W-1:0] step = $signed(diff_q) >>> cfg_ph_filter_i;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF_W-1:0] state_sum = state_wide + step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EVR_PH_FILT_W-1:0] state_d = state_sum[EVR_PH_FILT_W-1:0];

  // levels of the presented count
  reg [EVR_ITOT_W-1:0] add_level;
  reg [EVR_ITOT_W-1:0] drop_level;
  integer n;

  always @* begin
    add_level  = {EVR_ITOT_W{1'b0}};
    drop_level = {EVR_ITOT_W{1'b0}};
    for (n = 0; n < EVR_PH_LEVELS; n = n + 1) begin
      if (count_i == n[EVR_PH_COUNT_W-1:0] + 1'b1) begin
        add_level  = cfg_ph_add_i[n*EVR_ITOT_W+:EVR_ITOT_W];
        drop_level = cfg_ph_drop_i[n*EVR_ITOT_W+:EVR_ITOT_W];
      end
    end
  end

  wire signed [EVR_ITOT_W-1:0] filtered = state_q[EVR_PH_FILT_FRAC+:EVR_ITOT_W];
  wire has_level = (count_i != {EVR_PH_COUNT_W{1'b0}}) &&
      (count_i <= EVR_PH_LEVELS[EVR_PH_COUNT_W-1:0]);
  wire add_d = has_level && (filtered > $signed(add_level));
  wire drop_d = has_level && (filtered < $signed(drop_level));
  wire [FLAG_W-1:0] flag_q;

  evr_tmr_reg #(
      .WIDTH(STROBE_W),
      .RESET_VALUE({STROBE_W{1'b0}})
  ) u_strobe (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(strobe_d),
      .q_o(strobe_q),
      .mismatch_o(mismatch[0])
  );

  evr_tmr_reg #(
      .WIDTH(DIFF_W),
      .RESET_VALUE({DIFF_W{1'b0}})
  ) u_diff (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_s1),
      .d_i(diff_d),
      .q_o(diff_q),
      .mismatch_o(mismatch[1])
  );

  evr_tmr_reg #(
      .WIDTH(EVR_PH_FILT_W),
      .RESET_VALUE({EVR_PH_FILT_W{1'b0}})
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_s2),
      .d_i(state_d),
      .q_o(state_q),
      .mismatch_o(mismatch[2])
  );

  evr_tmr_reg #(
      .WIDTH(FLAG_W),
      .RESET_VALUE({FLAG_W{1'b0}})
  ) u_flag (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i({add_d, drop_d}),
      .q_o(flag_q),
      .mismatch_o(mismatch[3])
  );

  assign add_o = flag_q[1];
  assign drop_o = flag_q[0];
  assign tmr_err_o = |mismatch;

endmodule
