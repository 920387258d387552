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

  // a result pops its start and every older one, which are lost; a result that
  // matches nothing pops nothing and leaves the oldest start free to expire
  assign accept_o = valid_i & any_hit;
  assign lost_o = first_hit;
  assign miss_o = valid_i & pending & ~any_hit;
  assign expire_o = pending & ~accept_o & (head_age >= timeout_i);
  assign pop_count = accept_o ? ({1'b0, first_hit} + 1'b1) : {{PTR_W{1'b0}}, expire_o};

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
