module evr_tmr_reg #(
    parameter integer WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             en_i,
    input  wire [WIDTH-1:0] d_i,
    output wire [WIDTH-1:0] q_o,
    output wire             mismatch_o
);

  wire [WIDTH-1:0] copy0;
  wire [WIDTH-1:0] copy1;
  wire [WIDTH-1:0] copy2;
  wire [WIDTH-1:0] voted;
  wire [WIDTH-1:0] next;

  // per-bit majority
  assign voted = (copy0 & copy1) | (copy1 & copy2) | (copy0 & copy2);
  assign next = en_i ? d_i : voted;

  // each copy is its own instance so that synthesis keeps three flops per bit
  (* keep_hierarchy = "yes" *)
  evr_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy0 (
      .clk(clk),
      .rst_n(rst_n),
      .d_i(next),
      .q(copy0)
  );

  (* keep_hierarchy = "yes" *)
  evr_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy1 (
      .clk(clk),
      .rst_n(rst_n),
      .d_i(next),
      .q(copy1)
  );

  (* keep_hierarchy = "yes" *)
  evr_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy2 (
      .clk(clk),
      .rst_n(rst_n),
      .d_i(next),
      .q(copy2)
  );

  assign q_o = voted;
  assign mismatch_o = |((copy0 ^ copy1) | (copy1 ^ copy2));

endmodule
