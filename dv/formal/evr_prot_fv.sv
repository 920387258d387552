module evr_prot_fv (
    input wire        clk,
    input wire        rst_n,
    input wire [10:0] prot_fault_o,
    input wire        prot_kill_o
);

  `include "evr_regmap.vh"

  localparam [EVR_FAULT_W-1:0] SHUTDOWN_MASK = ~({{(EVR_FAULT_W - 1) {1'b0}}, 1'b1} << EVR_FAULT_RPR_LSB);

  // a latched shutdown fault raises the kill in the same clock
  always @(posedge clk) begin
    if (rst_n) begin
      if (|(prot_fault_o & SHUTDOWN_MASK)) assert (prot_kill_o);
    end
  end

endmodule

bind evr_prot evr_prot_fv u_prot_fv (
    .clk(clk),
    .rst_n(rst_n),
    .prot_fault_o(prot_fault_o),
    .prot_kill_o(prot_kill_o)
);
