module evr_regs_word #(
    parameter [31:0] MASK = 32'hFFFF_FFFF,
    parameter [31:0] RESET = 32'h0000_0000,
    parameter integer SHADOW = 1
) (
    clk,
    rst_n,
    write_i,
    wdata_i,
    refresh_i,
    land_i,
    repair_a_i,
    repair_b_i,
    shadow_o,
    parity_err_o,
    copy_a_o,
    copy_b_o
);

  `include "evr_regmap.vh"

  input wire clk;
  input wire rst_n;
  // a derived pair writes and refreshes nothing of its own
  /* verilator lint_off UNUSEDSIGNAL */
  input wire write_i;
  input wire [EVR_DATA_W-1:0] wdata_i;
  input wire refresh_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire land_i;
  input wire repair_a_i;
  input wire repair_b_i;
  output wire [EVR_DATA_W-1:0] shadow_o;
  output wire parity_err_o;
  output wire [EVR_DATA_W-1:0] copy_a_o;
  output wire [EVR_DATA_W-1:0] copy_b_o;

  wire [EVR_DATA_W-1:0] active_q;
  wire [EVR_DATA_W-1:0] copy_b_q;
  wire [EVR_DATA_W-1:0] shadow_word;

  // every reader takes the masked words, so the flops of undefined bits have no load
  wire [EVR_DATA_W-1:0] active_word = active_q & MASK;
  wire [EVR_DATA_W-1:0] copy_b_word = copy_b_q & MASK;
  /* verilator lint_off UNUSEDSIGNAL */
  wire refresh = refresh_i && active_word == copy_b_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // shadow word, or the value derived from another shadow word
  generate
    if (SHADOW != 0) begin : g_shadow
      reg [EVR_DATA_W-1:0] shadow_q;
      reg parity_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q <= RESET & MASK;
          parity_q <= ^(RESET & MASK);
        end else if (write_i) begin
          shadow_q <= wdata_i & MASK;
          parity_q <= ^(wdata_i & MASK);
        end else if (refresh) begin
          shadow_q <= active_word;
          parity_q <= ^active_word;
        end
      end

      assign shadow_word  = shadow_q & MASK;
      assign parity_err_o = parity_q ^ (^shadow_word);
    end else begin : g_derived
      assign shadow_word  = wdata_i & MASK;
      assign parity_err_o = 1'b0;
    end
  endgenerate

  // copies A and B, each its own instance so that synthesis keeps both
  (* keep_hierarchy = "yes" *)
  evr_regs_copy #(
      .WIDTH(EVR_DATA_W),
      .RESET_VALUE(RESET & MASK)
  ) u_copy_a (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(land_i || repair_a_i),
      .d_i(land_i ? shadow_word : copy_b_word),
      .q(active_q)
  );

  (* keep_hierarchy = "yes" *)
  evr_regs_copy #(
      .WIDTH(EVR_DATA_W),
      .RESET_VALUE(RESET & MASK)
  ) u_copy_b (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(land_i || repair_b_i),
      .d_i(land_i ? shadow_word : active_word),
      .q(copy_b_q)
  );

  assign shadow_o = shadow_word;
  assign copy_a_o = active_word;
  assign copy_b_o = copy_b_word;

endmodule
