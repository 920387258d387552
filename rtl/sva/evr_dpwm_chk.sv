module evr_dpwm_chk #(
    parameter integer PHASES = 8,
    parameter integer DUTY_W = 16,
    parameter integer COARSE_W = 9,
    parameter integer COUNT_W = 4,
    parameter integer MINTIME_W = 8
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     cmd_vld_i,
    input wire [PHASES*DUTY_W-1:0] cmd_duty_i,
    input wire                     dpwm_load_o,
    input wire [PHASES*DUTY_W-1:0] duty_q,
    input wire                     counting_q,
    input wire [     COARSE_W-1:0] count_q,
    input wire [     COARSE_W-1:0] period_q,
    input wire [     COARSE_W-1:0] period_next_q,
    input wire [     COARSE_W-1:0] to_wrap_q,
    input wire [    MINTIME_W-1:0] min_on_q,
    input wire [    MINTIME_W-1:0] min_off_q,
    input wire [     COARSE_W+1:0] fit_wrap_q,
    input wire [     COARSE_W+1:0] fit_ahead_q,
    input wire [     COARSE_W+1:0] end_wrap_q,
    input wire [     COARSE_W+1:0] end_ahead_q,
    input wire [       PHASES-1:0] phase_mask_i,
    input wire [       PHASES-1:0] mask_q,
    input wire [       PHASES-1:0] mask_before_q,
    input wire [       PHASES-1:0] boost,
    input wire                     rise,
    input wire [      COUNT_W-1:0] count_before_q,
    input wire [      COUNT_W-1:0] count_now_q,
    input wire [             15:0] base_q,
    input wire [             11:0] gain_q,
    input wire [             15:0] share_q,
    input wire [             11:0] recip
);

  localparam logic [COARSE_W-1:0] PERIOD_MIN = COARSE_W'(32);
  localparam logic [31:0] RECIP_ONE = 32'd1 << 16;

  logic [        31:0] recip_low;
  logic [        31:0] recip_high;

  logic                at_end;
  logic                stepped;
  logic [COARSE_W-1:0] count_prev_q;
  logic [COARSE_W+1:0] window_min;
  logic [COARSE_W+1:0] end_margin;
  logic                drop;
  logic [        12:0] gain_expected;
  logic [        27:0] share_full;
  logic [        15:0] share_due;

  // T[k] = floor(4096 / k + 1/2)
  function automatic logic [12:0] share_table(input logic [COUNT_W-1:0] count);
    return (count == '0) ? 13'd0 : 13'((32'd8192 + 32'(count)) / (32'd2 * 32'(count)));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_prev_q <= '0;
    end else begin
      count_prev_q <= count_q;
    end
  end

  assign at_end  = count_q == period_q - 1'b1;
  assign stepped = count_q == count_prev_q + 1'b1;

  // duty load and its strobe
  a_load :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_vld_i |=> dpwm_load_o);
  a_load_data :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_vld_i |=> duty_q == $past(cmd_duty_i));
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_vld_i |=> !dpwm_load_o);
  a_hold_data :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_vld_i |=> $stable(duty_q));

  // period reciprocal: floor(2^16 / P) once it reads nonzero
  assign recip_low  = 32'(recip) * 32'(period_q);
  assign recip_high = recip_low + 32'(period_q);
  a_recip :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip != '0 |-> recip_low <= RECIP_ONE && recip_high > RECIP_ONE);

  // the mask reaches the channels one clock late, and its counts follow it
  a_mask_delay :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> mask_q == $past(phase_mask_i));
  a_count_now :
  assert property (@(posedge clk) disable iff (!rst_n) count_now_q == COUNT_W'($countones(mask_q)));
  a_count_before :
  assert property (@(posedge clk) disable iff (!rst_n) count_before_q == COUNT_W'($countones(
      mask_before_q
  )));

  // drop share: only kept phases, only when the count falls to one or more
  a_share_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (boost & ~(mask_q & mask_before_q)) == '0);
  a_share_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      boost != '0 |-> count_now_q < count_before_q && count_now_q != '0);
  a_share_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_now_q < count_before_q && count_now_q != '0 |-> boost == (mask_q & mask_before_q));
  a_share_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) rise == (count_now_q > count_before_q));

  // the gain of a drop is G[n][m], and the share two clocks later is (B x G) >> 12 of the B of
  // the clock of the drop
  assign drop = count_now_q < count_before_q && count_now_q != '0;
  assign gain_expected = share_table(count_now_q) - share_table(count_before_q);
  assign share_full = 28'(base_q) * 28'(gain_q);
  assign share_due = share_full[27:12];
  a_share_gain :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> gain_q == gain_expected[11:0]);
  a_share_value :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> ##2 share_q == $past(share_due, 2));

  // offset bounds formed a clock ahead equal those of the registered count and minimum times
  assign window_min = (COARSE_W + 2)'(min_on_q) + (COARSE_W + 2)'(min_off_q);
  assign end_margin = (COARSE_W + 2)'(min_off_q) + 1'b1;
  a_fit_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      counting_q |-> fit_wrap_q == window_min - (COARSE_W + 2)'(to_wrap_q));
  a_fit_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      counting_q |-> fit_ahead_q == window_min + (COARSE_W + 2)'(count_q));
  a_end_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      counting_q |-> end_wrap_q == end_margin - (COARSE_W + 2)'(to_wrap_q));
  a_end_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      counting_q |-> end_ahead_q == end_margin + (COARSE_W + 2)'(count_q));
  a_min_times :
  assert property (@(posedge clk) disable iff (!rst_n) min_on_q != '0 && min_off_q != '0);

  // period counter
  a_period_floor :
  assert property (@(posedge clk) disable iff (!rst_n) counting_q |-> period_q >= PERIOD_MIN);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q < period_q);
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) counting_q && !at_end |=> stepped);
  a_count_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) counting_q && at_end |=> count_q == '0);
  a_to_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) to_wrap_q == period_q - count_q);

  // P changes only at the wrap, to the registered period field
  a_period_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) counting_q && at_end |=> period_q == $past(
      period_next_q
  ));
  a_period_hold :
  assert property (@(posedge clk) disable iff (!rst_n) counting_q && !at_end |=> $stable(period_q));
  a_period_next_floor :
  assert property (@(posedge clk) disable iff (!rst_n) period_next_q >= PERIOD_MIN);

endmodule

bind evr_dpwm evr_dpwm_chk #(
    .PHASES(PHASES),
    .DUTY_W(EVR_DUTY_W),
    .COARSE_W(EVR_COARSE_W),
    .COUNT_W(EVR_PH_COUNT_W),
    .MINTIME_W(EVR_MINTIME_W)
) u_dpwm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_vld_i(cmd_vld_i),
    .cmd_duty_i(cmd_duty_i),
    .dpwm_load_o(dpwm_load_o),
    .duty_q(duty_q),
    .counting_q(counting_q),
    .count_q(count_q),
    .period_q(period_q),
    .period_next_q(period_next_q),
    .to_wrap_q(to_wrap_q),
    .min_on_q(min_on_q),
    .min_off_q(min_off_q),
    .fit_wrap_q(fit_wrap_q),
    .fit_ahead_q(fit_ahead_q),
    .end_wrap_q(end_wrap_q),
    .end_ahead_q(end_ahead_q),
    .phase_mask_i(phase_mask_i),
    .mask_q(mask_q),
    .mask_before_q(mask_before_q),
    .boost(boost),
    .rise(rise),
    .count_before_q(count_before_q),
    .count_now_q(count_now_q),
    .base_q(base_q),
    .gain_q(gain_q),
    .share_q(share_q),
    .recip(recip)
);
