module evr_tlm_meter_chk #(
    parameter integer VOUT_W   = 12,
    parameter integer ITOT_W   = 13,
    parameter integer POWER_W  = 24,
    parameter integer WINDOW_W = 4,
    parameter integer COUNT_W  = 16,
    parameter integer ENERGY_W = 48
) (
    input wire                clk,
    input wire                rst_n,
    input wire                upd_i,
    input wire                clear_i,
    input wire                upd_s0_q,
    input wire                upd_s1_q,
    input wire                upd_s2_q,
    input wire                upd_s3_q,
    input wire [  ITOT_W-1:0] itot_s1_q,
    input wire [ POWER_W-1:0] power_s2_q,
    input wire                carry_s3_q,
    input wire                last_s2_q,
    input wire                window_open_q,
    input wire [WINDOW_W-1:0] window_k_q,
    input wire [ COUNT_W-1:0] window_count_q,
    input wire                vi_peak_loaded_q,
    input wire                p_peak_loaded_q,
    input wire [  VOUT_W-1:0] vout_avg_q,
    input wire [  ITOT_W-1:0] iout_avg_q,
    input wire [ POWER_W-1:0] pout_avg_q,
    input wire [  VOUT_W-1:0] vout_peak_q,
    input wire [  ITOT_W-1:0] iout_peak_q,
    input wire [ POWER_W-1:0] pout_peak_q,
    input wire [ENERGY_W-1:0] energy_q,
    input wire [ENERGY_W-1:0] energy_next
);

  wire [COUNT_W-1:0] window_length = COUNT_W'(1) << window_k_q;

  // values held before the last edge
  reg take_s0_past;
  reg take_s1_past;
  reg take_s2_past;
  reg take_s3_past;
  reg [VOUT_W-1:0] vout_peak_past;
  reg [ITOT_W-1:0] iout_peak_past;
  reg [POWER_W-1:0] pout_peak_past;

  always @(posedge clk) begin
    take_s0_past   <= upd_i;
    take_s1_past   <= upd_s0_q;
    take_s2_past   <= upd_s1_q && !clear_i;
    take_s3_past   <= upd_s2_q && !clear_i;
    vout_peak_past <= vout_peak_q;
    iout_peak_past <= iout_peak_q;
    pout_peak_past <= pout_peak_q;
  end

  // stage strobes, and a clear drops every update whose edge 0 came before the clear
  // edge, which is the edge before the pulse
  a_s0 :
  assert property (@(posedge clk) disable iff (!rst_n) upd_s0_q == take_s0_past);
  a_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) upd_s1_q == take_s1_past);
  a_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) upd_s2_q == take_s2_past);
  a_s3 :
  assert property (@(posedge clk) disable iff (!rst_n) upd_s3_q == take_s3_past);

  // negative current gives no power
  a_power_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_s1_q && !clear_i && itot_s1_q[ITOT_W-1]) |=> power_s2_q == '0);

  // a window open below its length
  a_window_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_open_q |-> (window_count_q != '0) && (window_count_q < window_length));

  // energy steps by one only at edge 4 with a carry, checked on the next value so that the
  // testbench can deposit an energy near a carry into the high bits
  a_energy_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!clear_i && upd_s3_q && carry_s3_q) |-> energy_next == energy_q + 1'b1);
  a_energy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!clear_i && !(upd_s3_q && carry_s3_q)) |-> energy_next == energy_q);

  // clear empties averages, peaks and energy
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_i |=> !window_open_q && !vi_peak_loaded_q && !p_peak_loaded_q &&
      vout_avg_q == '0 && iout_avg_q == '0 && pout_avg_q == '0 &&
      vout_peak_q == '0 && iout_peak_q == '0 && pout_peak_q == '0 && energy_q == '0);

  // peaks only rise until a clear
  a_vout_peak_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vi_peak_loaded_q && !clear_i) |=> vout_peak_q >= vout_peak_past);
  a_iout_peak_rises :
  assert property (@(posedge clk) disable iff (!rst_n) (vi_peak_loaded_q && !clear_i) |=> $signed(
      iout_peak_q
  ) >= $signed(
      iout_peak_past
  ));
  a_pout_peak_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p_peak_loaded_q && !clear_i) |=> pout_peak_q >= pout_peak_past);

  // the current average reads zero until the first window closes, while its peak may be
  // negative, so the signed bound starts at that close
  reg iout_avg_loaded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iout_avg_loaded <= 1'b0;
    end else if (clear_i) begin
      iout_avg_loaded <= 1'b0;
    end else if (upd_s2_q && last_s2_q) begin
      iout_avg_loaded <= 1'b1;
    end
  end

  // an average of samples taken since the clear never exceeds their peak
  a_vout_avg_below_peak :
  assert property (@(posedge clk) disable iff (!rst_n) vout_avg_q <= vout_peak_q);
  a_iout_avg_below_peak :
  assert property (@(posedge clk) disable iff (!rst_n) iout_avg_loaded |-> $signed(
      iout_avg_q
  ) <= $signed(
      iout_peak_q
  ));
  a_pout_avg_below_peak :
  assert property (@(posedge clk) disable iff (!rst_n) pout_avg_q <= pout_peak_q);

endmodule

bind evr_tlm_meter evr_tlm_meter_chk #(
    .VOUT_W  (EVR_VOUT_W),
    .ITOT_W  (EVR_ITOT_W),
    .POWER_W (EVR_POWER_W),
    .WINDOW_W(EVR_WINDOW_W),
    .COUNT_W (EVR_WINDOW_COUNT_W),
    .ENERGY_W(EVR_ENERGY_W)
) u_tlm_meter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_i(upd_i),
    .clear_i(clear_i),
    .upd_s0_q(upd_s0_q),
    .upd_s1_q(upd_s1_q),
    .upd_s2_q(upd_s2_q),
    .upd_s3_q(upd_s3_q),
    .itot_s1_q(itot_s1_q),
    .power_s2_q(power_s2_q),
    .carry_s3_q(carry_s3_q),
    .last_s2_q(last_s2_q),
    .window_open_q(window_open_q),
    .window_k_q(window_k_q),
    .window_count_q(window_count_q),
    .vi_peak_loaded_q(vi_peak_loaded_q),
    .p_peak_loaded_q(p_peak_loaded_q),
    .vout_avg_q(vout_avg_q),
    .iout_avg_q(iout_avg_q),
    .pout_avg_q(pout_avg_q),
    .vout_peak_q(vout_peak_q),
    .iout_peak_q(iout_peak_q),
    .pout_peak_q(pout_peak_q),
    .energy_q(energy_q),
    .energy_next(energy_next)
);
