module evr_regs_sig_chk (
    input wire clk,
    input wire rst_n,
    input wire write_i,
    input wire refresh_i,
    input wire land_i,
    input wire change_q,
    input wire partial_q
);

  // a shadow write reaches the shadow signature two clocks later, so no landing or refresh may
  // read it while the change is on its way
  a_land_after_change :
  assert property (@(posedge clk) disable iff (!rst_n) land_i |-> !change_q && !partial_q);

  a_refresh_after_change :
  assert property (@(posedge clk) disable iff (!rst_n) refresh_i |-> !change_q && !partial_q);

  a_change_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_i |=> change_q ##1 partial_q);

endmodule

bind evr_regs_sig evr_regs_sig_chk u_sig_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write_i(write_i),
    .refresh_i(refresh_i),
    .land_i(land_i),
    .change_q(change_q),
    .partial_q(partial_q)
);
