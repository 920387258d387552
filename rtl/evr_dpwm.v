module evr_dpwm #(
    parameter integer PHASES = 8
) (
    clk,
    rst_n,
    cmd_duty_i,
    cmd_vld_i,
    cfg_period_i,
    cfg_min_on_i,
    cfg_min_off_i,
    cfg_installed_i,
    phase_mask_i,
    phase_offset_i,
    switch_i,
    kill_i,
    lowside_i,
    phase_fault_i,
    bal_end_i,
    bal_off_i,
    tre_allon_i,
    tre_alloff_i,
    pwm_o,
    pwm_en_o,
    fine_o,
    dpwm_load_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"

  localparam integer PERIOD_MIN = 32;
  localparam [EVR_COARSE_W-1:0] PERIOD_FLOOR = PERIOD_MIN[EVR_COARSE_W-1:0];
  localparam [EVR_COARSE_W-1:0] PERIOD_RESET = EVR_PWM_PERIOD_RESET[EVR_COARSE_W-1:0];
  localparam [EVR_MINTIME_W-1:0] MINTIME_FLOOR = {{(EVR_MINTIME_W - 1) {1'b0}}, 1'b1};
  localparam integer COUNT_W = EVR_PH_COUNT_W;
  localparam integer BOUND_W = EVR_COARSE_W + 2;
  localparam integer SHARE_W = 11;
  localparam integer INVERSE_W = 9;
  // 2^16 / P has 12 quotient bits for P of 32 or more, and the remainder after the five bits
  // above them is 16
  localparam integer RECIP_W = 12;
  localparam integer STEP_W = 4;
  localparam [STEP_W-1:0] RECIP_STEPS = 4'd12;
  localparam [EVR_COARSE_W-1:0] RECIP_SEED = 9'd16;

  input wire clk;
  input wire rst_n;
  input wire [PHASES*EVR_DUTY_W-1:0] cmd_duty_i;
  input wire cmd_vld_i;
  input wire [EVR_COARSE_W-1:0] cfg_period_i;
  input wire [EVR_MINTIME_W-1:0] cfg_min_on_i;
  input wire [EVR_MINTIME_W-1:0] cfg_min_off_i;
  input wire [PHASES-1:0] cfg_installed_i;
  input wire [PHASES-1:0] phase_mask_i;
  input wire [PHASES*EVR_COARSE_W-1:0] phase_offset_i;
  input wire switch_i;
  input wire kill_i;
  input wire [PHASES-1:0] lowside_i;
  input wire [PHASES-1:0] phase_fault_i;
  input wire [PHASES-1:0] bal_end_i;
  input wire [PHASES-1:0] bal_off_i;
  input wire tre_allon_i;
  input wire tre_alloff_i;
  output wire [PHASES-1:0] pwm_o;
  output wire [PHASES-1:0] pwm_en_o;
  output wire [PHASES*EVR_FINE_W-1:0] fine_o;
  output wire dpwm_load_o;

  reg counting_q;
  reg [EVR_COARSE_W-1:0] count_q;
  reg [EVR_COARSE_W-1:0] period_q;
  reg [EVR_COARSE_W-1:0] to_wrap_q;
  reg load_q;
  reg [PHASES*EVR_DUTY_W-1:0] duty_q;
  reg [PHASES-1:0] mask_q;
  reg [EVR_COARSE_W-1:0] recip_period_q;
  reg [EVR_COARSE_W-1:0] remainder_q;
  reg [RECIP_W-1:0] quotient_q;
  reg [STEP_W-1:0] steps_q;
  reg [RECIP_W-1:0] recip_q;

  function [COUNT_W-1:0] popcount;
    input [PHASES-1:0] mask;
    integer i;
    begin
      popcount = {COUNT_W{1'b0}};
      for (i = 0; i < PHASES; i = i + 1) begin
        popcount = popcount + {{(COUNT_W - 1) {1'b0}}, mask[i]};
      end
    end
  endfunction

  // dropped phases times ceil(256 / kept phases)
  function [SHARE_W-1:0] drop_share;
    input [COUNT_W-1:0] dropped;
    input [COUNT_W-1:0] kept;
    reg [INVERSE_W-1:0] inverse;
    begin
      case (kept)
        4'd1: inverse = 9'd256;
        4'd2: inverse = 9'd128;
        4'd3: inverse = 9'd86;
        4'd4: inverse = 9'd64;
        4'd5: inverse = 9'd52;
        4'd6: inverse = 9'd43;
        4'd7: inverse = 9'd37;
        default: inverse = {INVERSE_W{1'b0}};
      endcase
      drop_share = {{(SHARE_W - INVERSE_W) {1'b0}}, inverse} *
          {{(SHARE_W - COUNT_W) {1'b0}}, dropped};
    end
  endfunction

  wire [EVR_COARSE_W-1:0] count_plus;
  wire wrap;
  wire [EVR_COARSE_W-1:0] period_next;
  wire [EVR_MINTIME_W-1:0] min_on;
  wire [EVR_MINTIME_W-1:0] min_off;
  wire [EVR_COARSE_W-1:0] window_min;
  wire [EVR_COARSE_W-1:0] end_margin;
  wire signed [BOUND_W-1:0] fit_wrap;
  wire signed [BOUND_W-1:0] fit_ahead;
  wire signed [BOUND_W-1:0] end_wrap;
  wire signed [BOUND_W-1:0] end_ahead;
  wire [COUNT_W-1:0] count_before;
  wire [COUNT_W-1:0] count_after;
  wire drop;
  wire [SHARE_W-1:0] share;
  wire [PHASES-1:0] boost;
  wire [EVR_COARSE_W:0] doubled;
  wire fits;
  // a reduced remainder is below P, so its top bit is always 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EVR_COARSE_W:0] reduced;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RECIP_W-1:0] recip;

  // limits, zero minimum times act as one clock
  assign period_next = (cfg_period_i < PERIOD_FLOOR) ? PERIOD_FLOOR : cfg_period_i;
  assign min_on = (cfg_min_on_i == {EVR_MINTIME_W{1'b0}}) ? MINTIME_FLOOR : cfg_min_on_i;
  assign min_off = (cfg_min_off_i == {EVR_MINTIME_W{1'b0}}) ? MINTIME_FLOOR : cfg_min_off_i;
  assign window_min = {1'b0, min_on} + {1'b0, min_off};
  assign end_margin = {1'b0, min_off} + 1'b1;

  // offset bounds for the window and the period end
  // the distance to a channel's next start is its offset plus the clocks to the wrap, or less
  // the count while the start lies ahead, so both tests on it are offset compares
  assign fit_wrap = $signed({2'b00, window_min}) - $signed({2'b00, to_wrap_q});
  assign fit_ahead = $signed({2'b00, window_min}) + $signed({2'b00, count_q});
  assign end_wrap = $signed({2'b00, end_margin}) - $signed({2'b00, to_wrap_q});
  assign end_ahead = $signed({2'b00, end_margin}) + $signed({2'b00, count_q});

  // period counter
  // the first clock after reset only takes the period, so P is the value cfg_period_i holds
  // at reset release
  // to_wrap_q holds P minus the count
  assign count_plus = count_q + 1'b1;
  assign wrap = to_wrap_q == {{(EVR_COARSE_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting_q <= 1'b0;
      count_q <= {EVR_COARSE_W{1'b0}};
      period_q <= PERIOD_RESET;
      to_wrap_q <= PERIOD_RESET;
    end else if (!counting_q) begin
      counting_q <= 1'b1;
      period_q   <= period_next;
      to_wrap_q  <= period_next;
    end else if (wrap) begin
      count_q   <= {EVR_COARSE_W{1'b0}};
      period_q  <= period_next;
      to_wrap_q <= period_next;
    end else begin
      count_q   <= count_plus;
      to_wrap_q <= to_wrap_q - 1'b1;
    end
  end

  // duty registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      duty_q <= {(PHASES * EVR_DUTY_W) {1'b0}};
    end else begin
      load_q <= cmd_vld_i;
      if (cmd_vld_i) begin
        duty_q <= cmd_duty_i;
      end
    end
  end

  assign dpwm_load_o = load_q;

  // period reciprocal, one quotient bit per clock after each change of P
  // it is 0 for the clock in which P changes and the 12 clocks of the new division, so a drop
  // then gets no stretch term, and it reaches the channels one clock later
  assign doubled = {remainder_q, 1'b0};
  assign fits = doubled >= {1'b0, period_q};
  assign reduced = doubled - {1'b0, period_q};
  assign recip = ((steps_q == {STEP_W{1'b0}}) && (period_q == recip_period_q)) ? quotient_q :
      {RECIP_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_period_q <= {EVR_COARSE_W{1'b0}};
      remainder_q <= {EVR_COARSE_W{1'b0}};
      quotient_q <= {RECIP_W{1'b0}};
      steps_q <= {STEP_W{1'b0}};
    end else if (period_q != recip_period_q) begin
      recip_period_q <= period_q;
      remainder_q <= RECIP_SEED;
      quotient_q <= {RECIP_W{1'b0}};
      steps_q <= RECIP_STEPS;
    end else if (steps_q != {STEP_W{1'b0}}) begin
      remainder_q <= fits ? reduced[EVR_COARSE_W-1:0] : doubled[EVR_COARSE_W-1:0];
      quotient_q <= {quotient_q[RECIP_W-2:0], fits};
      steps_q <= steps_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_q <= {RECIP_W{1'b0}};
    end else begin
      recip_q <= recip;
    end
  end

  // phase-count drops
  // the phases that stay take the on-time of the dropped ones in their next period
  assign count_before = popcount(mask_q);
  assign count_after = popcount(phase_mask_i);
  assign drop = (count_after < count_before) & (count_after != {COUNT_W{1'b0}});
  assign share = drop_share(count_before - count_after, count_after);
  assign boost = {PHASES{drop}} & phase_mask_i & mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {PHASES{1'b0}};
    end else begin
      mask_q <= phase_mask_i;
    end
  end

  // channels
  genvar k;
  generate
    for (k = 0; k < PHASES; k = k + 1) begin : g_ch
      evr_dpwm_ch u_ch (
          .clk(clk),
          .rst_n(rst_n),
          .counting_i(counting_q),
          .count_i(count_q),
          .period_i(period_q),
          .fit_wrap_i(fit_wrap),
          .fit_ahead_i(fit_ahead),
          .end_wrap_i(end_wrap),
          .end_ahead_i(end_ahead),
          .min_on_i(min_on),
          .min_off_i(min_off),
          .duty_i(duty_q[k*EVR_DUTY_W+:EVR_DUTY_W]),
          .share_i(share),
          .recip_i(recip_q),
          .boost_i(boost[k]),
          .offset_i(phase_offset_i[k*EVR_COARSE_W+:EVR_COARSE_W]),
          .mask_i(phase_mask_i[k]),
          .installed_i(cfg_installed_i[k]),
          .fault_i(phase_fault_i[k]),
          .switch_i(switch_i),
          .kill_i(kill_i),
          .lowside_i(lowside_i[k]),
          .bal_end_i(bal_end_i[k]),
          .bal_off_i(bal_off_i[k]),
          .allon_i(tre_allon_i),
          .alloff_i(tre_alloff_i),
          .pwm_o(pwm_o[k]),
          .pwm_en_o(pwm_en_o[k]),
          .fine_o(fine_o[k*EVR_FINE_W+:EVR_FINE_W])
      );
    end
  endgenerate

endmodule
