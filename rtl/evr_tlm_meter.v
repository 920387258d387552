module evr_tlm_meter (
    clk,
    rst_n,
    upd_i,
    clear_i,
    window_i,
    vout_i,
    itot_i,
    vout_avg_o,
    iout_avg_o,
    pout_avg_o,
    vout_peak_o,
    iout_peak_o,
    pout_peak_o,
    energy_o
);

  `include "evr_formats.vh"
  `include "evr_tlm.vh"

  localparam integer VSUM_W = EVR_VOUT_W + EVR_WINDOW_MAX;
  localparam integer ISUM_W = EVR_ITOT_W + EVR_WINDOW_MAX;
  localparam integer PSUM_W = EVR_POWER_W + EVR_WINDOW_MAX;
  localparam integer IMAG_W = EVR_ITOT_W - 1;
  localparam [EVR_WINDOW_COUNT_W-1:0] COUNT_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire clear_i;
  input wire [EVR_WINDOW_W-1:0] window_i;
  input wire [EVR_VOUT_W-1:0] vout_i;
  input wire [EVR_ITOT_W-1:0] itot_i;
  output wire [EVR_VOUT_W-1:0] vout_avg_o;
  output wire [EVR_ITOT_W-1:0] iout_avg_o;
  output wire [EVR_POWER_W-1:0] pout_avg_o;
  output wire [EVR_VOUT_W-1:0] vout_peak_o;
  output wire [EVR_ITOT_W-1:0] iout_peak_o;
  output wire [EVR_POWER_W-1:0] pout_peak_o;
  output wire [EVR_ENERGY_W-1:0] energy_o;

  // update strobes, edges 1 to 4
  reg upd_s0_q;
  reg upd_s1_q;
  reg upd_s2_q;
  reg upd_s3_q;

  // samples and product
  reg [EVR_VOUT_W-1:0] vout_s1_q;
  reg [EVR_ITOT_W-1:0] itot_s1_q;
  reg [EVR_POWER_W-1:0] power_s2_q;

  // window
  reg window_open_q;
  reg [EVR_WINDOW_W-1:0] window_k_q;
  reg [EVR_WINDOW_COUNT_W-1:0] window_count_q;
  reg first_s2_q;
  reg last_s2_q;
  reg last_s3_q;
  reg [EVR_WINDOW_W-1:0] window_k_s3_q;

  // sums and averages
  reg [VSUM_W-1:0] vsum_q;
  reg [ISUM_W-1:0] isum_q;
  reg [PSUM_W-1:0] psum_q;
  reg [EVR_VOUT_W-1:0] vout_avg_q;
  reg [EVR_ITOT_W-1:0] iout_avg_q;
  reg [EVR_POWER_W-1:0] pout_avg_q;

  // peaks
  reg vi_peak_loaded_q;
  reg p_peak_loaded_q;
  reg [EVR_VOUT_W-1:0] vout_peak_q;
  reg [EVR_ITOT_W-1:0] iout_peak_q;
  reg [EVR_POWER_W-1:0] pout_peak_q;

  // energy
  reg [EVR_PREACC_W-1:0] preacc_q;
  reg carry_s3_q;
  reg [EVR_ENERGY_W-1:0] energy_q;

  // the clear pulse comes in the clock after the clear edge, while an update whose edge 0 is
  // that edge sits in stage 0, so stage 0 always moves on
  wire take_s1 = upd_s0_q;
  wire take_s2 = upd_s1_q & ~clear_i;
  wire take_s3 = upd_s2_q & ~clear_i;

  // power, negative current counts as zero
  wire [EVR_POWER_W-1:0] power = itot_s1_q[EVR_ITOT_W-1] ?
      {EVR_POWER_W{1'b0}} : vout_s1_q * itot_s1_q[IMAG_W-1:0];

  // window bookkeeping at edge 2
  wire first = ~window_open_q;
  wire [EVR_WINDOW_W-1:0] window_k = first ? window_i : window_k_q;
  wire [EVR_WINDOW_COUNT_W-1:0] window_count = first ? COUNT_ONE : window_count_q + COUNT_ONE;
  wire [EVR_WINDOW_COUNT_W-1:0] window_length = COUNT_ONE << window_k;
  wire last = window_count == window_length;

  // running sums
  wire [VSUM_W-1:0] vout_wide = {{(VSUM_W - EVR_VOUT_W) {1'b0}}, vout_s1_q};
  wire [ISUM_W-1:0] itot_wide = {{(ISUM_W - EVR_ITOT_W) {itot_s1_q[EVR_ITOT_W-1]}}, itot_s1_q};
  wire [PSUM_W-1:0] power_wide = {{(PSUM_W - EVR_POWER_W) {1'b0}}, power_s2_q};
  wire [VSUM_W-1:0] vsum_next = (first ? {VSUM_W{1'b0}} : vsum_q) + vout_wide;
  wire [ISUM_W-1:0] isum_next = (first ? {ISUM_W{1'b0}} : isum_q) + itot_wide;
  wire [PSUM_W-1:0] psum_next = (first_s2_q ? {PSUM_W{1'b0}} : psum_q) + power_wide;

  // averages round toward minus infinity
  wire [VSUM_W-1:0] vout_mean = vsum_q >> window_k_q;
  wire signed [ISUM_W-1:0] iout_mean = $signed(isum_q) >>> window_k_q;
  wire [PSUM_W-1:0] pout_mean = psum_q >> window_k_s3_q;

  // peaks
  wire vout_higher = ~vi_peak_loaded_q | (vout_s1_q > vout_peak_q);
  wire iout_higher = ~vi_peak_loaded_q | ($signed(itot_s1_q) > $signed(iout_peak_q));
  wire pout_higher = ~p_peak_loaded_q | (power_s2_q > pout_peak_q);

  // pre-accumulator carry
  wire [EVR_PREACC_W:0] preacc_sum = {1'b0, preacc_q} + {1'b0, power_s2_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_s0_q <= 1'b0;
      upd_s1_q <= 1'b0;
      upd_s2_q <= 1'b0;
      upd_s3_q <= 1'b0;
    end else begin
      upd_s0_q <= upd_i;
      upd_s1_q <= take_s1;
      upd_s2_q <= take_s2;
      upd_s3_q <= take_s3;
    end
  end

  // edge 1: samples
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vout_s1_q <= {EVR_VOUT_W{1'b0}};
      itot_s1_q <= {EVR_ITOT_W{1'b0}};
    end else if (take_s1) begin
      vout_s1_q <= vout_i;
      itot_s1_q <= itot_i;
    end
  end

  // edge 2: product, window, voltage and current sums and peaks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_s2_q <= {EVR_POWER_W{1'b0}};
      window_open_q <= 1'b0;
      window_k_q <= {EVR_WINDOW_W{1'b0}};
      window_count_q <= {EVR_WINDOW_COUNT_W{1'b0}};
      first_s2_q <= 1'b0;
      last_s2_q <= 1'b0;
      vsum_q <= {VSUM_W{1'b0}};
      isum_q <= {ISUM_W{1'b0}};
      vi_peak_loaded_q <= 1'b0;
      vout_peak_q <= {EVR_VOUT_W{1'b0}};
      iout_peak_q <= {EVR_ITOT_W{1'b0}};
    end else if (clear_i) begin
      window_open_q <= 1'b0;
      window_count_q <= {EVR_WINDOW_COUNT_W{1'b0}};
      first_s2_q <= 1'b0;
      last_s2_q <= 1'b0;
      vsum_q <= {VSUM_W{1'b0}};
      isum_q <= {ISUM_W{1'b0}};
      vi_peak_loaded_q <= 1'b0;
      vout_peak_q <= {EVR_VOUT_W{1'b0}};
      iout_peak_q <= {EVR_ITOT_W{1'b0}};
    end else if (upd_s1_q) begin
      power_s2_q <= power;
      window_open_q <= ~last;
      window_k_q <= window_k;
      window_count_q <= window_count;
      first_s2_q <= first;
      last_s2_q <= last;
      vsum_q <= vsum_next;
      isum_q <= isum_next;
      vi_peak_loaded_q <= 1'b1;
      if (vout_higher) begin
        vout_peak_q <= vout_s1_q;
      end
      if (iout_higher) begin
        iout_peak_q <= itot_s1_q;
      end
    end
  end

  // edge 3: voltage and current averages, power sum and peak, pre-accumulator
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vout_avg_q <= {EVR_VOUT_W{1'b0}};
      iout_avg_q <= {EVR_ITOT_W{1'b0}};
      psum_q <= {PSUM_W{1'b0}};
      p_peak_loaded_q <= 1'b0;
      pout_peak_q <= {EVR_POWER_W{1'b0}};
      preacc_q <= {EVR_PREACC_W{1'b0}};
      carry_s3_q <= 1'b0;
      last_s3_q <= 1'b0;
      window_k_s3_q <= {EVR_WINDOW_W{1'b0}};
    end else if (clear_i) begin
      vout_avg_q <= {EVR_VOUT_W{1'b0}};
      iout_avg_q <= {EVR_ITOT_W{1'b0}};
      psum_q <= {PSUM_W{1'b0}};
      p_peak_loaded_q <= 1'b0;
      pout_peak_q <= {EVR_POWER_W{1'b0}};
      preacc_q <= {EVR_PREACC_W{1'b0}};
      carry_s3_q <= 1'b0;
      last_s3_q <= 1'b0;
      window_k_s3_q <= {EVR_WINDOW_W{1'b0}};
    end else if (upd_s2_q) begin
      if (last_s2_q) begin
        vout_avg_q <= vout_mean[EVR_VOUT_W-1:0];
        iout_avg_q <= iout_mean[EVR_ITOT_W-1:0];
      end
      psum_q <= psum_next;
      p_peak_loaded_q <= 1'b1;
      if (pout_higher) begin
        pout_peak_q <= power_s2_q;
      end
      preacc_q <= preacc_sum[EVR_PREACC_W-1:0];
      carry_s3_q <= preacc_sum[EVR_PREACC_W];
      last_s3_q <= last_s2_q;
      window_k_s3_q <= window_k_q;
    end
  end

  // edge 4: power average and energy register
  wire energy_step = upd_s3_q & carry_s3_q;
  wire [EVR_ENERGY_W-1:0] energy_next = clear_i ? {EVR_ENERGY_W{1'b0}} :
      energy_step ? energy_q + 1'b1 : energy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pout_avg_q <= {EVR_POWER_W{1'b0}};
    end else if (clear_i) begin
      pout_avg_q <= {EVR_POWER_W{1'b0}};
    end else if (upd_s3_q && last_s3_q) begin
      pout_avg_q <= pout_mean[EVR_POWER_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_q <= {EVR_ENERGY_W{1'b0}};
    end else begin
      energy_q <= energy_next;
    end
  end

  assign vout_avg_o = vout_avg_q;
  assign iout_avg_o = iout_avg_q;
  assign pout_avg_o = pout_avg_q;
  assign vout_peak_o = vout_peak_q;
  assign iout_peak_o = iout_peak_q;
  assign pout_peak_o = pout_peak_q;
  assign energy_o = energy_q;

endmodule
