module evr_tlm_counter_chk #(
    parameter integer COUNTER_W = 32
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 event_i,
    input wire [COUNTER_W-1:0] count_q,
    input wire [COUNTER_W-1:0] count_next
);

  localparam [COUNTER_W-1:0] TOP = {COUNTER_W{1'b1}};

  // saturating count of clocks with the event high, checked on the next value so that the
  // testbench can deposit a count near the top
  a_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (event_i && count_q != TOP) |-> count_next == count_q + 1'b1);
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !event_i |-> count_next == count_q);
  a_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == TOP |-> count_next == TOP);

endmodule

bind evr_tlm_counter evr_tlm_counter_chk #(
    .COUNTER_W(EVR_COUNTER_W)
) u_tlm_counter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .event_i(event_i),
    .count_q(count_q),
    .count_next(count_next)
);
