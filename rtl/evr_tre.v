module evr_tre (
    clk,
    rst_n,
    upd_i,
    err_s0_i,
    err_lo_i,
    err_up_i,
    regulate_i,
    itot_i,
    cfg_ocp_limit_i,
    pid_integ_i,
    cfg_tre_apply_level_i,
    cfg_tre_apply_slope_i,
    cfg_tre_apply_lag_i,
    phmgr_dvid_up_i,
    cfg_tre_release_level_i,
    cfg_tre_release_slope_i,
    cfg_tre_exit_apply_i,
    cfg_tre_exit_release_i,
    cfg_tre_time_apply_i,
    cfg_tre_time_release_i,
    cfg_tre_blank_i,
    cfg_tre_en_i,
    cfg_tre_gain_i,
    tre_allon_o,
    tre_alloff_o,
    tre_active_o,
    tre_apply_o,
    tre_warn_o,
    tre_handback_o,
    tre_preset_o
);

  `include "evr_formats.vh"

  // compares carry two guard bits so that neither the slope nor a negated rail wraps
  localparam integer CMP_W = EVR_ERR_W + 2;
  localparam integer DIFF_W = EVR_ITOT_W + 1;
  localparam integer SUM_W = DIFF_W + EVR_TRE_COUNT_W - 1;
  localparam integer RECIP_LO_W = 8;
  localparam integer RECIP_HI_W = EVR_TRE_RECIP_W - RECIP_LO_W;
  localparam integer MEAN_W = DIFF_W + 1;
  localparam integer PROD_W = MEAN_W + EVR_TRE_RECIP_FRAC;
  localparam integer PROD_HI_W = PROD_W - RECIP_LO_W;
  localparam integer HI_FULL_W = SUM_W + RECIP_HI_W + 1;
  localparam integer TERM_W = MEAN_W + EVR_TRE_GAIN_W + 1;
  localparam integer PRESET_SUM_W = EVR_INTEG_W + 1;
  localparam integer BLANK_CNT_W = EVR_TRE_BLANK_W + 1;

  // triplicated engine state: the error history with the level and ramp
  // flags, loaded at edge 1, and the override state with its clock and
  // blanking counts, loaded every clock
  localparam integer HISTORY_W = 2 * EVR_ERR_W + 3;
  localparam integer OVERRIDE_W = 2 + EVR_TRE_TIME_W + BLANK_CNT_W;
  localparam [HISTORY_W-1:0] HISTORY_RESET = {{(2 * EVR_ERR_W) {1'b0}}, 3'b110};

  // override state
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_ALLON = 2'd1;
  localparam [STATE_W-1:0] STATE_ALLOFF = 2'd2;
  localparam [STATE_W-1:0] STATE_WAIT = 2'd3;

  localparam [EVR_TRE_TIME_W-1:0] TIME_ONE = {{(EVR_TRE_TIME_W - 1) {1'b0}}, 1'b1};
  localparam [EVR_TRE_COUNT_W-1:0] COUNT_LAST = EVR_TRE_COUNT_MAX[EVR_TRE_COUNT_W-1:0];
  localparam signed [EVR_INTEG_W-1:0] INTEG_HIGH = {1'b0, {(EVR_INTEG_W - 1) {1'b1}}};
  localparam signed [EVR_INTEG_W-1:0] INTEG_LOW = {1'b1, {(EVR_INTEG_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire [EVR_ERR_W-1:0] err_s0_i;
  input wire [EVR_ERR_W-1:0] err_lo_i;
  input wire [EVR_ERR_W-1:0] err_up_i;
  input wire regulate_i;
  input wire [EVR_ITOT_W-1:0] itot_i;
  input wire [EVR_ITOT_W-1:0] cfg_ocp_limit_i;
  input wire [EVR_INTEG_W-1:0] pid_integ_i;
  input wire [EVR_ERR_W-1:0] cfg_tre_apply_level_i;
  input wire [EVR_ERR_W-1:0] cfg_tre_apply_slope_i;
  input wire [EVR_TRE_LAG_W-1:0] cfg_tre_apply_lag_i;
  input wire phmgr_dvid_up_i;
  input wire [EVR_ERR_W-1:0] cfg_tre_release_level_i;
  input wire [EVR_ERR_W-1:0] cfg_tre_release_slope_i;
  input wire [EVR_ERR_W-1:0] cfg_tre_exit_apply_i;
  input wire [EVR_ERR_W-1:0] cfg_tre_exit_release_i;
  input wire [EVR_TRE_TIME_W-1:0] cfg_tre_time_apply_i;
  input wire [EVR_TRE_TIME_W-1:0] cfg_tre_time_release_i;
  input wire [EVR_TRE_BLANK_W-1:0] cfg_tre_blank_i;
  input wire cfg_tre_en_i;
  input wire [EVR_TRE_GAIN_W-1:0] cfg_tre_gain_i;
  output wire tre_allon_o;
  output wire tre_alloff_o;
  output wire tre_active_o;
  output wire tre_apply_o;
  output wire tre_warn_o;
  output wire tre_handback_o;
  output wire [EVR_INTEG_W-1:0] tre_preset_o;

  reg upd_s0_q;
  reg sample_q;
  wire [EVR_ERR_W-1:0] err_prev1_q;
  wire [EVR_ERR_W-1:0] err_prev2_q;
  wire armed_apply_q;
  wire armed_release_q;
  wire ramp_q;
  wire [HISTORY_W-1:0] history;
  wire [HISTORY_W-1:0] history_next;

  wire [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_next;
  reg apply_q;
  reg warn_q;
  wire [EVR_TRE_TIME_W-1:0] remaining_q;
  reg [EVR_TRE_TIME_W-1:0] remaining_next;
  wire [BLANK_CNT_W-1:0] blank_q;
  reg [BLANK_CNT_W-1:0] blank_next;
  wire [OVERRIDE_W-1:0] override_q;

  reg [EVR_ITOT_W-1:0] itot_start_q;
  reg [SUM_W-1:0] charge_q;
  reg [EVR_TRE_COUNT_W-1:0] samples_q;

  reg [SUM_W-1:0] charge_p1_q;
  reg [EVR_TRE_RECIP_W-1:0] recip_p1_q;
  reg [PROD_HI_W-1:0] prod_hi_p2_q;
  reg [PROD_W-1:0] prod_lo_p2_q;
  reg [MEAN_W-1:0] mean_p3_q;
  reg [TERM_W-1:0] term_p4_q;
  reg [EVR_INTEG_W-1:0] preset_q;

  wire signed [CMP_W-1:0] err_now;
  wire signed [CMP_W-1:0] err_old;
  wire signed [CMP_W-1:0] err_neg;
  wire signed [CMP_W-1:0] rise;
  wire signed [CMP_W-1:0] fall;
  wire ramp_allow;
  wire signed [CMP_W-1:0] apply_lag;
  wire signed [CMP_W-1:0] apply_level;
  wire signed [CMP_W-1:0] apply_slope;
  wire signed [CMP_W-1:0] release_level;
  wire signed [CMP_W-1:0] release_slope;
  wire signed [CMP_W-1:0] exit_apply;
  wire signed [CMP_W-1:0] exit_release;
  wire apply_by_level;
  wire apply_by_slope;
  wire release_by_level;
  wire release_by_slope;
  wire inside_apply;
  wire inside_release;
  wire fire_apply;
  wire allon;
  wire alloff;
  wire active;
  wire waiting;
  wire fire_release;
  wire armed;
  wire start_on;
  wire start_off;
  wire [EVR_TRE_TIME_W-1:0] time_apply;
  wire [EVR_TRE_TIME_W-1:0] time_release;
  wire timeout;
  wire exit_on;
  wire exit_off;
  wire abort;
  wire finish;
  wire handback;

  wire signed [DIFF_W-1:0] excess;
  wire accumulate;
  wire [EVR_TRE_RECIP_W-1:0] recip;
  wire signed [RECIP_HI_W:0] recip_hi;
  wire signed [RECIP_LO_W:0] recip_lo;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [HI_FULL_W-1:0] prod_hi_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] prod_lo_full;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] prod;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TERM_W-1:0] term;

  // update strobes: edge 1 ends the clock after adc_upd
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_s0_q <= 1'b0;
      sample_q <= 1'b0;
    end else begin
      upd_s0_q <= upd_i;
      sample_q <= upd_i & active;
    end
  end

  // error sample, by majority over the main's capture and both shadow
  // captures, so that one upset capture cannot start or end an override
  wire [EVR_ERR_W-1:0] err_vote = (err_s0_i & err_lo_i) | (err_s0_i & err_up_i) | (err_lo_i & err_up_i);

  // error history and flags, triplicated, because an upset of a stored code
  // or a flag would start an override on its own. Every copy takes the vote
  // in each clock that does not load it, so a copy that differs is repaired
  // at the next edge, and the mismatch is left unreported.
  /* verilator lint_off PINCONNECTEMPTY */
  evr_tmr_reg #(
      .WIDTH(HISTORY_W),
      .RESET_VALUE(HISTORY_RESET)
  ) u_history (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_s0_q),
      .d_i(history_next),
      .q_o(history),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign err_prev1_q = history[HISTORY_W-1-:EVR_ERR_W];
  assign err_prev2_q = history[HISTORY_W-1-EVR_ERR_W-:EVR_ERR_W];
  assign armed_apply_q = history[2];
  assign armed_release_q = history[1];
  assign ramp_q = history[0];

  // level and slope compares
  assign err_now = {{2{err_vote[EVR_ERR_W-1]}}, err_vote};
  assign err_old = {{2{err_prev2_q[EVR_ERR_W-1]}}, err_prev2_q};
  assign err_neg = -err_now;
  assign rise = err_now - err_old;
  assign fall = err_old - err_now;

  assign ramp_allow = phmgr_dvid_up_i | ramp_q;
  assign apply_lag = ramp_allow ? {{(CMP_W - EVR_TRE_LAG_W) {1'b0}}, cfg_tre_apply_lag_i} :
      {CMP_W{1'b0}};
  assign apply_level = {2'b00, cfg_tre_apply_level_i} + apply_lag;
  assign apply_slope = {2'b00, cfg_tre_apply_slope_i};
  assign release_level = {2'b00, cfg_tre_release_level_i};
  assign release_slope = {2'b00, cfg_tre_release_slope_i};
  assign exit_apply = {2'b00, cfg_tre_exit_apply_i};
  assign exit_release = {2'b00, cfg_tre_exit_release_i};

  assign apply_by_level = err_now > apply_level;
  assign apply_by_slope = rise > apply_slope;
  assign release_by_level = err_neg > release_level;
  assign release_by_slope = fall > release_slope;
  assign inside_apply = ~(err_now > exit_apply);
  assign inside_release = ~(err_neg > exit_release);

  // a level outranks the slope of the other direction, armed or not
  assign fire_apply = (apply_by_level & armed_apply_q) | (apply_by_slope & ~release_by_level);
  assign fire_release = (release_by_level & armed_release_q) | (release_by_slope & ~apply_by_level);

  // level re-arm: a level that started an override waits for a sample inside its
  // exit level, so an error held outside (the tail of a long event or a ramp lag)
  // does not restart the override after every blanking. The ramp flag keeps the
  // allowance on after the reference stops, because the error sample trails it and
  // the loop needs several updates to work off the lag.
  assign history_next = {
    err_vote,
    err_prev1_q,
    start_on ? 1'b0 : (armed_apply_q | inside_apply),
    start_off ? 1'b0 : (armed_release_q | inside_release),
    phmgr_dvid_up_i | (ramp_q & ~inside_apply)
  };

  // override start, end and hand-back
  assign allon = state_q == STATE_ALLON;
  assign alloff = state_q == STATE_ALLOFF;
  assign active = allon | alloff;
  assign waiting = state_q == STATE_WAIT;

  assign armed = upd_s0_q & regulate_i & cfg_tre_en_i & (state_q == STATE_IDLE) &
      (blank_q == {BLANK_CNT_W{1'b0}});
  assign start_on = armed & fire_apply;
  assign start_off = armed & fire_release;

  assign time_apply = (cfg_tre_time_apply_i == {EVR_TRE_TIME_W{1'b0}}) ? TIME_ONE : cfg_tre_time_apply_i;
  assign time_release = (cfg_tre_time_release_i == {EVR_TRE_TIME_W{1'b0}}) ? TIME_ONE :
      cfg_tre_time_release_i;

  // all-on ceiling, a quarter of the total OCP level below it, so that the phases that the
  // all-on drives up, and the loop that recovers the output after it, stay clear of total OCP
  localparam integer CEILING_SHIFT = 2;
  wire signed [DIFF_W-1:0] ocp_level = $signed({cfg_ocp_limit_i[EVR_ITOT_W-1], cfg_ocp_limit_i});
  wire signed [DIFF_W-1:0] ceiling = ocp_level - (ocp_level >>> CEILING_SHIFT);
  wire signed [DIFF_W-1:0] total = $signed({itot_i[EVR_ITOT_W-1], itot_i});
  wire exit_ceiling = allon & upd_s0_q & (total > ceiling);

  assign timeout = remaining_q == TIME_ONE;
  assign exit_on = allon & upd_s0_q & inside_apply;
  assign exit_off = alloff & upd_s0_q & inside_release;
  assign abort = ~regulate_i | ~cfg_tre_en_i;
  assign finish = active & (timeout | exit_on | exit_off | exit_ceiling | abort);
  assign handback = waiting & upd_i;

  always @(*) begin
    state_next = state_q;
    case (state_q)
      STATE_IDLE: begin
        if (start_on) begin
          state_next = STATE_ALLON;
        end else if (start_off) begin
          state_next = STATE_ALLOFF;
        end
      end
      STATE_ALLON, STATE_ALLOFF: begin
        if (finish) begin
          state_next = STATE_WAIT;
        end
      end
      default: begin
        if (upd_i) begin
          state_next = STATE_IDLE;
        end
      end
    endcase
  end

  always @(*) begin
    if (start_on) begin
      remaining_next = time_apply;
    end else if (start_off) begin
      remaining_next = time_release;
    end else if (active) begin
      remaining_next = remaining_q - 1'b1;
    end else begin
      remaining_next = remaining_q;
    end
  end

  // blanking, counted in updates from the hand-back update
  always @(*) begin
    if (handback) begin
      blank_next = {1'b0, cfg_tre_blank_i} + 1'b1;
    end else if (upd_i && blank_q != {BLANK_CNT_W{1'b0}}) begin
      blank_next = blank_q - 1'b1;
    end else begin
      blank_next = blank_q;
    end
  end

  // override state, triplicated, because a single upset of it or of its
  // counts would start or lengthen an override
  /* verilator lint_off PINCONNECTEMPTY */
  evr_tmr_reg #(
      .WIDTH(OVERRIDE_W)
  ) u_override (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i({state_next, remaining_next, blank_next}),
      .q_o(override_q),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign state_q = override_q[OVERRIDE_W-1-:STATE_W];
  assign remaining_q = override_q[OVERRIDE_W-1-STATE_W-:EVR_TRE_TIME_W];
  assign blank_q = override_q[BLANK_CNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q <= 1'b0;
      warn_q  <= 1'b0;
    end else begin
      apply_q <= start_on;
      warn_q  <= start_on | start_off;
    end
  end

  // current samples of the override updates
  assign excess = {itot_i[EVR_ITOT_W-1], itot_i} - {itot_start_q[EVR_ITOT_W-1], itot_start_q};
  assign accumulate = upd_s0_q & sample_q & (samples_q != COUNT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itot_start_q <= {EVR_ITOT_W{1'b0}};
      charge_q <= {SUM_W{1'b0}};
      samples_q <= {EVR_TRE_COUNT_W{1'b0}};
    end else if (start_on | start_off) begin
      itot_start_q <= itot_i;
      charge_q <= {SUM_W{1'b0}};
      samples_q <= {EVR_TRE_COUNT_W{1'b0}};
    end else if (accumulate) begin
      charge_q  <= charge_q + {{(SUM_W - DIFF_W) {excess[DIFF_W-1]}}, excess};
      samples_q <= samples_q + 1'b1;
    end
  end

  // preset pipeline, free running, settled five clocks after the last sample
  evr_tre_recip_rom u_recip (
      .index_i(samples_q),
      .value_o(recip)
  );

  // the mean fits MEAN_W bits, so the product is kept modulo 2^PROD_W
  assign recip_hi = {1'b0, recip_p1_q[EVR_TRE_RECIP_W-1:RECIP_LO_W]};
  assign recip_lo = {1'b0, recip_p1_q[RECIP_LO_W-1:0]};
  assign prod_hi_full = $signed(charge_p1_q) * recip_hi;
  assign prod_lo_full = $signed(charge_p1_q) * recip_lo;
  assign prod = {prod_hi_p2_q, {RECIP_LO_W{1'b0}}} + prod_lo_p2_q;

  // preset
  wire signed [PRESET_SUM_W-1:0] preset_sum;
  wire [EVR_INTEG_W-1:0] preset_next;

  assign term = $signed(mean_p3_q) * $signed({1'b0, cfg_tre_gain_i});
  assign preset_sum = {pid_integ_i[EVR_INTEG_W-1], pid_integ_i} +
      {{(PRESET_SUM_W - TERM_W - EVR_TRE_GAIN_SHIFT) {term_p4_q[TERM_W-1]}}, term_p4_q,
       {EVR_TRE_GAIN_SHIFT{1'b0}}};
  assign preset_next = (preset_sum[PRESET_SUM_W-1] == preset_sum[PRESET_SUM_W-2]) ?
      preset_sum[EVR_INTEG_W-1:0] : (preset_sum[PRESET_SUM_W-1] ? INTEG_LOW : INTEG_HIGH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_p1_q <= {SUM_W{1'b0}};
      recip_p1_q <= {EVR_TRE_RECIP_W{1'b0}};
      prod_hi_p2_q <= {PROD_HI_W{1'b0}};
      prod_lo_p2_q <= {PROD_W{1'b0}};
      mean_p3_q <= {MEAN_W{1'b0}};
      term_p4_q <= {TERM_W{1'b0}};
      preset_q <= {EVR_INTEG_W{1'b0}};
    end else begin
      charge_p1_q <= charge_q;
      recip_p1_q <= recip;
      prod_hi_p2_q <= prod_hi_full[PROD_HI_W-1:0];
      prod_lo_p2_q <= prod_lo_full;
      mean_p3_q <= prod[PROD_W-1:EVR_TRE_RECIP_FRAC];
      term_p4_q <= term;
      preset_q <= preset_next;
    end
  end

  assign tre_allon_o = allon;
  assign tre_alloff_o = alloff;
  assign tre_active_o = active;
  assign tre_apply_o = apply_q;
  assign tre_warn_o = warn_q;
  assign tre_handback_o = handback;
  assign tre_preset_o = preset_q;

endmodule
