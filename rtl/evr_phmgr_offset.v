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
  localparam integer TMR_NUM = 6;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] mask_i;
  input wire [SLOT_W-1:0] slot_i;
  input wire [EVR_PH_COUNT_W-1:0] count_i;
  input wire [EVR_COARSE_W-1:0] period_i;
  output wire [TABLE_W-1:0] offset_o;
  output wire ready_o;
  output wire tmr_err_o;

  // R[n] = ceil(65536 / n) as an odd factor and a shift
  localparam integer THIRD = 10923;
  localparam integer FIFTH = 3277;
  localparam integer SEVENTH = 9363;
  localparam integer THIRD_W = EVR_COARSE_W + $clog2(THIRD);
  localparam integer FIFTH_W = EVR_COARSE_W + $clog2(FIFTH);
  localparam integer SEVENTH_W = EVR_COARSE_W + $clog2(SEVENTH);

  wire [TMR_NUM-1:0] mismatch;

  // stage 1: source copy and the period times each odd factor
  wire [SOURCE_W-1:0] source = {mask_i, slot_i, count_i, period_i};
  wire [SOURCE_W-1:0] source_q;

  // Only the period goes through a multiplier here, because the staged count arrives late
  // from its voter. The count picks the step from these registers in stage 2.
  wire [THIRD_W-1:0] third_d = {{(THIRD_W - EVR_COARSE_W) {1'b0}}, period_i} * THIRD[THIRD_W-1:0];
  wire [FIFTH_W-1:0] fifth_d = {{(FIFTH_W - EVR_COARSE_W) {1'b0}}, period_i} * FIFTH[FIFTH_W-1:0];
  wire [SEVENTH_W-1:0] seventh_d = {{(SEVENTH_W - EVR_COARSE_W) {1'b0}}, period_i} *
      SEVENTH[SEVENTH_W-1:0];
  // Each product has a register of its own. Their low bits are equal, and synthesis joins
  // equal flops inside one TMR copy.
  wire [THIRD_W-1:0] third_q;
  wire [FIFTH_W-1:0] fifth_q;
  wire [SEVENTH_W-1:0] seventh_q;

  wire changed = source != source_q;

  // stage 2: step P x R[count]
  wire [EVR_PH_COUNT_W-1:0] source_count = source_q[EVR_COARSE_W+:EVR_PH_COUNT_W];
  wire [EVR_COARSE_W-1:0] source_period = source_q[EVR_COARSE_W-1:0];
  wire [STEP_W-1:0] period_wide = {{(STEP_W - EVR_COARSE_W) {1'b0}}, source_period};
  wire [STEP_W-1:0] third_wide = {{(STEP_W - THIRD_W) {1'b0}}, third_q};
  wire [STEP_W-1:0] fifth_wide = {{(STEP_W - FIFTH_W) {1'b0}}, fifth_q};
  wire [STEP_W-1:0] seventh_wide = {{(STEP_W - SEVENTH_W) {1'b0}}, seventh_q};
  reg [STEP_W-1:0] step;

  always @* begin
    case (source_count)
      4'd1: step = period_wide << 16;
      4'd2: step = period_wide << 15;
      4'd3: step = third_wide << 1;
      4'd4: step = period_wide << 14;
      4'd5: step = fifth_wide << 2;
      4'd6: step = third_wide;
      4'd7: step = seventh_wide;
      4'd8: step = period_wide << 13;
      default: step = {STEP_W{1'b0}};
    endcase
  end

  // offset of every slot, then each phase takes the offset of its slot
  wire [TABLE_W-1:0] slot_offset;

  genvar s;
  generate
    for (s = 0; s < N; s = s + 1) begin : g_slot
      localparam [IDX_W-1:0] SLOT = s;
      // only the integer bits below P are kept
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MULT_W-1:0] product = {{IDX_W{1'b0}}, step} * {{STEP_W{1'b0}}, SLOT};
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
      .WIDTH(THIRD_W),
      .RESET_VALUE({THIRD_W{1'b0}})
  ) u_third (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(third_d),
      .q_o(third_q),
      .mismatch_o(mismatch[1])
  );

  evr_tmr_reg #(
      .WIDTH(FIFTH_W),
      .RESET_VALUE({FIFTH_W{1'b0}})
  ) u_fifth (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(fifth_d),
      .q_o(fifth_q),
      .mismatch_o(mismatch[2])
  );

  evr_tmr_reg #(
      .WIDTH(SEVENTH_W),
      .RESET_VALUE({SEVENTH_W{1'b0}})
  ) u_seventh (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(seventh_d),
      .q_o(seventh_q),
      .mismatch_o(mismatch[3])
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
      .mismatch_o(mismatch[4])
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
      .mismatch_o(mismatch[5])
  );

  assign offset_o  = offset_q;
  assign ready_o   = !changed && settled_q;
  assign tmr_err_o = |mismatch;

endmodule
