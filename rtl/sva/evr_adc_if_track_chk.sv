module evr_adc_if_track_chk #(
    parameter integer PTR_W  = 1,
    parameter integer TIME_W = 5,
    parameter integer DATA_W = 1,
    parameter integer TAGGED = 0
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [           TIME_W-1:0] tick_i,
    input wire [           TIME_W-1:0] timeout_i,
    input wire                         push_i,
    input wire                         valid_i,
    input wire [           DATA_W-1:0] tag_i,
    input wire                         pending,
    input wire                         accept_o,
    input wire [       (1<<PTR_W)-1:0] lost_o,
    input wire                         miss_o,
    input wire                         wrong_o,
    input wire                         expire_o,
    input wire [           TIME_W-1:0] head_age,
    input wire [(1<<PTR_W)*DATA_W-1:0] entry_data_o,
    input wire [           TIME_W-1:0] taken_stamp,
    input wire [            PTR_W-1:0] wr_ptr_q,
    input wire [            PTR_W-1:0] rd_ptr_q,
    input wire [              PTR_W:0] count_q,
    input wire [           TIME_W-1:0] lat_time_q,
    input wire                         lat_known_q,
    input wire                         any_timed,
    input wire [       (1<<PTR_W)-1:0] timed_by_age,
    input wire [       (1<<PTR_W)-1:0] timed_pick,
    input wire                         timed_good,
    input wire [       (1<<PTR_W)-1:0] taken,
    input wire                         answer,
    input wire                         repeat_take,
    input wire                         take_timed,
    input wire                         take_late,
    input wire                         take_older,
    input wire                         take_first,
    input wire                         take_untimed,
    input wire                         charge,
    input wire [       (1<<PTR_W)-1:0] charged_by_age,
    input wire [       (1<<PTR_W)-1:0] live,
    input wire                         expiring,
    input wire                         tag_confirm,
    input wire                         young_confirm,
    input wire                         first_q,
    input wire                         hold_q,
    input wire                         any_other,
    input wire [       (1<<PTR_W)-1:0] charge_o
);

  localparam [PTR_W:0] DEPTH = 1 << PTR_W;

  wire [PTR_W:0] lost_count;
  wire [PTR_W:0] pop_count;
  reg [PTR_W-1:0] timed_index;
  reg [PTR_W-1:0] charge_index;
  reg [PTR_W-1:0] taken_index;
  reg [DATA_W-1:0] hit_data;
  integer i;

  // positions of the start at LAT, the charged start and the answered start
  always @(*) begin
    timed_index  = {PTR_W{1'b0}};
    charge_index = {PTR_W{1'b0}};
    taken_index  = {PTR_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (timed_pick[i]) begin
        timed_index = i[PTR_W-1:0];
      end
      if (charge_o[i]) begin
        charge_index = i[PTR_W-1:0];
      end
      if (taken[i]) begin
        taken_index = i[PTR_W-1:0];
      end
    end
    hit_data = entry_data_o[taken_index*DATA_W+:DATA_W];
  end

  // the answered start and every older one leave, or the head at its timeout
  assign pop_count  = answer ? ({1'b0, taken_index} + 1'b1) : {{PTR_W{1'b0}}, expiring};
  assign lost_count = $countones(lost_o);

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
      ({1'b0, taken_index} < count_q));

  // the picks are one-hot
  a_taken_one :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> $onehot(taken));

  a_timed_pick :
  assert property (@(posedge clk) disable iff (!rst_n) timed_pick == timed_by_age);

  // starts are two clocks apart, so at most one of them has the age LAT
  a_push_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) (push_i && (TAGGED != 0)) |=> !push_i);

  a_timed_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(timed_by_age));

  // an answered start carries the tag and is at least one clock old, so its start time
  // one clock on is not the next tick
  a_hit_tag :
  assert property (@(posedge clk) disable iff (!rst_n) (answer && (TAGGED != 0)) |->
      hit_data == tag_i);

  a_hit_age :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> taken_stamp != tick_i + 1'b1);

  a_untagged_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) (accept_o && (TAGGED == 0)) |->
      (taken_index == 0) && answer);

  // one outcome per sample
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_i && pending) |-> $onehot(
      {take_timed, take_late, take_older, take_first, take_untimed, repeat_take, wrong_o, miss_o}
  ));

  a_miss :
  assert property (@(posedge clk) disable iff (!rst_n) miss_o |-> valid_i && pending &&
      !accept_o && (TAGGED != 0));

  // a wrong sample charges the start at LAT, whose phase differs from the tag
  a_wrong :
  assert property (@(posedge clk) disable iff (!rst_n) wrong_o |-> valid_i && pending && any_timed &&
      !timed_good && charge && (charge_index == timed_index) && (TAGGED != 0));

  // a start at LAT takes a sample of its own phase, and gives way only to an older start
  // of the sample's phase
  a_timed_good :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_i && any_timed && timed_good && !first_q)
      |-> accept_o && ((taken_index == timed_index) || take_late));

  a_older_tag :
  assert property (@(posedge clk) disable iff (!rst_n) (take_older || take_late) |->
      (taken_index < timed_index) && (hit_data == tag_i));

  a_late_uncharged :
  assert property (@(posedge clk) disable iff (!rst_n) take_late |-> timed_good &&
      !charged_by_age[taken_index]);

  // a held verdict is settled by the next sample, which cannot hold again
  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) (take_late && hold_q) |-> any_other);

  a_hold_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) (TAGGED == 0) |-> !hold_q);

  // one start is charged at a time
  a_charge_position :
  assert property (@(posedge clk) disable iff (!rst_n) charge ? $onehot(
      charge_o
  ) : (charge_o == 0));

  // lost starts are the uncharged starts older than the answered one
  a_lost_older :
  assert property (@(posedge clk) disable iff (!rst_n) (lost_o != 0) |-> answer &&
      (lost_count <= {1'b0, taken_index}) && ((lost_o & charged_by_age) == 0));

  a_lost_only_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !answer |-> lost_o == 0);

  // a repeat, a wrong sample and a miss take no start away, except an expiring head
  a_no_pop_unanswered :
  assert property (@(posedge clk) disable iff (!rst_n) !answer |-> pop_count == {{PTR_W{1'b0}}, expiring});

  a_charge_live :
  assert property (@(posedge clk) disable iff (!rst_n) charge |-> live[charge_index]);

  a_miss_charges_free :
  assert property (@(posedge clk) disable iff (!rst_n) (charge && miss_o) |->
      !charged_by_age[charge_index]);

  // a charged start leaves at its timeout with no cause
  a_expire_head :
  assert property (@(posedge clk) disable iff (!rst_n) expire_o |-> pending && !answer &&
      (head_age >= timeout_i) && !charged_by_age[0]);

  a_charged_silent :
  assert property (@(posedge clk) disable iff (!rst_n) (expiring && charged_by_age[0]) |-> !expire_o);

  // LAT moves only when learnt untimed or when two consecutive samples agree
  a_lat_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n) (lat_known_q && (lat_time_q != $past(
      lat_time_q
  ) + 1'b1)) |-> $past(
      take_first || take_untimed || ((take_late || take_older || repeat_take) && tag_confirm) ||
      (wrong_o && young_confirm)
  ));

  a_lat_known_stays :
  assert property (@(posedge clk) disable iff (!rst_n) $past(lat_known_q) |-> lat_known_q);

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
    .entry_data_o(entry_data_o),
    .taken_stamp(taken_stamp),
    .wr_ptr_q(wr_ptr_q),
    .rd_ptr_q(rd_ptr_q),
    .count_q(count_q),
    .lat_time_q(lat_time_q),
    .lat_known_q(lat_known_q),
    .any_timed(any_timed),
    .timed_by_age(timed_by_age),
    .timed_pick(timed_pick),
    .timed_good(timed_good),
    .taken(take_timed ? timed_pick : (use_free ? first_free_hit : first_hit)),
    .answer(answer),
    .repeat_take(repeat_take),
    .take_timed(take_timed),
    .take_late(take_late),
    .take_older(take_older),
    .take_first(take_first),
    .take_untimed(take_untimed),
    .charge(charge),
    .charged_by_age(charged_by_age),
    .live(live),
    .expiring(expiring),
    .tag_confirm(tag_confirm),
    .young_confirm(young_confirm),
    .first_q(first_q),
    .hold_q(hold_q),
    .any_other(any_other),
    .charge_o(charge_o)
);
