module evr_adc_if #(
    parameter integer PHASES = 8
) (
    clk,
    rst_n,
    adc_err_start_o,
    adc_err_code_i,
    adc_err_valid_i,
    adc_vout_start_o,
    adc_vout_code_i,
    adc_vout_valid_i,
    adc_vin_start_o,
    adc_vin_code_i,
    adc_vin_valid_i,
    adc_iph_start_o,
    adc_iph_sel_o,
    adc_iph_code_i,
    adc_iph_tag_i,
    adc_iph_valid_i,
    adc_temp_start_o,
    adc_temp_code_i,
    adc_temp_valid_i,
    dac_code_i,
    phase_mask_i,
    regulate_i,
    cfg_timeout_i,
    cfg_tag_limit_i,
    cfg_xchk_tol_i,
    cfg_xchk_count_i,
    cfg_repeat_i,
    adc_upd_o,
    adc_upd_s0_o,
    adc_err_s0_o,
    adc_vout_o,
    adc_vout_vld_o,
    adc_vin_o,
    adc_vin_vld_o,
    adc_temp_o,
    adc_temp_vld_o,
    adc_iph_o,
    adc_iph_vld_o,
    adc_iph_tag_o,
    adc_itot_o,
    adc_cause_o,
    adc_warn_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"

  // the unit owns the low warning bits, up to the tag mismatch
  localparam integer WARN_W = EVR_WARN_TAG_LSB + 1;

  // the current adc keeps up to 16 conversions in flight at the longest timeout
  localparam integer IPH_PTR_W = EVR_TIMEOUT_W - 1;
  localparam integer FRAME_PTR_W = 1;
  localparam [EVR_TIMEOUT_W-1:0] TIMEOUT_MIN = 2;
  localparam integer ERR_TRACK_W = EVR_DAC_W + 1;
  localparam integer TAG_SUM_W = ((EVR_COUNT_W > IPH_PTR_W) ? EVR_COUNT_W : IPH_PTR_W) + 1;

  localparam [EVR_VOUT_W-1:0] VOUT_TOP = {EVR_VOUT_W{1'b1}};
  localparam [EVR_VIN_W-1:0] VIN_TOP = {EVR_VIN_W{1'b1}};
  localparam [EVR_TEMP_W-1:0] TEMP_TOP = {EVR_TEMP_W{1'b1}};
  localparam [EVR_IPH_W-1:0] IPH_MAX = {1'b0, {(EVR_IPH_W - 1) {1'b1}}};
  localparam [EVR_IPH_W-1:0] IPH_MIN = {1'b1, {(EVR_IPH_W - 1) {1'b0}}};
  localparam [EVR_FRAME_W-1:0] FRAME_LAST = EVR_FRAME_LEN[EVR_FRAME_W-1:0] - 1'b1;
  localparam [EVR_ERR_W-1:0] ERR_TOP = EVR_ERR_MAX[EVR_ERR_W-1:0];
  localparam [EVR_ERR_W-1:0] ERR_BOTTOM = EVR_ERR_MIN[EVR_ERR_W-1:0];
  localparam [EVR_TAG_W-1:0] LAST_PHASE = PHASES[EVR_TAG_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  output wire adc_err_start_o;
  input wire [EVR_ERR_W-1:0] adc_err_code_i;
  input wire adc_err_valid_i;
  output wire adc_vout_start_o;
  input wire [EVR_VOUT_W-1:0] adc_vout_code_i;
  input wire adc_vout_valid_i;
  output wire adc_vin_start_o;
  input wire [EVR_VIN_W-1:0] adc_vin_code_i;
  input wire adc_vin_valid_i;
  output wire adc_iph_start_o;
  output wire [EVR_TAG_W-1:0] adc_iph_sel_o;
  input wire [EVR_IPH_W-1:0] adc_iph_code_i;
  input wire [EVR_TAG_W-1:0] adc_iph_tag_i;
  input wire adc_iph_valid_i;
  output wire adc_temp_start_o;
  input wire [EVR_TEMP_W-1:0] adc_temp_code_i;
  input wire adc_temp_valid_i;
  input wire [EVR_DAC_W-1:0] dac_code_i;
  input wire [PHASES-1:0] phase_mask_i;
  input wire regulate_i;
  input wire [EVR_TIMEOUT_W-1:0] cfg_timeout_i;
  input wire [EVR_COUNT_W-1:0] cfg_tag_limit_i;
  input wire [EVR_ADC_CFG_XCHK_TOL_W-1:0] cfg_xchk_tol_i;
  input wire [EVR_COUNT_W-1:0] cfg_xchk_count_i;
  input wire [EVR_ADC_REPEAT_W-1:0] cfg_repeat_i;
  output wire adc_upd_o;
  output wire adc_upd_s0_o;
  output wire [EVR_ERR_W-1:0] adc_err_s0_o;
  output wire [EVR_VOUT_W-1:0] adc_vout_o;
  output wire adc_vout_vld_o;
  output wire [EVR_VIN_W-1:0] adc_vin_o;
  output wire adc_vin_vld_o;
  output wire [EVR_TEMP_W-1:0] adc_temp_o;
  output wire adc_temp_vld_o;
  output wire [PHASES*EVR_IPH_W-1:0] adc_iph_o;
  output wire adc_iph_vld_o;
  output wire [EVR_TAG_W-1:0] adc_iph_tag_o;
  output wire [EVR_ITOT_W-1:0] adc_itot_o;
  output wire [EVR_ADC_CAUSE_W-1:0] adc_cause_o;
  output wire [WARN_W-1:0] adc_warn_o;

  integer k;
  genvar g;

  // frame timer and conversion starts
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

  assign adc_err_start_o  = frame_start_q;
  assign adc_vout_start_o = frame_start_q;
  assign adc_vin_start_o  = frame_start_q;
  assign adc_temp_start_o = frame_start_q;
  assign adc_iph_start_o  = iph_start_q;
  assign adc_iph_sel_o    = iph_sel_q;

  // outstanding conversions
  wire [EVR_TIMEOUT_W-1:0] timeout;

  wire [ERR_TRACK_W-1:0] err_head;
  wire err_take;
  wire err_expire;
  wire vout_head;
  wire vout_take;
  wire vout_expire;
  wire vin_take;
  wire vin_expire;
  wire temp_take;
  wire temp_expire;
  wire iph_accept;
  wire [IPH_PTR_W-1:0] iph_lost;
  wire iph_miss;
  wire iph_expire;

  assign timeout = (cfg_timeout_i < TIMEOUT_MIN) ? TIMEOUT_MIN : cfg_timeout_i;

  // frame results carry no tag and answer their oldest start
  /* verilator lint_off PINCONNECTEMPTY */
  evr_adc_if_track #(
      .PTR_W (FRAME_PTR_W),
      .TIME_W(EVR_TIMEOUT_W),
      .DATA_W(ERR_TRACK_W)
  ) u_err_track (
      .clk(clk),
      .rst_n(rst_n),
      .tick_i(tick_q),
      .timeout_i(timeout),
      .push_i(frame_start_q),
      .push_data_i({frame_seq_q, dac_code_i}),
      .valid_i(adc_err_valid_i),
      .tag_i({ERR_TRACK_W{1'b0}}),
      .head_data_o(err_head),
      .accept_o(err_take),
      .lost_o(),
      .miss_o(),
      .expire_o(err_expire)
  );

  evr_adc_if_track #(
      .PTR_W (FRAME_PTR_W),
      .TIME_W(EVR_TIMEOUT_W),
      .DATA_W(1)
  ) u_vout_track (
      .clk(clk),
      .rst_n(rst_n),
      .tick_i(tick_q),
      .timeout_i(timeout),
      .push_i(frame_start_q),
      .push_data_i(frame_seq_q),
      .valid_i(adc_vout_valid_i),
      .tag_i(1'b0),
      .head_data_o(vout_head),
      .accept_o(vout_take),
      .lost_o(),
      .miss_o(),
      .expire_o(vout_expire)
  );

  evr_adc_if_track #(
      .PTR_W (FRAME_PTR_W),
      .TIME_W(EVR_TIMEOUT_W),
      .DATA_W(1)
  ) u_vin_track (
      .clk(clk),
      .rst_n(rst_n),
      .tick_i(tick_q),
      .timeout_i(timeout),
      .push_i(frame_start_q),
      .push_data_i(1'b0),
      .valid_i(adc_vin_valid_i),
      .tag_i(1'b0),
      .head_data_o(),
      .accept_o(vin_take),
      .lost_o(),
      .miss_o(),
      .expire_o(vin_expire)
  );

  evr_adc_if_track #(
      .PTR_W (FRAME_PTR_W),
      .TIME_W(EVR_TIMEOUT_W),
      .DATA_W(1)
  ) u_temp_track (
      .clk(clk),
      .rst_n(rst_n),
      .tick_i(tick_q),
      .timeout_i(timeout),
      .push_i(frame_start_q),
      .push_data_i(1'b0),
      .valid_i(adc_temp_valid_i),
      .tag_i(1'b0),
      .head_data_o(),
      .accept_o(temp_take),
      .lost_o(),
      .miss_o(),
      .expire_o(temp_expire)
  );

  evr_adc_if_track #(
      .PTR_W (IPH_PTR_W),
      .TIME_W(EVR_TIMEOUT_W),
      .DATA_W(EVR_TAG_W),
      .TAGGED(1)
  ) u_iph_track (
      .clk(clk),
      .rst_n(rst_n),
      .tick_i(tick_q),
      .timeout_i(timeout),
      .push_i(iph_start_q),
      .push_data_i(iph_sel_q),
      .valid_i(adc_iph_valid_i),
      .tag_i(adc_iph_tag_i),
      .head_data_o(),
      .accept_o(iph_accept),
      .lost_o(iph_lost),
      .miss_o(iph_miss),
      .expire_o(iph_expire)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // error capture, edge 0 of the update
  reg upd_s0_q;
  reg [EVR_ERR_W-1:0] err_s0_q;
  reg [EVR_ERR_W-1:0] err_prev_q;
  reg err_seen_q;
  reg err_prev_seen_q;

  assign adc_upd_o = err_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_s0_q        <= 1'b0;
      err_s0_q        <= {EVR_ERR_W{1'b0}};
      err_prev_q      <= {EVR_ERR_W{1'b0}};
      err_seen_q      <= 1'b0;
      err_prev_seen_q <= 1'b0;
    end else begin
      upd_s0_q <= err_take;
      if (err_take) begin
        err_s0_q        <= adc_err_code_i;
        err_prev_q      <= err_s0_q;
        err_seen_q      <= 1'b1;
        err_prev_seen_q <= err_seen_q;
      end
    end
  end

  assign adc_upd_s0_o = upd_s0_q;
  assign adc_err_s0_o = err_s0_q;

  // vout, vin and temperature capture
  reg vout_vld_q;
  reg [EVR_VOUT_W-1:0] vout_q;
  reg [EVR_VOUT_W-1:0] vout_prev_q;
  reg vout_seen_q;
  reg vout_prev_seen_q;
  reg vin_vld_q;
  reg [EVR_VIN_W-1:0] vin_q;
  reg [EVR_VIN_W-1:0] vin_prev_q;
  reg vin_seen_q;
  reg vin_prev_seen_q;
  reg temp_vld_q;
  reg [EVR_TEMP_W-1:0] temp_q;
  reg [EVR_TEMP_W-1:0] temp_prev_q;
  reg temp_seen_q;
  reg temp_prev_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vout_vld_q       <= 1'b0;
      vout_q           <= {EVR_VOUT_W{1'b0}};
      vout_prev_q      <= {EVR_VOUT_W{1'b0}};
      vout_seen_q      <= 1'b0;
      vout_prev_seen_q <= 1'b0;
      vin_vld_q        <= 1'b0;
      vin_q            <= {EVR_VIN_W{1'b0}};
      vin_prev_q       <= {EVR_VIN_W{1'b0}};
      vin_seen_q       <= 1'b0;
      vin_prev_seen_q  <= 1'b0;
      temp_vld_q       <= 1'b0;
      temp_q           <= {EVR_TEMP_W{1'b0}};
      temp_prev_q      <= {EVR_TEMP_W{1'b0}};
      temp_seen_q      <= 1'b0;
      temp_prev_seen_q <= 1'b0;
    end else begin
      vout_vld_q <= vout_take;
      vin_vld_q  <= vin_take;
      temp_vld_q <= temp_take;
      if (vout_take) begin
        vout_q           <= adc_vout_code_i;
        vout_prev_q      <= vout_q;
        vout_seen_q      <= 1'b1;
        vout_prev_seen_q <= vout_seen_q;
      end
      if (vin_take) begin
        vin_q           <= adc_vin_code_i;
        vin_prev_q      <= vin_q;
        vin_seen_q      <= 1'b1;
        vin_prev_seen_q <= vin_seen_q;
      end
      if (temp_take) begin
        temp_q           <= adc_temp_code_i;
        temp_prev_q      <= temp_q;
        temp_seen_q      <= 1'b1;
        temp_prev_seen_q <= temp_seen_q;
      end
    end
  end

  assign adc_vout_o     = vout_q;
  assign adc_vout_vld_o = vout_vld_q;
  assign adc_vin_o      = vin_q;
  assign adc_vin_vld_o  = vin_vld_q;
  assign adc_temp_o     = temp_q;
  assign adc_temp_vld_o = temp_vld_q;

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
  reg [IPH_PTR_W-1:0] tag_lost_s1_q;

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
      tag_lost_s1_q      <= {IPH_PTR_W{1'b0}};
    end else begin
      iph_vld_q     <= iph_accept;
      tag_miss_s1_q <= iph_miss;
      tag_good_s1_q <= iph_accept;
      tag_lost_s1_q <= iph_accept ? iph_lost : {IPH_PTR_W{1'b0}};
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
      assign adc_iph_o[g*EVR_IPH_W+:EVR_IPH_W] = iph_q[g];
    end
  endgenerate

  assign adc_iph_vld_o = iph_vld_q;
  assign adc_iph_tag_o = iph_tag_q;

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
    end else if (err_take) begin
      itot_q <= itot_sum;
    end
  end

  assign adc_itot_o = itot_q;

  // tag mismatch count
  // every lost start is one mismatch, and the sample that passed over them is then
  // a match that clears the count, so the limit is checked before the clear
  reg [EVR_COUNT_W-1:0] tag_count_q;
  wire [EVR_COUNT_W-1:0] tag_limit;
  wire [TAG_SUM_W-1:0] tag_step;
  wire [TAG_SUM_W-1:0] tag_sum;
  wire tag_bad;
  wire tag_fault;

  assign tag_limit = (cfg_tag_limit_i == {EVR_COUNT_W{1'b0}}) ?
      {{(EVR_COUNT_W - 1) {1'b0}}, 1'b1} : cfg_tag_limit_i;
  assign tag_bad = tag_miss_s1_q | (tag_lost_s1_q != {IPH_PTR_W{1'b0}});
  assign tag_step = tag_miss_s1_q ? {{(TAG_SUM_W - 1) {1'b0}}, 1'b1} :
      {{(TAG_SUM_W - IPH_PTR_W) {1'b0}}, tag_lost_s1_q};
  assign tag_sum = {{(TAG_SUM_W - EVR_COUNT_W) {1'b0}}, tag_count_q} + tag_step;
  assign tag_fault = tag_bad & (tag_sum >= {{(TAG_SUM_W - EVR_COUNT_W) {1'b0}}, tag_limit});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count_q <= {EVR_COUNT_W{1'b0}};
    end else if (tag_good_s1_q || tag_fault) begin
      tag_count_q <= {EVR_COUNT_W{1'b0}};
    end else if (tag_miss_s1_q) begin
      tag_count_q <= tag_sum[EVR_COUNT_W-1:0];
    end
  end

  // repeated codes, one clock after capture
  wire err_repeat;
  wire vout_repeat;
  wire vin_repeat;
  wire temp_repeat;
  wire [PHASES-1:0] iph_repeat;

  evr_adc_if_repeat #(
      .COUNT_W(EVR_ADC_REPEAT_W)
  ) u_err_repeat (
      .clk(clk),
      .rst_n(rst_n),
      .sample_i(upd_s0_q),
      .same_i(err_prev_seen_q && (err_s0_q == err_prev_q)),
      .limit_i(cfg_repeat_i),
      .event_o(err_repeat)
  );

  evr_adc_if_repeat #(
      .COUNT_W(EVR_ADC_REPEAT_W)
  ) u_vout_repeat (
      .clk(clk),
      .rst_n(rst_n),
      .sample_i(vout_vld_q),
      .same_i(vout_prev_seen_q && (vout_q == vout_prev_q)),
      .limit_i(cfg_repeat_i),
      .event_o(vout_repeat)
  );

  evr_adc_if_repeat #(
      .COUNT_W(EVR_ADC_REPEAT_W)
  ) u_vin_repeat (
      .clk(clk),
      .rst_n(rst_n),
      .sample_i(vin_vld_q),
      .same_i(vin_prev_seen_q && (vin_q == vin_prev_q)),
      .limit_i(cfg_repeat_i),
      .event_o(vin_repeat)
  );

  evr_adc_if_repeat #(
      .COUNT_W(EVR_ADC_REPEAT_W)
  ) u_temp_repeat (
      .clk(clk),
      .rst_n(rst_n),
      .sample_i(temp_vld_q),
      .same_i(temp_prev_seen_q && (temp_q == temp_prev_q)),
      .limit_i(cfg_repeat_i),
      .event_o(temp_repeat)
  );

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

  // codes at their rails
  wire err_rail;
  wire range_hit;

  assign err_rail = upd_s0_q && ((err_s0_q == ERR_TOP) || (err_s0_q == ERR_BOTTOM));
  assign range_hit = (vout_vld_q && ((vout_q == {EVR_VOUT_W{1'b0}}) || (vout_q == VOUT_TOP))) ||
      (vin_vld_q && ((vin_q == {EVR_VIN_W{1'b0}}) || (vin_q == VIN_TOP))) ||
      (temp_vld_q && ((temp_q == {EVR_TEMP_W{1'b0}}) || (temp_q == TEMP_TOP))) ||
      (iph_vld_q && ((iph_code_s1_q == IPH_MAX) || (iph_code_s1_q == IPH_MIN)));

  // error against dac minus vout
  wire xcheck;

  evr_adc_if_xchk u_xchk (
      .clk(clk),
      .rst_n(rst_n),
      .regulate_i(regulate_i),
      .frame_push_i(frame_start_q),
      .frame_seq_i(frame_seq_q),
      .err_take_i(err_take),
      .err_seq_i(err_head[EVR_DAC_W]),
      .err_code_i(adc_err_code_i),
      .err_dac_i(err_head[EVR_DAC_W-1:0]),
      .vout_take_i(vout_take),
      .vout_seq_i(vout_head),
      .vout_code_i(adc_vout_code_i),
      .cfg_tol_i(cfg_xchk_tol_i),
      .cfg_count_i(cfg_xchk_count_i),
      .xcheck_o(xcheck)
  );

  // cause and warning events
  reg [EVR_ADC_CAUSE_W-1:0] cause_q;
  reg [WARN_W-1:0] warn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q <= {EVR_ADC_CAUSE_W{1'b0}};
      warn_q  <= {WARN_W{1'b0}};
    end else begin
      cause_q[EVR_ADC_CAUSE_ERR_TMO_LSB] <= err_expire;
      cause_q[EVR_ADC_CAUSE_VOUT_TMO_LSB] <= vout_expire;
      cause_q[EVR_ADC_CAUSE_VIN_TMO_LSB] <= vin_expire;
      cause_q[EVR_ADC_CAUSE_IPH_TMO_LSB] <= iph_expire;
      cause_q[EVR_ADC_CAUSE_TEMP_TMO_LSB] <= temp_expire;
      cause_q[EVR_ADC_CAUSE_TAG_LSB] <= tag_fault;
      cause_q[EVR_ADC_CAUSE_XCHECK_LSB] <= xcheck;
      warn_q[EVR_WARN_ERR_REPEAT_LSB] <= err_repeat;
      warn_q[EVR_WARN_VOUT_REPEAT_LSB] <= vout_repeat;
      warn_q[EVR_WARN_VIN_REPEAT_LSB] <= vin_repeat;
      warn_q[EVR_WARN_IPH_REPEAT_LSB] <= |iph_repeat;
      warn_q[EVR_WARN_TEMP_REPEAT_LSB] <= temp_repeat;
      warn_q[EVR_WARN_ERR_RAIL_LSB] <= err_rail;
      warn_q[EVR_WARN_RANGE_LSB] <= range_hit;
      warn_q[EVR_WARN_TAG_LSB] <= tag_bad;
    end
  end

  assign adc_cause_o = cause_q;
  assign adc_warn_o  = warn_q;

endmodule
