module evr_bal #(
    parameter integer PHASES = 8
) (
    clk,
    rst_n,
    upd_i,
    cmd_duty_i,
    cmd_vld_i,
    iph_i,
    iph_vld_i,
    iph_tag_i,
    phase_mask_i,
    phase_count_i,
    cfg_balance_i,
    cfg_diode_i,
    cfg_bal_limit_i,
    cfg_bal_gain_i,
    cfg_bal_igain_i,
    cfg_ocp_phase_cbc_i,
    cfg_ocp_neg_i,
    cfg_de_i,
    bal_duty_o,
    bal_vld_o,
    bal_end_o,
    bal_off_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire [EVR_DUTY_W-1:0] cmd_duty_i;
  input wire cmd_vld_i;
  input wire [PHASES*EVR_IPH_W-1:0] iph_i;
  input wire iph_vld_i;
  input wire [EVR_TAG_W-1:0] iph_tag_i;
  input wire [PHASES-1:0] phase_mask_i;
  input wire [EVR_STATUS_COUNT_W-1:0] phase_count_i;
  input wire cfg_balance_i;
  input wire cfg_diode_i;
  input wire [EVR_BAL_LIMIT_W-1:0] cfg_bal_limit_i;
  input wire [EVR_COUNT_W-1:0] cfg_bal_gain_i;
  input wire [EVR_COUNT_W-1:0] cfg_bal_igain_i;
  input wire [EVR_IPH_W-1:0] cfg_ocp_phase_cbc_i;
  input wire [EVR_IPH_W-1:0] cfg_ocp_neg_i;
  input wire [EVR_IPH_W-1:0] cfg_de_i;
  output reg [PHASES*EVR_DUTY_W-1:0] bal_duty_o;
  output reg bal_vld_o;
  output reg [PHASES-1:0] bal_end_o;
  output reg [PHASES-1:0] bal_off_o;

  localparam integer N = PHASES;
  localparam integer IPH_W = EVR_IPH_W;
  localparam integer COUNT_W = EVR_STATUS_COUNT_W;

  // filtered current, current code with FILTER_FRAC fraction bits
  localparam integer FILTER_FRAC = 8;
  localparam integer FILTER_SHIFT = 4;
  localparam integer FILTER_W = IPH_W + FILTER_FRAC;

  // average over the active phases
  localparam integer GROUP_SIZE = 4;
  localparam integer GROUPS = (N + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam integer GROUP_W = FILTER_W + 2;
  localparam integer SUM_W = FILTER_W + 3;
  localparam integer PRODUCT_W = SUM_W + EVR_INVN_W + 1;
  localparam integer AVERAGE_W = SUM_W;
  localparam integer ERROR_W = SUM_W + 1;

  // trim in 1/1024 of the command
  localparam integer LIMIT_W = EVR_BAL_LIMIT_W;
  localparam integer GAIN_W = EVR_COUNT_W;
  localparam integer TRIM_W = LIMIT_W + 1;
  localparam integer TRIM_MAX = 61;
  localparam integer SCALE_SHIFT = 10;
  localparam integer DELTA_W = EVR_DUTY_W + 1 + TRIM_W;
  localparam integer INTEG_FRAC = 8;
  localparam integer INTEG_W = TRIM_W + INTEG_FRAC;

  // update steps, by the edge that loads them
  localparam integer STAGES = 8;
  localparam integer EDGE_FILTER1 = 1;
  localparam integer EDGE_FILTER2 = 2;
  localparam integer EDGE_GROUP = 3;
  localparam integer EDGE_SUM = 4;
  localparam integer EDGE_PARTIAL = 5;
  localparam integer EDGE_AVERAGE = 6;
  localparam integer EDGE_ERROR = 7;
  localparam integer EDGE_TRIM = 8;

  // The average multiply is cut into slices of the reciprocal, each a short product loaded at
  // edge 5, and the slices are summed at edge 6. Products of eight reciprocal bits or more end in
  // a carry chain that missed the clock by up to 61 ps.
  localparam integer SLICE_W = 2;
  localparam integer SLICES = (EVR_INVN_W + SLICE_W - 1) / SLICE_W;
  localparam integer PARTIAL_W = SUM_W + SLICE_W + 1;

  localparam [LIMIT_W-1:0] LIMIT_CAP = TRIM_MAX[LIMIT_W-1:0];

  // ceil(65536 / n), 0 with no phase active
  function [EVR_INVN_W-1:0] inverse;
    input [COUNT_W-1:0] count;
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

  // update strobe, bit j high in the clock after edge j
  reg [STAGES-1:0] stage_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{1'b0}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], upd_i};
    end
  end

  wire load_filter1 = stage_q[EDGE_FILTER1-1];
  wire load_filter2 = stage_q[EDGE_FILTER2-1];
  wire load_group = stage_q[EDGE_GROUP-1];
  wire load_sum = stage_q[EDGE_SUM-1];
  wire load_partial = stage_q[EDGE_PARTIAL-1];
  wire load_average = stage_q[EDGE_AVERAGE-1];
  wire load_error = stage_q[EDGE_ERROR-1];
  wire load_trim = stage_q[EDGE_TRIM-1];

  // trim limit and rounding of the gain shift
  wire [LIMIT_W-1:0] limit = (cfg_bal_limit_i > LIMIT_CAP) ? LIMIT_CAP : cfg_bal_limit_i;
  wire signed [TRIM_W-1:0] limit_pos = $signed({1'b0, limit});
  wire signed [TRIM_W-1:0] limit_neg = -limit_pos;
  wire signed [ERROR_W-1:0] limit_pos_wide = {{(ERROR_W - TRIM_W) {1'b0}}, limit_pos};
  wire signed [ERROR_W-1:0] limit_neg_wide = -limit_pos_wide;
  wire [ERROR_W-1:0] half_step = (cfg_bal_gain_i == {GAIN_W{1'b0}}) ? {ERROR_W{1'b0}} :
      ({{(ERROR_W - 1) {1'b0}}, 1'b1} << (cfg_bal_gain_i - 1'b1));

  // limits for the latest samples
  wire signed [IPH_W-1:0] end_level = $signed(cfg_ocp_phase_cbc_i);
  wire signed [IPH_W+1:0] neg_level = -$signed({2'b00, cfg_ocp_neg_i});
  wire signed [IPH_W-1:0] de_level = $signed(cfg_de_i);

  wire [GROUPS*GROUP_W-1:0] group_sum;
  wire [N*FILTER_W-1:0] filter_all;
  wire [N*EVR_DUTY_W-1:0] duty_all;
  wire [N-1:0] end_all;
  wire [N-1:0] off_all;

  // applied trims, read by the checker and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N*TRIM_W-1:0] trim;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [SUM_W-1:0] total_s4;
  reg [EVR_INVN_W-1:0] inverse_s4;
  wire [SLICES*PRODUCT_W-1:0] term_all;
  reg signed [AVERAGE_W-1:0] average_s6;
  reg signed [ERROR_W-1:0] bias;

  // average of the active phases, keeping bits [36:16] of the product
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  integer slice;

  always @(*) begin
    product = {PRODUCT_W{1'b0}};
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      product = product + term_all[slice*PRODUCT_W+:PRODUCT_W];
    end
  end

  reg signed [SUM_W-1:0] total_next;
  integer g;

  always @(*) begin
    total_next = {SUM_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      total_next = total_next +
          {{(SUM_W - GROUP_W) {group_sum[g*GROUP_W+GROUP_W-1]}}, group_sum[g*GROUP_W+:GROUP_W]};
    end
    bias = {{(ERROR_W - AVERAGE_W) {average_s6[AVERAGE_W-1]}}, average_s6} + $signed(half_step);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_s4   <= {SUM_W{1'b0}};
      inverse_s4 <= {EVR_INVN_W{1'b0}};
      average_s6 <= {AVERAGE_W{1'b0}};
    end else begin
      if (load_sum) begin
        total_s4   <= total_next;
        inverse_s4 <= inverse(phase_count_i);
      end
      if (load_average) begin
        average_s6 <= product[EVR_INVN_FRAC+:AVERAGE_W];
      end
    end
  end

  // one partial product per reciprocal slice
  genvar k;
  generate
    for (k = 0; k < SLICES; k = k + 1) begin : g_slice
      localparam integer LSB = k * SLICE_W;
      localparam integer WIDTH = (LSB + SLICE_W > EVR_INVN_W) ? EVR_INVN_W - LSB : SLICE_W;
      reg signed [PARTIAL_W-1:0] partial_s5;
      wire signed [PARTIAL_W-1:0] partial = $signed(
          {{(PARTIAL_W - SUM_W) {total_s4[SUM_W-1]}}, total_s4}
      ) * $signed(
          {{(PARTIAL_W - WIDTH) {1'b0}}, inverse_s4[LSB+:WIDTH]}
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          partial_s5 <= {PARTIAL_W{1'b0}};
        end else if (load_partial) begin
          partial_s5 <= partial;
        end
      end

      wire signed [PRODUCT_W-1:0] partial_wide = {
        {(PRODUCT_W - PARTIAL_W) {partial_s5[PARTIAL_W-1]}}, partial_s5
      };

      assign term_all[k*PRODUCT_W+:PRODUCT_W] = partial_wide <<< LSB;
    end
  endgenerate

  // partial sums of four phases
  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_group
      localparam integer FIRST = k * GROUP_SIZE;
      localparam integer LAST = (FIRST + GROUP_SIZE > N) ? N : FIRST + GROUP_SIZE;
      reg signed [GROUP_W-1:0] group_s3;
      reg signed [GROUP_W-1:0] group_next;
      integer j;

      always @(*) begin
        group_next = {GROUP_W{1'b0}};
        for (j = FIRST; j < LAST; j = j + 1) begin
          group_next = group_next + {{(GROUP_W - FILTER_W) {filter_all[j*FILTER_W+FILTER_W-1]}},
                                 filter_all[j*FILTER_W+:FILTER_W]};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          group_s3 <= {GROUP_W{1'b0}};
        end else if (load_group) begin
          group_s3 <= group_next;
        end
      end

      assign group_sum[k*GROUP_W+:GROUP_W] = group_s3;
    end
  endgenerate

  // per-phase filters, trims, flags and trimmed commands
  generate
    for (k = 0; k < N; k = k + 1) begin : g_phase
      wire signed [IPH_W-1:0] sample = $signed(iph_i[k*IPH_W+:IPH_W]);
      wire active = phase_mask_i[k];
      localparam [EVR_TAG_W-1:0] TAG = k;
      wire sampled = iph_vld_i && (iph_tag_i == TAG);
      reg  fresh_q;
      wire fresh = active && (fresh_q || sampled);

      // a phase's sample is used only once it was refreshed while the phase was active
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fresh_q <= 1'b0;
        end else begin
          fresh_q <= fresh;
        end
      end

      // cycle-by-cycle limit, negative limit and diode emulation
      wire over = sample > end_level;
      wire under = $signed({{2{sample[IPH_W-1]}}, sample}) < neg_level;
      wire below_de = cfg_diode_i && (sample < de_level);

      assign end_all[k] = fresh && over;
      assign off_all[k] = fresh && (under || below_de);

      // two first-order sections, 16 updates each
      reg signed [FILTER_W-1:0] filter1_s1;
      reg signed [FILTER_W-1:0] filter2_s2;
      wire signed [IPH_W-1:0] input_sample = fresh ? sample : {IPH_W{1'b0}};
      wire signed [FILTER_W-1:0] input_scaled = {
        {(FILTER_SHIFT) {input_sample[IPH_W-1]}},
        input_sample,
        {(FILTER_FRAC - FILTER_SHIFT) {1'b0}}
      };
      wire signed [FILTER_W-1:0] filter1_next = filter1_s1 + input_scaled - (filter1_s1 >>> FILTER_SHIFT);
      wire signed [FILTER_W-1:0] filter2_next = filter2_s2 + (filter1_s1 >>> FILTER_SHIFT) -
          (filter2_s2 >>> FILTER_SHIFT);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          filter1_s1 <= {FILTER_W{1'b0}};
          filter2_s2 <= {FILTER_W{1'b0}};
        end else begin
          if (load_filter1) begin
            filter1_s1 <= active ? filter1_next : {FILTER_W{1'b0}};
          end
          if (load_filter2) begin
            filter2_s2 <= active ? filter2_next : {FILTER_W{1'b0}};
          end
        end
      end

      assign filter_all[k*FILTER_W+:FILTER_W] = filter2_s2;

      // distance below the average
      reg signed [ERROR_W-1:0] error_s7;
      reg signed [TRIM_W-1:0] trim_s8;
      reg signed [INTEG_W-1:0] integ_s8;
      wire signed [ERROR_W-1:0] error_next = bias - {{(ERROR_W - FILTER_W) {filter2_s2[FILTER_W-1]}}, filter2_s2};

      // proportional and integral trims, then the limit
      wire signed [ERROR_W-1:0] scaled = error_s7 >>> cfg_bal_gain_i;
      wire signed [TRIM_W-1:0] integ_whole = integ_s8[INTEG_W-1:INTEG_FRAC];
      wire signed [ERROR_W:0] total = {scaled[ERROR_W-1], scaled} +
          {{(ERROR_W + 1 - TRIM_W) {integ_whole[TRIM_W-1]}}, integ_whole};
      wire at_high = total >= $signed({limit_pos_wide[ERROR_W-1], limit_pos_wide});
      wire at_low = total <= $signed({limit_neg_wide[ERROR_W-1], limit_neg_wide});
      wire signed [TRIM_W-1:0] total_low = total[TRIM_W-1:0];
      wire signed [TRIM_W-1:0] trim_next = at_high ? limit_pos : at_low ? limit_neg : total_low;

      // the integral holds while the trim sits at the limit it is pushing toward
      wire error_up = !error_s7[ERROR_W-1] && (error_s7 != {ERROR_W{1'b0}});
      wire error_down = error_s7[ERROR_W-1];
      wire integ_hold = (at_high && error_up) || (at_low && error_down);
      wire integ_on = cfg_balance_i && active && (cfg_bal_igain_i != {GAIN_W{1'b0}});
      wire signed [ERROR_W-1:0] integ_step = error_s7 >>> cfg_bal_igain_i;
      wire signed [ERROR_W:0] integ_sum = {integ_step[ERROR_W-1], integ_step} +
          {{(ERROR_W + 1 - INTEG_W) {integ_s8[INTEG_W-1]}}, integ_s8};
      wire signed [ERROR_W:0] integ_max = {
        {(ERROR_W + 1 - LIMIT_W - INTEG_FRAC) {1'b0}}, limit, {INTEG_FRAC{1'b0}}
      };
      wire signed [ERROR_W:0] integ_min = -integ_max;
      wire signed [INTEG_W-1:0] integ_next = (integ_sum > integ_max) ? integ_max[INTEG_W-1:0] :
          (integ_sum < integ_min) ? integ_min[INTEG_W-1:0] : integ_sum[INTEG_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          error_s7 <= {ERROR_W{1'b0}};
          trim_s8  <= {TRIM_W{1'b0}};
          integ_s8 <= {INTEG_W{1'b0}};
        end else begin
          if (load_error) begin
            error_s7 <= error_next;
          end
          if (load_trim) begin
            trim_s8 <= (cfg_balance_i && active) ? trim_next : {TRIM_W{1'b0}};
            if (!integ_on) begin
              integ_s8 <= {INTEG_W{1'b0}};
            end else if (!integ_hold) begin
              integ_s8 <= integ_next;
            end
          end
        end
      end

      // trim in effect, inside the present limit
      wire signed [TRIM_W-1:0] applied = !(cfg_balance_i && active) ? {TRIM_W{1'b0}} :
          (trim_s8 > limit_pos) ? limit_pos : (trim_s8 < limit_neg) ? limit_neg : trim_s8;

      assign trim[k*TRIM_W+:TRIM_W] = applied;

      // the trim in effect is registered, so the multiply starts from a flop; its inputs change
      // only at edges 0 and 8, so the command loaded at edge 7 sees the same value either way
      reg signed [TRIM_W-1:0] applied_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          applied_q <= {TRIM_W{1'b0}};
        end else begin
          applied_q <= applied;
        end
      end

      // duty + duty x trim / 1024, rounded down, held to the duty word
      wire signed [DELTA_W-1:0] delta = $signed({1'b0, cmd_duty_i}) * applied_q;
      wire signed [EVR_DUTY_W+1:0] delta_scaled = {
        {(EVR_DUTY_W + 2 + SCALE_SHIFT - DELTA_W) {delta[DELTA_W-1]}}, delta[DELTA_W-1:SCALE_SHIFT]
      };
      wire signed [EVR_DUTY_W+1:0] trimmed = $signed({2'b00, cmd_duty_i}) + delta_scaled;

      assign duty_all[k*EVR_DUTY_W+:EVR_DUTY_W] = trimmed[EVR_DUTY_W] ? {EVR_DUTY_W{1'b1}} :
          trimmed[EVR_DUTY_W-1:0];
    end
  endgenerate

  // outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_duty_o <= {(N * EVR_DUTY_W) {1'b0}};
      bal_vld_o  <= 1'b0;
      bal_end_o  <= {N{1'b0}};
      bal_off_o  <= {N{1'b0}};
    end else begin
      if (cmd_vld_i) begin
        bal_duty_o <= duty_all;
      end
      bal_vld_o <= cmd_vld_i;
      bal_end_o <= end_all;
      bal_off_o <= off_all;
    end
  end

endmodule
