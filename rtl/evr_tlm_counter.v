module evr_tlm_counter (
    clk,
    rst_n,
    event_i,
    count_o
);

  `include "evr_formats.vh"
  `include "evr_tlm.vh"

  localparam [EVR_COUNTER_W-1:0] COUNT_TOP = {EVR_COUNTER_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire event_i;
  output wire [EVR_COUNTER_W-1:0] count_o;

  reg [EVR_COUNTER_W-1:0] count_q;

  wire step = event_i && count_q != COUNT_TOP;
  wire [EVR_COUNTER_W-1:0] count_next = step ? count_q + 1'b1 : count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {EVR_COUNTER_W{1'b0}};
    end else begin
      count_q <= count_next;
    end
  end

  assign count_o = count_q;

endmodule
