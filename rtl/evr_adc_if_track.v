module evr_adc_if_track #(
    parameter integer PTR_W  = 1,
    parameter integer TIME_W = 5,
    parameter integer DATA_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [TIME_W-1:0] tick_i,
    input  wire [TIME_W-1:0] timeout_i,
    input  wire              push_i,
    input  wire [DATA_W-1:0] push_data_i,
    input  wire              valid_i,
    input  wire              lost_i,
    output wire [DATA_W-1:0] head_data_o,
    output wire [DATA_W-1:0] second_data_o,
    output wire              second_pending_o,
    output wire              accept_o,
    output wire              expire_o
);

  localparam integer DEPTH = 1 << PTR_W;

  reg     [TIME_W-1:0] time_q     [0:DEPTH-1];
  reg     [DATA_W-1:0] data_q     [0:DEPTH-1];
  reg     [ PTR_W-1:0] wr_ptr_q;
  reg     [ PTR_W-1:0] rd_ptr_q;
  reg     [   PTR_W:0] count_q;

  wire    [TIME_W-1:0] head_age;
  wire    [ PTR_W-1:0] second_ptr;
  wire                 pending;
  wire                 pop;
  wire                 pop_two;
  wire    [   PTR_W:0] count_next;
  integer              i;

  // two oldest outstanding starts
  assign pending = (count_q != {(PTR_W + 1) {1'b0}});
  assign second_ptr = rd_ptr_q + 1'b1;
  assign second_pending_o = (count_q > {{PTR_W{1'b0}}, 1'b1});
  assign head_data_o = data_q[rd_ptr_q];
  assign second_data_o = data_q[second_ptr];
  assign head_age = tick_i - time_q[rd_ptr_q];

  // returns come back in order, so a valid answers the oldest start, or the
  // second-oldest when the caller has found the oldest lost
  assign accept_o = valid_i & pending;
  assign expire_o = pending & ~valid_i & (head_age >= timeout_i);
  assign pop = accept_o | expire_o;
  assign pop_two = accept_o & lost_i;
  assign count_next = count_q + {{PTR_W{1'b0}}, push_i} - {{PTR_W{1'b0}}, pop} -
      {{PTR_W{1'b0}}, pop_two};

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
      if (pop_two) begin
        rd_ptr_q <= second_ptr + 1'b1;
      end else if (pop) begin
        rd_ptr_q <= second_ptr;
      end
      count_q <= count_next;
    end
  end

endmodule
