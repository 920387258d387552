module evr_pid_ff (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    vld_s1_i,
    vld_s2_i,
    vin_i,
    cfg_vin_nom_i,
    cfg_ff_en_i,
    factor_o,
    s0_parity_next_o,
    s0_parity_seen_o,
    s1_parity_next_o,
    s1_parity_seen_o,
    s2_parity_next_o,
    s2_parity_seen_o,
    s3_parity_next_o,
    s3_parity_seen_o
);

  `include "evr_formats.vh"

  // edge-1 registers of this block, each with its own parity bit
  localparam integer S1_N = 5;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire upd_s0_i;
  input wire vld_s1_i;
  input wire vld_s2_i;
  input wire [EVR_VIN_W-1:0] vin_i;
  input wire [EVR_VIN_W-1:0] cfg_vin_nom_i;
  input wire cfg_ff_en_i;
  output wire [EVR_FF_W-1:0] factor_o;
  output wire s0_parity_next_o;
  output wire s0_parity_seen_o;
  output wire [S1_N-1:0] s1_parity_next_o;
  output wire [S1_N-1:0] s1_parity_seen_o;
  output wire s2_parity_next_o;
  output wire s2_parity_seen_o;
  output wire s3_parity_next_o;
  output wire s3_parity_seen_o;

  reg [EVR_VIN_W-1:0] vin_s0;
  wire s0_parity_factor_next;
  wire s0_parity_factor_seen;

  // edge 0 capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vin_s0 <= {EVR_VIN_W{1'b0}};
    end else if (upd_i) begin
      vin_s0 <= vin_i;
    end
  end

  evr_ff_factor u_factor (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .vld_s1_i(vld_s1_i),
      .vld_s2_i(vld_s2_i),
      .vin_s0_i(vin_s0),
      .cfg_vin_nom_i(cfg_vin_nom_i),
      .cfg_ff_en_i(cfg_ff_en_i),
      .factor_o(factor_o),
      .s0_parity_next_o(s0_parity_factor_next),
      .s0_parity_seen_o(s0_parity_factor_seen),
      .s1_parity_next_o(s1_parity_next_o),
      .s1_parity_seen_o(s1_parity_seen_o),
      .s2_parity_next_o(s2_parity_next_o),
      .s2_parity_seen_o(s2_parity_seen_o),
      .s3_parity_next_o(s3_parity_next_o),
      .s3_parity_seen_o(s3_parity_seen_o)
  );

  // shares of the parity groups of evr_pid, next and as held
  assign s0_parity_next_o = ^vin_i ^ s0_parity_factor_next;
  assign s0_parity_seen_o = ^vin_s0 ^ s0_parity_factor_seen;

endmodule
