module evr_adc_if_frame #(
    parameter integer PHASES = 8
) (
    clk,
    rst_n,
    phase_mask_i,
    frame_o,
    frame_start_o,
    frame_seq_o,
    iph_start_o,
    iph_sel_o,
    tick_o
);

  `include "evr_formats.vh"

  localparam [EVR_FRAME_W-1:0] FRAME_LAST = EVR_FRAME_LEN[EVR_FRAME_W-1:0] - 1'b1;
  localparam [EVR_TAG_W-1:0] LAST_PHASE = PHASES[EVR_TAG_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire [PHASES-1:0] phase_mask_i;
  output wire [EVR_FRAME_W-1:0] frame_o;
  output wire frame_start_o;
  output wire frame_seq_o;
  output wire iph_start_o;
  output wire [EVR_TAG_W-1:0] iph_sel_o;
  output wire [EVR_TIMEOUT_W-1:0] tick_o;

  integer k;
  genvar g;

  reg [EVR_FRAME_W-1:0] frame_q;
  reg frame_start_q;
  reg frame_seq_q;
  reg iph_start_q;
  reg [EVR_TAG_W-1:0] iph_sel_q;
  reg [EVR_TIMEOUT_W-1:0] tick_q;

  wire frame_last;
  wire iph_slot_next;
  wire [PHASES-1:0] mask_above;
  reg [EVR_TAG_W-1:0] first_any;
  reg [EVR_TAG_W-1:0] first_above;
  wire [EVR_TAG_W-1:0] iph_sel_next;

  // current starts fall on the even frame counts
  assign frame_last = (frame_q == FRAME_LAST);
  assign iph_slot_next = frame_q[0];

  // round robin: lowest active phase above the last one served, else the lowest
  generate
    for (g = 0; g < PHASES; g = g + 1) begin : g_above
      if (g == 0) begin : g_first
        assign mask_above[g] = 1'b0;
      end else begin : g_rest
        assign mask_above[g] = phase_mask_i[g] & (iph_sel_q < g);
      end
    end
  endgenerate

  always @(*) begin
    first_any   = {EVR_TAG_W{1'b0}};
    first_above = {EVR_TAG_W{1'b0}};
    for (k = PHASES - 1; k >= 0; k = k - 1) begin
      if (phase_mask_i[k]) begin
        first_any = k[EVR_TAG_W-1:0];
      end
      if (mask_above[k]) begin
        first_above = k[EVR_TAG_W-1:0];
      end
    end
  end

  assign iph_sel_next = (|mask_above) ? first_above : first_any;

  // the counter leaves reset at its last count, so the first edge issues the first starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q       <= FRAME_LAST;
      frame_start_q <= 1'b0;
      frame_seq_q   <= 1'b0;
      iph_start_q   <= 1'b0;
      iph_sel_q     <= LAST_PHASE;
      tick_q        <= {EVR_TIMEOUT_W{1'b0}};
    end else begin
      frame_q       <= frame_q + 1'b1;
      frame_start_q <= frame_last;
      tick_q        <= tick_q + 1'b1;
      if (frame_start_q) begin
        frame_seq_q <= ~frame_seq_q;
      end
      iph_start_q <= iph_slot_next & (|phase_mask_i);
      if (iph_slot_next && (|phase_mask_i)) begin
        iph_sel_q <= iph_sel_next;
      end
    end
  end

  assign frame_o       = frame_q;
  assign frame_start_o = frame_start_q;
  assign frame_seq_o   = frame_seq_q;
  assign iph_start_o   = iph_start_q;
  assign iph_sel_o     = iph_sel_q;
  assign tick_o        = tick_q;

endmodule
