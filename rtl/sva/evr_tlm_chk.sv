module evr_tlm_chk #(
    parameter integer TIME_W   = 32,
    parameter integer ENERGY_W = 48,
    parameter integer HALF_W   = 16
) (
    input wire                clk,
    input wire                rst_n,
    input wire                upd_i,
    input wire                tlm_clear_i,
    input wire                energy_lo_read,
    input wire [  TIME_W-1:0] time_q,
    input wire [ENERGY_W-1:0] energy,
    input wire [  HALF_W-1:0] energy_hi_q
);

  // values held before the last edge
  reg [TIME_W-1:0] time_past;
  reg [HALF_W-1:0] energy_top_past;
  reg [HALF_W-1:0] energy_hi_past;

  always @(posedge clk) begin
    time_past <= time_q;
    energy_top_past <= energy[ENERGY_W-1:ENERGY_W-HALF_W];
    energy_hi_past <= energy_hi_q;
  end

  // update counter
  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) upd_i |=> time_q == time_past + 1'b1);
  a_time_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_i |=> time_q == time_past);

  // latched high half of the energy
  a_energy_hi_latch :
  assert property (@(posedge clk) disable iff (!rst_n)
      (energy_lo_read && !tlm_clear_i) |=> energy_hi_q == energy_top_past);
  a_energy_hi_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!energy_lo_read && !tlm_clear_i) |=> energy_hi_q == energy_hi_past);
  a_energy_hi_clear :
  assert property (@(posedge clk) disable iff (!rst_n) tlm_clear_i |=> energy_hi_q == '0);

endmodule

bind evr_tlm evr_tlm_chk #(
    .TIME_W  (EVR_TIME_W),
    .ENERGY_W(EVR_ENERGY_W),
    .HALF_W  (EVR_ENERGY_W - EVR_DATA_W)
) u_tlm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_i(upd_i),
    .tlm_clear_i(tlm_clear_i),
    .energy_lo_read(energy_lo_read),
    .time_q(time_q),
    .energy(energy),
    .energy_hi_q(energy_hi_q)
);
