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

  // ring pointer and entry count
  a_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n) write |=> slot_q == $past(slot_q) + 1'b1);
  a_slot_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !write |=> $stable(slot_q));
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write && count_q != ENTRIES) |=> count_q == $past(
      count_q
  ) + 1'b1);
  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (!write || count_q == ENTRIES) |=> $stable(
      count_q
  ));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= ENTRIES);
  a_slot_follows_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q != ENTRIES |-> slot_q == count_q[SLOT_W-1:0]);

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
