module evr_regs_word_fv (
    input wire        clk,
    input wire        rst_n,
    input wire        land_i,
    input wire        repair_a_i,
    input wire        repair_b_i,
    input wire [31:0] shadow_o,
    input wire [31:0] copy_a_o,
    input wire [31:0] copy_b_o
);

  reg        past_valid = 1'b0;
  reg        past_land;
  reg        past_repair_a;
  reg        past_repair_b;
  reg [31:0] past_shadow;
  reg [31:0] past_copy_a;
  reg [31:0] past_copy_b;

  always @(posedge clk) begin
    past_valid <= rst_n;
    past_land <= land_i;
    past_repair_a <= repair_a_i;
    past_repair_b <= repair_b_i;
    past_shadow <= shadow_o;
    past_copy_a <= copy_a_o;
    past_copy_b <= copy_b_o;
  end

  // both copies take the shadow word at the landing edge and change at no other edge but a repair
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      if (past_land) assert ((copy_a_o == past_shadow) && (copy_b_o == past_shadow));
      if (!past_land && !past_repair_a) assert (copy_a_o == past_copy_a);
      if (!past_land && !past_repair_b) assert (copy_b_o == past_copy_b);
    end
  end

endmodule

bind evr_regs_word evr_regs_word_fv u_regs_word_fv (
    .clk(clk),
    .rst_n(rst_n),
    .land_i(land_i),
    .repair_a_i(repair_a_i),
    .repair_b_i(repair_b_i),
    .shadow_o(shadow_o),
    .copy_a_o(copy_a_o),
    .copy_b_o(copy_b_o)
);
