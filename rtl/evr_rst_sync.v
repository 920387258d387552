module evr_rst_sync (
    input  wire clk,
    input  wire rst_async_n_i,
    output wire rst_sync_n_o
);

  reg [1:0] stage_q;

  // asserted at once, released on the second clock edge
  always @(posedge clk or negedge rst_async_n_i) begin
    if (!rst_async_n_i) begin
      stage_q <= 2'b00;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_sync_n_o = stage_q[1];

endmodule
