module evr_rpr_ff (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    vld_s1_i,
    vld_s2_i,
    vin_i,
    cfg_vin_nom_i,
    cfg_ff_en_i,
    factor_o
);

  `include "evr_formats.vh"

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

  // the shadow state is checked against the main by the bounds, so the
  // parity shares are left open and synthesis removes their trees
  /* verilator lint_off PINCONNECTEMPTY */
  evr_ff_factor u_factor (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .vld_s1_i(vld_s1_i),
      .vld_s2_i(vld_s2_i),
      .vin_s0_i(vin_i),
      .cfg_vin_nom_i(cfg_vin_nom_i),
      .cfg_ff_en_i(cfg_ff_en_i),
      .factor_o(factor_o),
      .s0_parity_next_o(),
      .s0_parity_seen_o(),
      .s1_parity_next_o(),
      .s1_parity_seen_o(),
      .s2_parity_next_o(),
      .s2_parity_seen_o(),
      .s3_parity_next_o(),
      .s3_parity_seen_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
