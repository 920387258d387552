module evr_adc_if_track_chk #(
    parameter integer PTR_W  = 1,
    parameter integer TIME_W = 5
) (
    input wire              clk,
    input wire              rst_n,
    input wire              push_i,
    input wire              valid_i,
    input wire              lost_i,
    input wire              pending,
    input wire              second_pending_o,
    input wire              pop,
    input wire              pop_two,
    input wire              accept_o,
    input wire              expire_o,
    input wire [TIME_W-1:0] head_age,
    input wire [ PTR_W-1:0] wr_ptr_q,
    input wire [ PTR_W-1:0] rd_ptr_q,
    input wire [   PTR_W:0] count_q
);

  localparam [PTR_W:0] DEPTH = 1 << PTR_W;
  localparam [PTR_W:0] ONE = 1;
  localparam [PTR_W:0] TWO = 2;

  // no start is lost to a full tracker
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (push_i && !pop) |-> count_q < DEPTH);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= DEPTH);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) count_q[PTR_W-1:0] == (wr_ptr_q - rd_ptr_q));

  // a result answers the oldest start, which is at least one clock old
  a_pop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pending);

  a_accept_age :
  assert property (@(posedge clk) disable iff (!rst_n) accept_o |-> head_age != 0);

  a_expire_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) expire_o |-> !valid_i && !accept_o);

  // a lost start is dropped only together with a result for the start after it
  a_lost_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) lost_i |-> accept_o && second_pending_o);

  a_pop_two_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pop_two |-> count_q >= TWO);

  a_second_pending :
  assert property (@(posedge clk) disable iff (!rst_n) second_pending_o == (count_q > ONE));

  // every start is answered, dropped as lost or expired
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) (push_i && !pop) |=> count_q == $past(
      count_q
  ) + 1'b1);

  a_count_pop_one :
  assert property (@(posedge clk) disable iff (!rst_n) (pop && !pop_two && !push_i) |=>
      count_q == $past(
      count_q
  ) - 1'b1);

  a_count_pop_two :
  assert property (@(posedge clk) disable iff (!rst_n) (pop_two && !push_i) |=> count_q == $past(
      count_q
  ) - TWO);

  a_count_push_pop_two :
  assert property (@(posedge clk) disable iff (!rst_n) (pop_two && push_i) |=> count_q == $past(
      count_q
  ) - 1'b1);

endmodule

bind evr_adc_if_track evr_adc_if_track_chk #(
    .PTR_W (PTR_W),
    .TIME_W(TIME_W)
) u_track_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_i(push_i),
    .valid_i(valid_i),
    .lost_i(lost_i),
    .pending(pending),
    .second_pending_o(second_pending_o),
    .pop(pop),
    .pop_two(pop_two),
    .accept_o(accept_o),
    .expire_o(expire_o),
    .head_age(head_age),
    .wr_ptr_q(wr_ptr_q),
    .rd_ptr_q(rd_ptr_q),
    .count_q(count_q)
);
