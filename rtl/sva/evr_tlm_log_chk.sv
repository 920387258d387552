module evr_tlm_log_chk #(
    parameter integer SLOT_W  = 4,
    parameter integer COUNT_W = 5,
    parameter integer ENTRIES = 16
) (
    input wire               clk,
    input wire               rst_n,
    input wire               write,
    input wire [ SLOT_W-1:0] slot_q,
    input wire [COUNT_W-1:0] count_q
);

  localparam [COUNT_W-1:0] FULL = ENTRIES[COUNT_W-1:0];

  // values held before the last edge
  reg [ SLOT_W-1:0] slot_past;
  reg [COUNT_W-1:0] count_past;

  always @(posedge clk) begin
    slot_past  <= slot_q;
    count_past <= count_q;
  end

  // ring pointer and entry count
  a_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n) write |=> slot_q == slot_past + 1'b1);
  a_slot_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !write |=> slot_q == slot_past);
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write && count_q != FULL) |=> count_q == count_past + 1'b1);
  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!write || count_q == FULL) |=> count_q == count_past);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FULL);
  a_slot_follows_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q != FULL |-> slot_q == count_q[SLOT_W-1:0]);

endmodule

bind evr_tlm_log evr_tlm_log_chk #(
    .SLOT_W (EVR_LOG_SLOT_W),
    .COUNT_W(EVR_LOG_COUNT_W),
    .ENTRIES(EVR_LOG_ENTRIES)
) u_tlm_log_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write(write),
    .slot_q(slot_q),
    .count_q(count_q)
);
