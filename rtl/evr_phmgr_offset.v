module evr_phmgr_offset #(
    parameter integer PHASES = 8
) (
    clk,
    rst_n,
    mask_i,
    slot_i,
    count_i,
    period_i,
    offset_o,
    ready_o,
    tmr_err_o
);

  `include "evr_formats.vh"

  localparam integer N = PHASES;
  localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam integer SLOT_W = N * IDX_W;
  localparam integer OFS_W = EVR_COARSE_W;
  // R[n] is at most 2^16, so P x R[n] is one bit narrower than its operands together
  localparam integer STEP_W = EVR_COARSE_W + EVR_INVN_W - 1;
  localparam integer MULT_W = STEP_W + IDX_W;
  localparam integer SOURCE_W = N + SLOT_W + EVR_PH_COUNT_W + EVR_COARSE_W;
  localparam integer TABLE_W = N * OFS_W;
  localparam integer TMR_NUM = 4;
  localparam integer TABLE_COUNTS = 8;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] mask_i;
  input wire [SLOT_W-1:0] slot_i;
  input wire [EVR_PH_COUNT_W-1:0] count_i;
  input wire [EVR_COARSE_W-1:0] period_i;
  output wire [TABLE_W-1:0] offset_o;
  output wire ready_o;
  output wire tmr_err_o;

  // ceil(65536 / n), entry 0 unused
  function [EVR_INVN_W-1:0] inverse;
    input [EVR_PH_COUNT_W-1:0] count;
    begin
      case (count)
        4'd1: inverse = 17'd65536;
        4'd2: inverse = 17'd32768;
        4'd3: inverse = 17'd21846;
        4'd4: inverse = 17'd16384;
        4'd5: inverse = 17'd13108;
        4'd6: inverse = 17'd10923;
        4'd7: inverse = 17'd9363;
        4'd8: inverse = 17'd8192;
        default: inverse = {EVR_INVN_W{1'b0}};
      endcase
    end
  endfunction

  wire [TMR_NUM-1:0] mismatch;

  // stage 1: source copy and P x R[count]
  wire [SOURCE_W-1:0] source = {mask_i, slot_i, count_i, period_i};
  wire [SOURCE_W-1:0] source_q;
  wire [STEP_W-1:0] step_q;
  reg [STEP_W-1:0] step_d;
  integer n;

  // The count comes through the staged voter with a large fan-out, so every product is formed
  // from the period alone and the count only selects one of them. A table lookup in front of a
  // full multiply missed the clock.
  always @* begin
    step_d = {STEP_W{1'b0}};
    for (n = 1; n <= TABLE_COUNTS; n = n + 1) begin
      if (count_i == n[EVR_PH_COUNT_W-1:0]) begin
        step_d = {{(STEP_W - EVR_COARSE_W) {1'b0}}, period_i} *
            {{(STEP_W - EVR_INVN_W) {1'b0}}, inverse(n[EVR_PH_COUNT_W-1:0])};
      end
    end
  end

  wire changed = source != source_q;

  // stage 2: offset of every slot, then each phase takes the offset of its slot
  wire [TABLE_W-1:0] slot_offset;

  genvar s;
  generate
    for (s = 0; s < N; s = s + 1) begin : g_slot
      localparam [IDX_W-1:0] SLOT = s;
      // only the integer bits below P are kept
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MULT_W-1:0] product = {{IDX_W{1'b0}}, step_q} * {{STEP_W{1'b0}}, SLOT};
      /* verilator lint_on UNUSEDSIGNAL */
      assign slot_offset[s*OFS_W+:OFS_W] = product[EVR_INVN_FRAC+:OFS_W];
    end
  endgenerate

  wire [N-1:0] source_mask = source_q[SOURCE_W-1-:N];
  wire [SLOT_W-1:0] source_slot = source_q[SOURCE_W-N-1-:SLOT_W];
  wire [TABLE_W-1:0] offset_q;
  reg [TABLE_W-1:0] offset_d;
  integer k;
  integer j;

  always @* begin
    offset_d = {TABLE_W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        if (source_mask[k] && (source_slot[k*IDX_W+:IDX_W] == j[IDX_W-1:0])) begin
          offset_d[k*OFS_W+:OFS_W] = slot_offset[j*OFS_W+:OFS_W];
        end
      end
    end
  end

  // input unchanged over the last three edges
  wire settled_q;
  wire settled_d = !changed;

  evr_tmr_reg #(
      .WIDTH(SOURCE_W),
      .RESET_VALUE({SOURCE_W{1'b0}})
  ) u_source (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(source),
      .q_o(source_q),
      .mismatch_o(mismatch[0])
  );

  evr_tmr_reg #(
      .WIDTH(STEP_W),
      .RESET_VALUE({STEP_W{1'b0}})
  ) u_step (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(step_d),
      .q_o(step_q),
      .mismatch_o(mismatch[1])
  );

  evr_tmr_reg #(
      .WIDTH(TABLE_W),
      .RESET_VALUE({TABLE_W{1'b0}})
  ) u_offset (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(offset_d),
      .q_o(offset_q),
      .mismatch_o(mismatch[2])
  );

  evr_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_settle (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(settled_d),
      .q_o(settled_q),
      .mismatch_o(mismatch[3])
  );

  assign offset_o = offset_q;
  assign ready_o = !changed && settled_q;
  assign tmr_err_o = |mismatch;

endmodule
