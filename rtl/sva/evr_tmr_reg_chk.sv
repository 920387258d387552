module evr_tmr_reg_chk #(
    parameter integer WIDTH = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire             en_i,
    input wire [WIDTH-1:0] d_i,
    input wire [WIDTH-1:0] q_o,
    input wire             mismatch_o,
    input wire [WIDTH-1:0] copy0,
    input wire [WIDTH-1:0] copy1,
    input wire [WIDTH-1:0] copy2
);

  // a single differing copy is outvoted
  a_mask_copy0 :
  assert property (@(posedge clk) disable iff (!rst_n) (copy1 == copy2) |-> (q_o == copy1));
  a_mask_copy1 :
  assert property (@(posedge clk) disable iff (!rst_n) (copy0 == copy2) |-> (q_o == copy0));
  a_mask_copy2 :
  assert property (@(posedge clk) disable iff (!rst_n) (copy0 == copy1) |-> (q_o == copy0));

  // mismatch flags exactly the cycles in which the copies differ
  a_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      mismatch_o == ((copy0 != copy1) || (copy1 != copy2)));

endmodule

bind evr_tmr_reg evr_tmr_reg_chk #(
    .WIDTH(WIDTH)
) u_tmr_reg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .en_i(en_i),
    .d_i(d_i),
    .q_o(q_o),
    .mismatch_o(mismatch_o),
    .copy0(copy0),
    .copy1(copy1),
    .copy2(copy2)
);
