module evr_tmr_reg_fv #(
    parameter integer WIDTH = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire [WIDTH-1:0] q_o,
    input wire [WIDTH-1:0] copy0,
    input wire [WIDTH-1:0] copy1,
    input wire [WIDTH-1:0] copy2
);

  // any one copy is outvoted
  always @(posedge clk) begin
    if (rst_n) begin
      if (copy1 == copy2) assert (q_o == copy1);
      if (copy0 == copy2) assert (q_o == copy0);
      if (copy0 == copy1) assert (q_o == copy0);
    end
  end

endmodule

bind evr_tmr_reg evr_tmr_reg_fv #(
    .WIDTH(WIDTH)
) u_tmr_reg_fv (
    .clk(clk),
    .rst_n(rst_n),
    .q_o(q_o),
    .copy0(copy0),
    .copy1(copy1),
    .copy2(copy2)
);
