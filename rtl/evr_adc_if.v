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

  localparam [EVR_VOUT_W-1:0] VOUT_TOP = {EVR_VOUT_W{1'b1}};
  localparam [EVR_VIN_W-1:0] VIN_TOP = {EVR_VIN_W{1'b1}};
  localparam [EVR_TEMP_W-1:0] TEMP_TOP = {EVR_TEMP_W{1'b1}};
  localparam [EVR_ERR_W-1:0] ERR_TOP = EVR_ERR_MAX[EVR_ERR_W-1:0];
  localparam [EVR_ERR_W-1:0] ERR_BOTTOM = EVR_ERR_MIN[EVR_ERR_W-1:0];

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

  // frame timer and conversion starts
  wire [EVR_FRAME_W-1:0] frame_count;
  wire frame_start;
  wire frame_seq;
  wire iph_start;
  wire [EVR_TAG_W-1:0] iph_sel;
  wire [EVR_TIMEOUT_W-1:0] tick;

  evr_adc_if_frame #(
      .PHASES(PHASES)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .phase_mask_i(phase_mask_i),
      .frame_o(frame_count),
      .frame_start_o(frame_start),
      .frame_seq_o(frame_seq),
      .iph_start_o(iph_start),
      .iph_sel_o(iph_sel),
      .tick_o(tick)
  );

  assign adc_err_start_o  = frame_start;
  assign adc_vout_start_o = frame_start;
  assign adc_vin_start_o  = frame_start;
  assign adc_temp_start_o = frame_start;
  assign adc_iph_start_o  = iph_start;
  assign adc_iph_sel_o    = iph_sel;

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
  wire [(1<<IPH_PTR_W)-1:0] iph_lost;
  wire [(1<<IPH_PTR_W)-1:0] iph_charge;
  wire [(1<<IPH_PTR_W)*EVR_TAG_W-1:0] iph_entry_phase;
  wire iph_miss;
  wire iph_wrong;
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
      .tick_i(tick),
      .timeout_i(timeout),
      .push_i(frame_start),
      .push_data_i({frame_seq, dac_code_i}),
      .valid_i(adc_err_valid_i),
      .tag_i({ERR_TRACK_W{1'b0}}),
      .head_data_o(err_head),
      .accept_o(err_take),
      .lost_o(),
      .charge_o(),
      .entry_data_o(),
      .miss_o(),
      .wrong_o(),
      .expire_o(err_expire)
  );

  evr_adc_if_track #(
      .PTR_W (FRAME_PTR_W),
      .TIME_W(EVR_TIMEOUT_W),
      .DATA_W(1)
  ) u_vout_track (
      .clk(clk),
      .rst_n(rst_n),
      .tick_i(tick),
      .timeout_i(timeout),
      .push_i(frame_start),
      .push_data_i(frame_seq),
      .valid_i(adc_vout_valid_i),
      .tag_i(1'b0),
      .head_data_o(vout_head),
      .accept_o(vout_take),
      .lost_o(),
      .charge_o(),
      .entry_data_o(),
      .miss_o(),
      .wrong_o(),
      .expire_o(vout_expire)
  );

  evr_adc_if_track #(
      .PTR_W (FRAME_PTR_W),
      .TIME_W(EVR_TIMEOUT_W),
      .DATA_W(1)
  ) u_vin_track (
      .clk(clk),
      .rst_n(rst_n),
      .tick_i(tick),
      .timeout_i(timeout),
      .push_i(frame_start),
      .push_data_i(1'b0),
      .valid_i(adc_vin_valid_i),
      .tag_i(1'b0),
      .head_data_o(),
      .accept_o(vin_take),
      .lost_o(),
      .charge_o(),
      .entry_data_o(),
      .miss_o(),
      .wrong_o(),
      .expire_o(vin_expire)
  );

  evr_adc_if_track #(
      .PTR_W (FRAME_PTR_W),
      .TIME_W(EVR_TIMEOUT_W),
      .DATA_W(1)
  ) u_temp_track (
      .clk(clk),
      .rst_n(rst_n),
      .tick_i(tick),
      .timeout_i(timeout),
      .push_i(frame_start),
      .push_data_i(1'b0),
      .valid_i(adc_temp_valid_i),
      .tag_i(1'b0),
      .head_data_o(),
      .accept_o(temp_take),
      .lost_o(),
      .charge_o(),
      .entry_data_o(),
      .miss_o(),
      .wrong_o(),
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
      .tick_i(tick),
      .timeout_i(timeout),
      .push_i(iph_start),
      .push_data_i(iph_sel),
      .valid_i(adc_iph_valid_i),
      .tag_i(adc_iph_tag_i),
      .head_data_o(),
      .accept_o(iph_accept),
      .lost_o(iph_lost),
      .charge_o(iph_charge),
      .entry_data_o(iph_entry_phase),
      .miss_o(iph_miss),
      .wrong_o(iph_wrong),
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

  // phase currents and total current
  wire iph_vld;
  wire [EVR_TAG_W-1:0] iph_tag;
  wire tag_bad;
  wire tag_fault;
  wire iph_repeat;
  wire iph_range;

  evr_adc_if_iph #(
      .PHASES(PHASES)
  ) u_iph (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(err_take),
      .phase_mask_i(phase_mask_i),
      .iph_accept(iph_accept),
      .iph_lost(iph_lost),
      .iph_charge(iph_charge),
      .iph_entry_phase(iph_entry_phase),
      .iph_miss(iph_miss),
      .iph_wrong(iph_wrong),
      .adc_iph_code_i(adc_iph_code_i),
      .adc_iph_tag_i(adc_iph_tag_i),
      .cfg_tag_limit_i(cfg_tag_limit_i),
      .cfg_repeat_i(cfg_repeat_i),
      .iph_o(adc_iph_o),
      .iph_vld_o(iph_vld),
      .iph_tag_o(iph_tag),
      .itot_o(adc_itot_o),
      .tag_bad_o(tag_bad),
      .tag_fault_o(tag_fault),
      .repeat_o(iph_repeat),
      .range_o(iph_range)
  );

  assign adc_iph_vld_o = iph_vld;
  assign adc_iph_tag_o = iph_tag;


  // repeated codes, one clock after capture
  wire err_repeat;
  wire vout_repeat;
  wire vin_repeat;
  wire temp_repeat;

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


  // codes at their rails
  wire err_rail;
  wire range_hit;

  assign err_rail = upd_s0_q && ((err_s0_q == ERR_TOP) || (err_s0_q == ERR_BOTTOM));
  assign range_hit = (vout_vld_q && ((vout_q == {EVR_VOUT_W{1'b0}}) || (vout_q == VOUT_TOP))) ||
      (vin_vld_q && ((vin_q == {EVR_VIN_W{1'b0}}) || (vin_q == VIN_TOP))) ||
      (temp_vld_q && ((temp_q == {EVR_TEMP_W{1'b0}}) || (temp_q == TEMP_TOP))) ||
      iph_range;

  // error against dac minus vout
  wire xcheck;

  evr_adc_if_xchk u_xchk (
      .clk(clk),
      .rst_n(rst_n),
      .regulate_i(regulate_i),
      .frame_push_i(frame_start),
      .frame_seq_i(frame_seq),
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
      warn_q[EVR_WARN_IPH_REPEAT_LSB] <= iph_repeat;
      warn_q[EVR_WARN_TEMP_REPEAT_LSB] <= temp_repeat;
      warn_q[EVR_WARN_ERR_RAIL_LSB] <= err_rail;
      warn_q[EVR_WARN_RANGE_LSB] <= range_hit;
      warn_q[EVR_WARN_TAG_LSB] <= tag_bad;
    end
  end

  assign adc_cause_o = cause_q;
  assign adc_warn_o  = warn_q;

endmodule
