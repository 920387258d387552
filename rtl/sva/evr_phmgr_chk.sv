module evr_phmgr_chk #(
    parameter integer PHASES = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire                upd_i,
    input wire                ready_q,
    input wire [         8:0] snap_period_q,
    input wire [  PHASES-1:0] phmgr_mask_o,
    input wire [         3:0] phmgr_count_o,
    input wire [PHASES*9-1:0] phmgr_offset_o
);

  `include "evr_formats.vh"

  localparam integer OFS_W = EVR_COARSE_W;

  // period that the presented offsets were computed for
  reg [EVR_COARSE_W-1:0] shown_period;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_period <= {EVR_COARSE_W{1'b0}};
    end else if (upd_i && ready_q) begin
      shown_period <= snap_period_q;
    end
  end

  // the presented set changes only at an update boundary
  a_mask_at_update :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(phmgr_mask_o) |-> $past(upd_i));
  a_count_at_update :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(phmgr_count_o) |-> $past(upd_i));
  a_offset_at_update :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(phmgr_offset_o) |-> $past(upd_i));

  a_count_popcount :
  assert property (@(posedge clk) disable iff (!rst_n) phmgr_count_o == $countones(phmgr_mask_o));

  genvar k;
  generate
    for (k = 0; k < PHASES; k = k + 1) begin : g_phase
      wire [OFS_W-1:0] offset = phmgr_offset_o[k*OFS_W+:OFS_W];

      a_offset_in_period :
      assert property (@(posedge clk) disable iff (!rst_n)
          (shown_period == 0) ? (offset == 0) : (offset < shown_period));
      a_idle_offset_zero :
      assert property (@(posedge clk) disable iff (!rst_n) !phmgr_mask_o[k] |-> (offset == 0));
    end
  endgenerate

endmodule

bind evr_phmgr evr_phmgr_chk #(
    .PHASES(PHASES)
) u_phmgr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_i(upd_i),
    .ready_q(ready_q),
    .snap_period_q(snap_period_q),
    .phmgr_mask_o(phmgr_mask_o),
    .phmgr_count_o(phmgr_count_o),
    .phmgr_offset_o(phmgr_offset_o)
);
