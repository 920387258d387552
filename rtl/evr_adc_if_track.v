module evr_adc_if_track #(
    parameter integer PTR_W  = 1,
    parameter integer TIME_W = 5,
    parameter integer DATA_W = 1,
    parameter integer TAGGED = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [TIME_W-1:0] tick_i,
    input  wire [TIME_W-1:0] timeout_i,
    input  wire              push_i,
    input  wire [DATA_W-1:0] push_data_i,
    input  wire              valid_i,
    input  wire [DATA_W-1:0] tag_i,
    output wire [DATA_W-1:0] head_data_o,
    output wire              accept_o,
    output wire [ PTR_W-1:0] lost_o,
    output wire              miss_o,
    output wire              wrong_o,
    output wire              expire_o
);

  localparam integer DEPTH = 1 << PTR_W;

  reg     [TIME_W-1:0] time_q       [0:DEPTH-1];
  reg     [DATA_W-1:0] data_q       [0:DEPTH-1];
  reg     [ PTR_W-1:0] wr_ptr_q;
  reg     [ PTR_W-1:0] rd_ptr_q;
  reg     [   PTR_W:0] count_q;

  wire    [TIME_W-1:0] head_age;
  wire                 pending;
  reg     [ DEPTH-1:0] equal;
  reg     [ DEPTH-1:0] equal_by_age;
  reg     [ DEPTH-1:0] hit_by_age;
  reg     [ PTR_W-1:0] first_hit;
  wire                 any_hit;
  wire    [   PTR_W:0] pop_count;
  reg     [TIME_W-1:0] lat_q;
  reg                  lat_known_q;
  reg     [ DEPTH-1:0] timed_by_age;
  reg     [ PTR_W-1:0] timed_index;
  wire                 any_timed;
  wire                 timed;
  wire                 timed_good;
  wire                 consume;
  wire    [ PTR_W-1:0] taken;
  wire    [TIME_W-1:0] taken_age;
  integer              i;

  assign pending = (count_q != {(PTR_W + 1) {1'b0}});
  assign head_data_o = data_q[rd_ptr_q];
  assign head_age = tick_i - time_q[rd_ptr_q];

  // compare the tag against every entry, then rotate so that bit 0 is the oldest.
  // an untagged tracker takes every result for its oldest start.
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      equal[i] = (TAGGED == 0) | (data_q[i] == tag_i);
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      equal_by_age[i] = equal[rd_ptr_q+i[PTR_W-1:0]];
    end
  end

  // oldest outstanding match
  always @(*) begin
    first_hit = {PTR_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      hit_by_age[i] = equal_by_age[i] & (i[PTR_W:0] < count_q);
      if (hit_by_age[i]) begin
        first_hit = i[PTR_W-1:0];
      end
    end
  end

  assign any_hit = |hit_by_age;

  // start whose age is the learnt latency; starts are two clocks apart, so at most one
  always @(*) begin
    timed_index = {PTR_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      timed_by_age[i] = (TAGGED != 0) & lat_known_q & (i[PTR_W:0] < count_q) &
          ((tick_i - time_q[rd_ptr_q+i[PTR_W-1:0]]) == lat_q);
      if (timed_by_age[i]) begin
        timed_index = i[PTR_W-1:0];
      end
    end
  end

  assign any_timed = |timed_by_age;

  // a result goes to the start of the learnt latency if there is one, and is wrong
  // there if the tag differs; otherwise to the oldest start of its tag. it pops that
  // start and every older one, which are lost. a result that matches nothing pops
  // nothing and leaves the oldest start free to expire
  assign timed = valid_i & any_timed;
  assign timed_good = equal_by_age[timed_index];
  assign accept_o = timed ? timed_good : (valid_i & any_hit);
  assign wrong_o = timed & ~timed_good;
  assign lost_o = timed ? timed_index : first_hit;
  assign miss_o = valid_i & pending & ~any_timed & ~any_hit;
  assign consume = accept_o | wrong_o;
  assign expire_o = pending & ~consume & (head_age >= timeout_i);
  assign pop_count = consume ? ({1'b0, lost_o} + 1'b1) : {{PTR_W{1'b0}}, expire_o};
  assign taken = rd_ptr_q + first_hit;
  assign taken_age = tick_i - time_q[taken];

  // latency learnt from every result matched by tag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_q <= {TIME_W{1'b0}};
      lat_known_q <= 1'b0;
    end else if ((TAGGED != 0) && valid_i && !any_timed && any_hit) begin
      lat_q <= taken_age;
      lat_known_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {(PTR_W + 1) {1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        time_q[i] <= {TIME_W{1'b0}};
        data_q[i] <= {DATA_W{1'b0}};
      end
    end else begin
      if (push_i) begin
        time_q[wr_ptr_q] <= tick_i;
        data_q[wr_ptr_q] <= push_data_i;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      rd_ptr_q <= rd_ptr_q + pop_count[PTR_W-1:0];
      count_q  <= count_q + {{PTR_W{1'b0}}, push_i} - pop_count;
    end
  end

endmodule
