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
    output wire [DATA_W-1:0] head_data_o,
    output wire              accept_o,
    output wire              expire_o
);

  localparam integer DEPTH = 1 << PTR_W;

  reg     [TIME_W-1:0] time_q   [0:DEPTH-1];
  reg     [DATA_W-1:0] data_q   [0:DEPTH-1];
  reg     [ PTR_W-1:0] wr_ptr_q;
  reg     [ PTR_W-1:0] rd_ptr_q;
  reg     [   PTR_W:0] count_q;

  wire    [TIME_W-1:0] head_age;
  wire                 pending;
  wire                 pop;
  integer              i;

  // oldest outstanding start
  assign pending = (count_q != {(PTR_W + 1) {1'b0}});
  assign head_data_o = data_q[rd_ptr_q];
  assign head_age = tick_i - time_q[rd_ptr_q];

  // returns come back in order, so a valid always answers the oldest start
  assign accept_o = valid_i & pending;
  assign expire_o = pending & ~valid_i & (head_age >= timeout_i);
  assign pop = accept_o | expire_o;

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
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push_i && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

endmodule
