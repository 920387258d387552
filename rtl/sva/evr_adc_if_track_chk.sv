module evr_adc_if_track_chk #(
    parameter integer PTR_W  = 1,
    parameter integer TIME_W = 5,
    parameter integer DATA_W = 1,
    parameter integer TAGGED = 0
) (
    input wire              clk,
    input wire              rst_n,
    input wire [TIME_W-1:0] tick_i,
    input wire [TIME_W-1:0] timeout_i,
    input wire              push_i,
    input wire              valid_i,
    input wire [DATA_W-1:0] tag_i,
    input wire              pending,
    input wire              accept_o,
    input wire [ PTR_W-1:0] lost_o,
    input wire              miss_o,
    input wire              wrong_o,
    input wire              expire_o,
    input wire [TIME_W-1:0] head_age,
    input wire [   PTR_W:0] pop_count,
    input wire [DATA_W-1:0] hit_data,
    input wire [TIME_W-1:0] hit_time,
    input wire [ PTR_W-1:0] wr_ptr_q,
    input wire [ PTR_W-1:0] rd_ptr_q,
    input wire [   PTR_W:0] count_q,
    input wire [TIME_W-1:0] lat_q
);

  localparam [PTR_W:0] DEPTH = 1 << PTR_W;

  wire [TIME_W-1:0] hit_age;

  assign hit_age = tick_i - hit_time;

  // the tracker never overflows
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (push_i && (pop_count == 0)) |->
      count_q < DEPTH);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= DEPTH);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) count_q[PTR_W-1:0] == (wr_ptr_q - rd_ptr_q));

  // pops only reach valid entries
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_count <= count_q);

  a_accept_valid :
  assert property (@(posedge clk) disable iff (!rst_n) accept_o |-> valid_i && pending &&
      ({1'b0, lost_o} < count_q));





  // an answered start carries the tag and is at least one clock old
  a_hit_tag :
  assert property (@(posedge clk) disable iff (!rst_n) (accept_o && (TAGGED != 0)) |->
      hit_data == tag_i);

  a_hit_age :
  assert property (@(posedge clk) disable iff (!rst_n) accept_o |-> hit_age != 0);

  a_untagged_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) (accept_o && (TAGGED == 0)) |-> lost_o == 0);

  // a sample that matches nothing pops nothing
  a_miss :
  assert property (@(posedge clk) disable iff (!rst_n) miss_o |-> valid_i && pending &&
      !accept_o && (TAGGED != 0));

  // a wrong sample consumes a start of another phase, at the learnt latency
  a_wrong :
  assert property (@(posedge clk) disable iff (!rst_n) wrong_o |-> valid_i && pending &&
      !accept_o && !miss_o && (TAGGED != 0) && hit_data != tag_i && hit_age == lat_q);

  a_expire_head :
  assert property (@(posedge clk) disable iff (!rst_n) expire_o |-> pending && !accept_o && !wrong_o &&
      (head_age >= timeout_i));


  // every start is answered, passed over or expired
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count_q == $past(
      count_q
  ) + {{PTR_W{1'b0}}, $past(
      push_i
  )} - $past(
      pop_count
  ));

endmodule

bind evr_adc_if_track evr_adc_if_track_chk #(
    .PTR_W (PTR_W),
    .TIME_W(TIME_W),
    .DATA_W(DATA_W),
    .TAGGED(TAGGED)
) u_track_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tick_i(tick_i),
    .timeout_i(timeout_i),
    .push_i(push_i),
    .valid_i(valid_i),
    .tag_i(tag_i),
    .pending(pending),
    .accept_o(accept_o),
    .lost_o(lost_o),
    .miss_o(miss_o),
    .wrong_o(wrong_o),
    .expire_o(expire_o),
    .head_age(head_age),
    .pop_count(pop_count),
    .hit_data(data_q[rd_ptr_q+lost_o]),
    .hit_time(time_q[rd_ptr_q+lost_o]),
    .wr_ptr_q(wr_ptr_q),
    .rd_ptr_q(rd_ptr_q),
    .count_q(count_q),
    .lat_q(lat_q)
);
