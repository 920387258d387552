module evr_adc_if_iph #(
    parameter integer PHASES = 8
) (
    clk,
    rst_n,
    upd_i,
    phase_mask_i,
    iph_accept,
    iph_lost,
    iph_charge,
    iph_entry_phase,
    iph_miss,
    iph_wrong,
    adc_iph_code_i,
    adc_iph_tag_i,
    cfg_tag_limit_i,
    cfg_repeat_i,
    iph_o,
    iph_vld_o,
    iph_tag_o,
    itot_o,
    tag_bad_o,
    tag_fault_o,
    repeat_o,
    range_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"

  localparam integer IPH_PTR_W = EVR_TIMEOUT_W - 1;
  localparam integer IPH_DEPTH = 1 << IPH_PTR_W;
  localparam integer TAG_SUM_W = ((EVR_COUNT_W > IPH_PTR_W) ? EVR_COUNT_W : IPH_PTR_W) + 1;
  localparam [EVR_IPH_W-1:0] IPH_MAX = {1'b0, {(EVR_IPH_W - 1) {1'b1}}};
  localparam [EVR_IPH_W-1:0] IPH_MIN = {1'b1, {(EVR_IPH_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire [PHASES-1:0] phase_mask_i;
  input wire iph_accept;
  input wire [IPH_DEPTH-1:0] iph_lost;
  input wire [IPH_DEPTH-1:0] iph_charge;
  input wire [IPH_DEPTH*EVR_TAG_W-1:0] iph_entry_phase;
  input wire iph_miss;
  input wire iph_wrong;
  input wire [EVR_IPH_W-1:0] adc_iph_code_i;
  input wire [EVR_TAG_W-1:0] adc_iph_tag_i;
  input wire [EVR_COUNT_W-1:0] cfg_tag_limit_i;
  input wire [EVR_ADC_REPEAT_W-1:0] cfg_repeat_i;
  output wire [PHASES*EVR_IPH_W-1:0] iph_o;
  output wire iph_vld_o;
  output wire [EVR_TAG_W-1:0] iph_tag_o;
  output wire [EVR_ITOT_W-1:0] itot_o;
  output wire tag_bad_o;
  output wire tag_fault_o;
  output wire repeat_o;
  output wire range_o;

  integer k;
  genvar g;

  // phase currents, checked against the requested channel
  wire [EVR_TAG_W-1:0] iph_head;

  reg [EVR_IPH_W-1:0] iph_q[0:PHASES-1];
  reg [PHASES-1:0] iph_seen_q;
  reg [EVR_IPH_W-1:0] iph_head_old;
  reg iph_head_seen;
  reg iph_vld_q;
  reg [EVR_TAG_W-1:0] iph_tag_q;
  reg [EVR_IPH_W-1:0] iph_code_s1_q;
  reg [EVR_IPH_W-1:0] iph_prev_s1_q;
  reg iph_prev_seen_s1_q;
  reg tag_miss_s1_q;
  reg tag_good_s1_q;
  reg [IPH_DEPTH-1:0] tag_lost_s1_q;
  reg [IPH_DEPTH-1:0] tag_charge_s1_q;
  reg [IPH_DEPTH*EVR_TAG_W-1:0] tag_phase_s1_q;

  // a taken sample answers a start of its own phase
  assign iph_head = adc_iph_tag_i;

  always @(*) begin
    iph_head_old  = {EVR_IPH_W{1'b0}};
    iph_head_seen = 1'b0;
    for (k = 0; k < PHASES; k = k + 1) begin
      if (iph_head == k[EVR_TAG_W-1:0]) begin
        iph_head_old  = iph_q[k];
        iph_head_seen = iph_seen_q[k];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < PHASES; k = k + 1) begin
        iph_q[k] <= {EVR_IPH_W{1'b0}};
      end
      iph_seen_q         <= {PHASES{1'b0}};
      iph_vld_q          <= 1'b0;
      iph_tag_q          <= {EVR_TAG_W{1'b0}};
      iph_code_s1_q      <= {EVR_IPH_W{1'b0}};
      iph_prev_s1_q      <= {EVR_IPH_W{1'b0}};
      iph_prev_seen_s1_q <= 1'b0;
      tag_miss_s1_q      <= 1'b0;
      tag_good_s1_q      <= 1'b0;
      tag_lost_s1_q      <= {IPH_DEPTH{1'b0}};
      tag_charge_s1_q    <= {IPH_DEPTH{1'b0}};
      tag_phase_s1_q     <= {(IPH_DEPTH * EVR_TAG_W) {1'b0}};
    end else begin
      iph_vld_q       <= iph_accept;
      tag_miss_s1_q   <= iph_miss || iph_wrong;
      tag_good_s1_q   <= iph_accept;
      tag_lost_s1_q   <= iph_lost;
      tag_charge_s1_q <= iph_charge;
      tag_phase_s1_q  <= iph_entry_phase;
      if (iph_accept) begin
        for (k = 0; k < PHASES; k = k + 1) begin
          if (iph_head == k[EVR_TAG_W-1:0]) begin
            iph_q[k]      <= adc_iph_code_i;
            iph_seen_q[k] <= 1'b1;
          end
        end
        iph_tag_q          <= iph_head;
        iph_code_s1_q      <= adc_iph_code_i;
        iph_prev_s1_q      <= iph_head_old;
        iph_prev_seen_s1_q <= iph_head_seen;
      end
    end
  end

  generate
    for (g = 0; g < PHASES; g = g + 1) begin : g_iph_out
      assign iph_o[g*EVR_IPH_W+:EVR_IPH_W] = iph_q[g];
    end
  endgenerate

  assign iph_vld_o = iph_vld_q;
  assign iph_tag_o = iph_tag_q;

  // total current of the active phases, loaded at edge 0
  reg signed [EVR_ITOT_W-1:0] itot_sum;
  reg [EVR_ITOT_W-1:0] itot_q;

  always @(*) begin
    itot_sum = {EVR_ITOT_W{1'b0}};
    for (k = 0; k < PHASES; k = k + 1) begin
      if (phase_mask_i[k]) begin
        itot_sum = itot_sum + {{(EVR_ITOT_W - EVR_IPH_W) {iph_q[k][EVR_IPH_W-1]}}, iph_q[k]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itot_q <= {EVR_ITOT_W{1'b0}};
    end else if (upd_i) begin
      itot_q <= itot_sum;
    end
  end

  assign itot_o = itot_q;

  // tag mismatch count
  // every lost start is one mismatch, as is a wrong sample or a miss, and a sample
  // that passed over lost starts to its match clears the count after them, so the
  // limit is checked before the clear
  reg [EVR_COUNT_W-1:0] tag_count_q;
  wire [EVR_COUNT_W-1:0] tag_limit;
  wire [TAG_SUM_W-1:0] tag_step;
  wire [TAG_SUM_W-1:0] tag_sum;
  wire tag_bad;
  wire tag_fault;

  // lost starts counted by a tree of pairwise sums
  reg [TAG_SUM_W-1:0] lost_sum[0:2*IPH_DEPTH-2];

  always @(*) begin
    for (k = 0; k < IPH_DEPTH; k = k + 1) begin
      lost_sum[IPH_DEPTH-1+k] = {{(TAG_SUM_W - 1) {1'b0}}, tag_lost_s1_q[k]};
    end
    for (k = IPH_DEPTH - 2; k >= 0; k = k - 1) begin
      lost_sum[k] = lost_sum[2*k+1] + lost_sum[2*k+2];
    end
  end

  // mismatch count per phase
  localparam integer TREE_N = 2 * IPH_DEPTH - 1;

  reg [EVR_COUNT_W-1:0] phase_count_q[0:PHASES-1];
  reg [TAG_SUM_W-1:0] phase_tree[0:PHASES*TREE_N-1];
  reg [TAG_SUM_W-1:0] phase_sum[0:PHASES-1];
  reg [PHASES-1:0] phase_bad;
  reg [PHASES-1:0] phase_fault;
  integer n;

  always @(*) begin
    for (k = 0; k < PHASES; k = k + 1) begin
      for (n = 0; n < IPH_DEPTH; n = n + 1) begin
        phase_tree[k*TREE_N+IPH_DEPTH-1+n] = {
          {(TAG_SUM_W - 1) {1'b0}},
          (tag_lost_s1_q[n] | tag_charge_s1_q[n]) &
              (tag_phase_s1_q[n*EVR_TAG_W+:EVR_TAG_W] == k[EVR_TAG_W-1:0])
        };
      end
      for (n = IPH_DEPTH - 2; n >= 0; n = n - 1) begin
        phase_tree[k*TREE_N+n] = phase_tree[k*TREE_N+2*n+1] + phase_tree[k*TREE_N+2*n+2];
      end
      phase_sum[k] = {{(TAG_SUM_W - EVR_COUNT_W) {1'b0}}, phase_count_q[k]} + phase_tree[k*TREE_N];
      phase_bad[k] = (phase_tree[k*TREE_N] != {TAG_SUM_W{1'b0}});
      phase_fault[k] = phase_bad[k] &
          (phase_sum[k] >= {{(TAG_SUM_W - EVR_COUNT_W) {1'b0}}, tag_limit});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < PHASES; k = k + 1) begin
        phase_count_q[k] <= {EVR_COUNT_W{1'b0}};
      end
    end else begin
      for (k = 0; k < PHASES; k = k + 1) begin
        if (tag_fault || (tag_good_s1_q && (iph_tag_q == k[EVR_TAG_W-1:0]))) begin
          phase_count_q[k] <= {EVR_COUNT_W{1'b0}};
        end else if (phase_bad[k]) begin
          phase_count_q[k] <= phase_sum[k][EVR_COUNT_W-1:0];
        end
      end
    end
  end

  assign tag_limit = (cfg_tag_limit_i == {EVR_COUNT_W{1'b0}}) ?
      {{(EVR_COUNT_W - 1) {1'b0}}, 1'b1} : cfg_tag_limit_i;
  assign tag_bad = tag_miss_s1_q | (tag_lost_s1_q != {IPH_DEPTH{1'b0}});
  assign tag_step = lost_sum[0] + {{(TAG_SUM_W - 1) {1'b0}}, tag_miss_s1_q};
  assign tag_sum = {{(TAG_SUM_W - EVR_COUNT_W) {1'b0}}, tag_count_q} + tag_step;
  assign tag_fault = (tag_bad & (tag_sum >= {{(TAG_SUM_W - EVR_COUNT_W) {1'b0}}, tag_limit})) |
      (|phase_fault);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count_q <= {EVR_COUNT_W{1'b0}};
    end else if (tag_good_s1_q || tag_fault) begin
      tag_count_q <= {EVR_COUNT_W{1'b0}};
    end else if (tag_miss_s1_q) begin
      tag_count_q <= tag_sum[EVR_COUNT_W-1:0];
    end
  end

  // repeated codes per phase, one clock after capture
  wire [PHASES-1:0] iph_repeat;

  generate
    for (g = 0; g < PHASES; g = g + 1) begin : g_iph_repeat
      evr_adc_if_repeat #(
          .COUNT_W(EVR_ADC_REPEAT_W)
      ) u_iph_repeat (
          .clk(clk),
          .rst_n(rst_n),
          .sample_i(iph_vld_q && (iph_tag_q == g)),
          .same_i(iph_prev_seen_s1_q && (iph_code_s1_q == iph_prev_s1_q)),
          .limit_i(cfg_repeat_i),
          .event_o(iph_repeat[g])
      );
    end
  endgenerate

  assign tag_bad_o = tag_bad;
  assign tag_fault_o = tag_fault;
  assign repeat_o = |iph_repeat;
  assign range_o = iph_vld_q && ((iph_code_s1_q == IPH_MAX) || (iph_code_s1_q == IPH_MIN));

endmodule
