module evr_prot_hiccup (
    clk,
    rst_n,
    upd_i,
    in_hiccup_i,
    restart_i,
    count_clr_i,
    vout_over_i,
    vout_vld_i,
    temp_over_i,
    temp_vld_i,
    cfg_wait_i,
    cfg_retries_i,
    wait_done_o,
    limit_o,
    count_o,
    tmr_err_o
);

  `include "evr_regmap.vh"

  localparam integer WAIT_W = EVR_HICCUP_WAIT_W;
  localparam integer CNT_W = EVR_COUNT_W;

  // latest samples over their limits, then the restart count
  localparam integer STATE_VOUT = 0;
  localparam integer STATE_TEMP = 1;
  localparam integer STATE_COUNT = 2;
  localparam integer STATE_W = CNT_W + 2;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire in_hiccup_i;
  input wire restart_i;
  input wire count_clr_i;
  input wire vout_over_i;
  input wire vout_vld_i;
  input wire temp_over_i;
  input wire temp_vld_i;
  input wire [WAIT_W-1:0] cfg_wait_i;
  input wire [CNT_W-1:0] cfg_retries_i;
  output wire wait_done_o;
  output wire limit_o;
  output wire [CNT_W-1:0] count_o;
  output wire tmr_err_o;

  wire [WAIT_W-1:0] wait_q;
  reg [WAIT_W-1:0] wait_d;
  wire [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_d;
  wire [1:0] mismatch;

  wire [CNT_W-1:0] count_q = state_q[STATE_COUNT+:CNT_W];

  // update strobes seen in hiccup, saturating
  always @* begin
    wait_d = wait_q;
    if (!in_hiccup_i) begin
      wait_d = {WAIT_W{1'b0}};
    end else if (upd_i && !(&wait_q)) begin
      wait_d = wait_q + 1'b1;
    end
  end

  // a sample in this clock already counts for the restart
  wire vout_over = vout_vld_i ? vout_over_i : state_q[STATE_VOUT];
  wire temp_over = temp_vld_i ? temp_over_i : state_q[STATE_TEMP];

  always @* begin
    state_d = state_q;
    state_d[STATE_VOUT] = vout_over;
    state_d[STATE_TEMP] = temp_over;
    if (count_clr_i) begin
      state_d[STATE_COUNT+:CNT_W] = {CNT_W{1'b0}};
    end else if (restart_i && !(&count_q)) begin
      state_d[STATE_COUNT+:CNT_W] = count_q + 1'b1;
    end
  end

  assign wait_done_o = (wait_q >= cfg_wait_i) && !vout_over && !temp_over;
  assign limit_o = count_q >= cfg_retries_i;
  assign count_o = count_q;

  evr_tmr_reg #(
      .WIDTH(WAIT_W),
      .RESET_VALUE({WAIT_W{1'b0}})
  ) u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(wait_d),
      .q_o(wait_q),
      .mismatch_o(mismatch[0])
  );

  evr_tmr_reg #(
      .WIDTH(STATE_W),
      .RESET_VALUE({STATE_W{1'b0}})
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(state_d),
      .q_o(state_q),
      .mismatch_o(mismatch[1])
  );

  assign tmr_err_o = |mismatch;

endmodule
