module evr_regs_word_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        land_i,
    input wire        repair_a_i,
    input wire        repair_b_i,
    input wire [31:0] shadow_o,
    input wire [31:0] copy_a_o,
    input wire [31:0] copy_b_o
);

  // a commit loads both copies of every word from the shadow set at one edge
  a_land_loads_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_i |=> (copy_a_o == $past(shadow_o)) && (copy_b_o == $past(shadow_o)));

  // benches that deposit upsets into the copies define EVR_COPY_DEPOSITS, because a deposit
  // changes a copy between two edges without a load
`ifndef EVR_COPY_DEPOSITS
  a_copy_a_only_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !land_i && !repair_a_i |=> copy_a_o == $past(copy_a_o));
  a_copy_b_only_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !land_i && !repair_b_i |=> copy_b_o == $past(copy_b_o));
`endif

endmodule

bind evr_regs_word evr_regs_word_chk u_regs_word_chk (
    .clk(clk),
    .rst_n(rst_n),
    .land_i(land_i),
    .repair_a_i(repair_a_i),
    .repair_b_i(repair_b_i),
    .shadow_o(shadow_o),
    .copy_a_o(copy_a_o),
    .copy_b_o(copy_b_o)
);
