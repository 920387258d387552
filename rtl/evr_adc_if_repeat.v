module evr_adc_if_repeat #(
    parameter integer COUNT_W = 16
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               sample_i,
    input  wire               same_i,
    input  wire [COUNT_W-1:0] limit_i,
    output wire               event_o
);

  reg  [COUNT_W-1:0] count_q;
  wire [  COUNT_W:0] count_inc;

  // a limit of zero turns the check off
  assign count_inc = {1'b0, count_q} + 1'b1;
  assign event_o = sample_i & same_i & (count_inc == {1'b0, limit_i}) &
      (limit_i != {COUNT_W{1'b0}});

  // the count saturates at the limit, so a run of repeats warns once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
    end else if (sample_i) begin
      if (!same_i) begin
        count_q <= {COUNT_W{1'b0}};
      end else if (count_q < limit_i) begin
        count_q <= count_inc[COUNT_W-1:0];
      end
    end
  end

endmodule
