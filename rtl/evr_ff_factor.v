module evr_ff_factor (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    vld_s1_i,
    vld_s2_i,
    vin_s0_i,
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

  // reciprocal table
  localparam integer ROM_INDEX_W = 6;
  localparam integer ROM_STEP_W = 16;
  localparam integer ROM_FRAC_W = 4;
  localparam integer INTERP_W = ROM_STEP_W + ROM_FRAC_W;

  // factor product, taken in two pieces at edge 1
  localparam integer RECIP_LO_W = 9;
  localparam integer RECIP_HI_W = EVR_RECIP_W - RECIP_LO_W;
  localparam integer FFPROD_W = EVR_VIN_W + EVR_RECIP_W;
  localparam integer FFPROD_HI_W = EVR_VIN_W + RECIP_HI_W;
  localparam integer FFPROD_LO_W = EVR_VIN_W + RECIP_LO_W;
  localparam integer FFPROD_SHIFT = 10;

  // edge-1 registers, each with its own parity bit
  localparam integer S1_N = 5;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire upd_s0_i;
  input wire vld_s1_i;
  input wire vld_s2_i;
  input wire [EVR_VIN_W-1:0] vin_s0_i;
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

  localparam [EVR_FF_W-1:0] FF_ONE = EVR_FF_ONE[EVR_FF_W-1:0];
  localparam [EVR_FF_W-1:0] FF_MAX = {EVR_FF_W{1'b1}};
  localparam [EVR_VIN_W-1:0] VIN_FLOOR = EVR_RECIP_VMIN[EVR_VIN_W-1:0];

  // edge 0
  reg [EVR_RECIP_W-1:0] recip_s0;
  reg recip_ok_s0;

  // reciprocal interpolation
  reg [EVR_RECIP_W-1:0] recip_base_s1;
  reg [ROM_STEP_W-1:0] recip_step_s1;
  reg [ROM_FRAC_W-1:0] recip_frac_s1;
  reg [EVR_RECIP_W-1:0] recip_base_s2;
  reg [ROM_STEP_W-1:0] recip_drop_s2;
  reg [EVR_RECIP_W-1:0] recip_next;
  reg recip_next_ok;

  // factor
  reg [FFPROD_HI_W-1:0] ffprod_hi_s1;
  reg [FFPROD_LO_W-1:0] ffprod_lo_s1;
  reg [EVR_FF_W-1:0] factor_s2;

  // the low bits of the interpolation and of the product fall below the
  // binary point
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INTERP_W-1:0] recip_interp;
  wire [FFPROD_W-1:0] ffprod;
  /* verilator lint_on UNUSEDSIGNAL */

  // edge 0: reciprocal of the previous update's vin
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_s0 <= {EVR_RECIP_W{1'b0}};
      recip_ok_s0 <= 1'b0;
    end else if (upd_i) begin
      recip_s0 <= recip_next;
      recip_ok_s0 <= recip_next_ok;
    end
  end

  // edge 1: table lookup for the vin code held since edge 0
  wire [  EVR_VIN_W-1:0] vin_floor = (vin_s0_i < VIN_FLOOR) ? VIN_FLOOR : vin_s0_i;
  wire [  EVR_VIN_W-1:0] vin_offset = vin_floor - VIN_FLOOR;
  wire [ROM_INDEX_W-1:0] rom_index = vin_offset[EVR_VIN_W-1:ROM_FRAC_W];
  wire [EVR_RECIP_W-1:0] rom_base;
  wire [ ROM_STEP_W-1:0] rom_step;

  evr_recip_rom u_recip_rom (
      .index_i(rom_index),
      .base_o (rom_base),
      .step_o (rom_step)
  );

  // edges 2 and 3: interpolation, off the update path
  assign recip_interp = recip_step_s1 * recip_frac_s1;
  wire [EVR_RECIP_W-1:0] recip_next_d = recip_base_s2 - {{(EVR_RECIP_W - ROM_STEP_W) {1'b0}}, recip_drop_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_base_s1 <= {EVR_RECIP_W{1'b0}};
      recip_step_s1 <= {ROM_STEP_W{1'b0}};
      recip_frac_s1 <= {ROM_FRAC_W{1'b0}};
      recip_base_s2 <= {EVR_RECIP_W{1'b0}};
      recip_drop_s2 <= {ROM_STEP_W{1'b0}};
      recip_next <= {EVR_RECIP_W{1'b0}};
      recip_next_ok <= 1'b0;
    end else begin
      if (upd_s0_i) begin
        recip_base_s1 <= rom_base;
        recip_step_s1 <= rom_step;
        recip_frac_s1 <= vin_offset[ROM_FRAC_W-1:0];
      end
      if (vld_s1_i) begin
        recip_base_s2 <= recip_base_s1;
        recip_drop_s2 <= recip_interp[INTERP_W-1:ROM_FRAC_W];
      end
      if (vld_s2_i) begin
        recip_next <= recip_base_s2 - {{(EVR_RECIP_W - ROM_STEP_W) {1'b0}}, recip_drop_s2};
        recip_next_ok <= 1'b1;
      end
    end
  end

  // edge 1: nominal vin times the reciprocal of the last update
  wire [FFPROD_HI_W-1:0] ffprod_hi_next = cfg_vin_nom_i * recip_s0[EVR_RECIP_W-1:RECIP_LO_W];
  wire [FFPROD_LO_W-1:0] ffprod_lo_next = cfg_vin_nom_i * recip_s0[RECIP_LO_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffprod_hi_s1 <= {FFPROD_HI_W{1'b0}};
      ffprod_lo_s1 <= {FFPROD_LO_W{1'b0}};
    end else if (upd_s0_i) begin
      ffprod_hi_s1 <= ffprod_hi_next;
      ffprod_lo_s1 <= ffprod_lo_next;
    end
  end

  // edge 2: factor from this update's settings
  assign ffprod = {ffprod_hi_s1, {RECIP_LO_W{1'b0}}} + {{RECIP_HI_W{1'b0}}, ffprod_lo_s1};
  wire ffprod_over = |ffprod[FFPROD_W-1:EVR_FF_W+FFPROD_SHIFT];

  reg [EVR_FF_W-1:0] factor_next;
  always @(*) begin
    if (!cfg_ff_en_i || !recip_ok_s0) begin
      factor_next = FF_ONE;
    end else if (ffprod_over) begin
      factor_next = FF_MAX;
    end else begin
      factor_next = ffprod[EVR_FF_W+FFPROD_SHIFT-1:FFPROD_SHIFT];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_s2 <= FF_ONE;
    end else if (vld_s1_i) begin
      factor_s2 <= factor_next;
    end
  end

  assign factor_o = factor_s2;

  // parity shares, next and as held
  assign s0_parity_next_o = ^{recip_next, recip_next_ok};
  assign s0_parity_seen_o = ^{recip_s0, recip_ok_s0};

  assign s1_parity_next_o = {
    ^ffprod_hi_next, ^ffprod_lo_next, ^rom_base, ^rom_step, ^vin_offset[ROM_FRAC_W-1:0]
  };
  assign s1_parity_seen_o = {
    ^ffprod_hi_s1, ^ffprod_lo_s1, ^recip_base_s1, ^recip_step_s1, ^recip_frac_s1
  };

  assign s2_parity_next_o = ^{factor_next, recip_base_s1, recip_interp[INTERP_W-1:ROM_FRAC_W]};
  assign s2_parity_seen_o = ^{factor_s2, recip_base_s2, recip_drop_s2};

  // recip_next_ok loads a one with every edge 3
  assign s3_parity_next_o = ^{recip_next_d, 1'b1};
  assign s3_parity_seen_o = ^{recip_next, recip_next_ok};

endmodule
