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
    cfg_dmax_i,
    cfg_ind_i,
    cfg_installed_i,
    itot_i,
    vin_i,
    phase_mask_i,
    phase_offset_i,
    switch_i,
    kill_i,
    kill_next_i,
    lowside_i,
    phase_fault_i,
    phase_fault_next_i,
    installed_next_i,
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
  localparam integer IND_W = EVR_PWM_PERIOD_IND_W;
  localparam integer COUNT_W = EVR_PH_COUNT_W;
  localparam integer BOUND_W = EVR_COARSE_W + 2;
  // 2^16 / P has 12 quotient bits for P of 32 or more, and the remainder after the five bits
  // above them is 16
  localparam integer RECIP_W = 12;
  localparam integer STEP_W = 4;
  localparam [STEP_W-1:0] RECIP_STEPS = 4'd12;
  localparam [EVR_COARSE_W-1:0] RECIP_SEED = 9'd16;

  // drop share: V = 1092267 / max(vin, 64) has 15 quotient bits, B and A are fine steps
  localparam integer VDIV_W = 15;
  localparam integer VNUM_W = 21;
  localparam [VNUM_W-1:0] VNUM = 21'd1092267;
  localparam [EVR_VIN_W-1:0] VSEED = {
    {(EVR_VIN_W + VDIV_W - VNUM_W) {1'b0}}, VNUM[VNUM_W-1:VDIV_W]
  };
  localparam [STEP_W*4-1:0] VLOW = VNUM[STEP_W*4-1:0];
  localparam [EVR_VIN_W-1:0] VIN_FLOOR = 10'd64;
  localparam integer IP_W = EVR_ITOT_W - 1;
  localparam integer SCALE_W = IND_W + VDIV_W;
  localparam integer IP_SLICE = IP_W / 3;
  localparam integer SLICE_W = SCALE_W + IP_SLICE;
  localparam integer BPROD_W = SCALE_W + IP_W;
  localparam integer BSHIFT = 14;
  localparam integer SHARE_W = 16;
  localparam integer GAIN_W = 12;
  localparam integer GAIN_HALF = GAIN_W / 2;
  localparam integer PART_W = SHARE_W + GAIN_HALF;
  localparam integer APROD_W = SHARE_W + GAIN_W;
  localparam [SHARE_W-1:0] SHARE_MAX = {SHARE_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [PHASES*EVR_DUTY_W-1:0] cmd_duty_i;
  input wire cmd_vld_i;
  input wire [EVR_COARSE_W-1:0] cfg_period_i;
  input wire [EVR_MINTIME_W-1:0] cfg_min_on_i;
  input wire [EVR_MINTIME_W-1:0] cfg_min_off_i;
  input wire [EVR_DUTY_W-1:0] cfg_dmax_i;
  input wire [IND_W-1:0] cfg_ind_i;
  input wire [PHASES-1:0] cfg_installed_i;
  input wire [EVR_ITOT_W-1:0] itot_i;
  input wire [EVR_VIN_W-1:0] vin_i;
  input wire [PHASES-1:0] phase_mask_i;
  input wire [PHASES*EVR_COARSE_W-1:0] phase_offset_i;
  input wire switch_i;
  input wire kill_i;
  input wire kill_next_i;
  input wire [PHASES-1:0] lowside_i;
  input wire [PHASES-1:0] phase_fault_i;
  input wire [PHASES-1:0] phase_fault_next_i;
  input wire [PHASES-1:0] installed_next_i;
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
  reg [EVR_COARSE_W-1:0] period_next_q;
  reg [EVR_COARSE_W-1:0] to_wrap_q;
  reg [EVR_MINTIME_W-1:0] min_on_q;
  reg [EVR_MINTIME_W-1:0] min_off_q;
  reg [BOUND_W-1:0] fit_wrap_q;
  reg [BOUND_W-1:0] fit_ahead_q;
  reg [BOUND_W-1:0] end_wrap_q;
  reg [BOUND_W-1:0] end_ahead_q;
  reg load_q;
  reg [PHASES*EVR_DUTY_W-1:0] duty_q;
  reg [PHASES-1:0] mask_q;
  reg [PHASES-1:0] mask_before_q;
  reg [COUNT_W-1:0] count_now_q;
  reg [COUNT_W-1:0] count_before_q;
  reg [EVR_COARSE_W-1:0] recip_period_q;
  reg [EVR_COARSE_W-1:0] remainder_q;
  reg [RECIP_W-1:0] quotient_q;
  reg [STEP_W-1:0] steps_q;
  reg [RECIP_W-1:0] recip_q;
  reg [STEP_W-1:0] vin_step_q;
  reg [EVR_VIN_W-1:0] vin_div_q;
  reg [EVR_VIN_W-1:0] vin_rem_q;
  reg [VDIV_W-2:0] vin_quot_q;
  reg [VDIV_W-1:0] vin_recip_q;
  reg [SCALE_W-1:0] scale_q;
  reg [IP_W-1:0] itot_pos_q;
  reg [SLICE_W-1:0] base_high_q;
  reg [SLICE_W-1:0] base_middle_q;
  reg [SLICE_W-1:0] base_low_q;
  reg [SHARE_W-1:0] base_q;
  reg [GAIN_W-1:0] gain_q;
  reg [PART_W-1:0] share_high_q;
  reg [PART_W-1:0] share_low_q;
  reg [SHARE_W-1:0] share_q;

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

  // 4096 / k rounded
  function [GAIN_W:0] inverse;
    input [COUNT_W-1:0] count;
    begin
      case (count)
        4'd1: inverse = 13'd4096;
        4'd2: inverse = 13'd2048;
        4'd3: inverse = 13'd1365;
        4'd4: inverse = 13'd1024;
        4'd5: inverse = 13'd819;
        4'd6: inverse = 13'd683;
        4'd7: inverse = 13'd585;
        4'd8: inverse = 13'd512;
        default: inverse = {(GAIN_W + 1) {1'b0}};
      endcase
    end
  endfunction

  wire restart;
  wire wrap;
  wire [EVR_COARSE_W-1:0] period_next;
  wire [EVR_COARSE_W-1:0] period_next_last;
  wire [EVR_COARSE_W-1:0] period_taken;
  wire [EVR_COARSE_W-1:0] period_coming;
  wire [EVR_COARSE_W-1:0] period_coming_last;
  wire [EVR_COARSE_W-1:0] count_coming;
  wire [EVR_COARSE_W-1:0] to_wrap_coming;
  wire [EVR_MINTIME_W-1:0] min_on_next;
  wire [EVR_MINTIME_W-1:0] min_off_next;
  wire [EVR_COARSE_W-1:0] window_min;
  wire [EVR_COARSE_W-1:0] end_margin;
  wire [PHASES*EVR_DUTY_W-1:0] duty_next;
  wire [COUNT_W-1:0] phases_coming;
  wire drop;
  wire rise;
  wire [PHASES-1:0] boost;
  wire [EVR_COARSE_W:0] doubled;
  wire fits;
  // a reduced remainder is below P, so its top bit is always 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EVR_COARSE_W:0] reduced;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RECIP_W-1:0] recip;
  wire [EVR_VIN_W:0] vin_shifted;
  wire vin_fits;
  // a reduced remainder is below the divisor, so its top bit is always 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EVR_VIN_W:0] vin_reduced;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EVR_VIN_W-1:0] vin_floor;
  // the low bits of both products and the sign of the gain difference are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BPROD_W-1:0] base_product;
  wire [GAIN_W:0] gain;
  wire [BPROD_W-BSHIFT-1:0] base_full;
  wire [APROD_W-1:0] share_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PART_W-1:0] share_high;
  wire [PART_W-1:0] share_low;

  // period counter
  // the period field is registered once, and both the counter at the wrap and the channels'
  // bounds for a start in the next counter cycle take P from that copy
  // the first clock after reset only takes the period, from the field itself, so P is the value
  // cfg_period_i holds at reset release and not the reset value of the copy
  // to_wrap_q holds P minus the count
  assign period_next = (cfg_period_i < PERIOD_FLOOR) ? PERIOD_FLOOR : cfg_period_i;
  assign period_next_last = period_next - 1'b1;
  assign period_taken = counting_q ? period_next_q : period_next;
  assign wrap = to_wrap_q == {{(EVR_COARSE_W - 1) {1'b0}}, 1'b1};
  assign restart = ~counting_q | wrap;
  assign period_coming = restart ? period_taken : period_q;
  assign period_coming_last = period_coming - 1'b1;
  assign count_coming = restart ? {EVR_COARSE_W{1'b0}} : count_q + 1'b1;
  assign to_wrap_coming = restart ? period_taken : to_wrap_q - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_next_q <= PERIOD_RESET;
      counting_q <= 1'b0;
      count_q <= {EVR_COARSE_W{1'b0}};
      period_q <= PERIOD_RESET;
      to_wrap_q <= PERIOD_RESET;
    end else begin
      period_next_q <= period_next;
      counting_q <= 1'b1;
      count_q <= count_coming;
      period_q <= period_coming;
      to_wrap_q <= to_wrap_coming;
    end
  end

  // minimum times, zero acts as one clock
  assign min_on_next  = (cfg_min_on_i == {EVR_MINTIME_W{1'b0}}) ? MINTIME_FLOOR : cfg_min_on_i;
  assign min_off_next = (cfg_min_off_i == {EVR_MINTIME_W{1'b0}}) ? MINTIME_FLOOR : cfg_min_off_i;
  assign window_min   = {1'b0, min_on_next} + {1'b0, min_off_next};
  assign end_margin   = {1'b0, min_off_next} + 1'b1;

  // offset bounds for the window and the period end, formed a clock ahead
  // the distance to a channel's next start is its offset plus the clocks to the wrap, or less
  // the count while the start lies ahead, so both tests on it are offset compares
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_on_q <= MINTIME_FLOOR;
      min_off_q <= MINTIME_FLOOR;
      fit_wrap_q <= {BOUND_W{1'b0}};
      fit_ahead_q <= {BOUND_W{1'b0}};
      end_wrap_q <= {BOUND_W{1'b0}};
      end_ahead_q <= {BOUND_W{1'b0}};
    end else begin
      min_on_q <= min_on_next;
      min_off_q <= min_off_next;
      fit_wrap_q <= {2'b00, window_min} - {2'b00, to_wrap_coming};
      fit_ahead_q <= {2'b00, window_min} + {2'b00, count_coming};
      end_wrap_q <= {2'b00, end_margin} - {2'b00, to_wrap_coming};
      end_ahead_q <= {2'b00, end_margin} + {2'b00, count_coming};
    end
  end

  // duty registers
  assign duty_next = cmd_vld_i ? cmd_duty_i : duty_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      duty_q <= {(PHASES * EVR_DUTY_W) {1'b0}};
    end else begin
      load_q <= cmd_vld_i;
      duty_q <= duty_next;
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

  // vin reciprocal, a new division every 16 clocks
  // step 0 seeds the remainder with the top bits of the numerator, step s of 1 to 15 shifts in
  // numerator bit 15 - s, and the last one hands the quotient over
  assign vin_floor = (vin_i < VIN_FLOOR) ? VIN_FLOOR : vin_i;
  assign vin_shifted = {vin_rem_q, VLOW[~vin_step_q]};
  assign vin_fits = vin_shifted >= {1'b0, vin_div_q};
  assign vin_reduced = vin_shifted - {1'b0, vin_div_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vin_step_q  <= {STEP_W{1'b0}};
      vin_div_q   <= VIN_FLOOR;
      vin_rem_q   <= {EVR_VIN_W{1'b0}};
      vin_quot_q  <= {(VDIV_W - 1) {1'b0}};
      vin_recip_q <= {VDIV_W{1'b0}};
    end else begin
      vin_step_q <= vin_step_q + 1'b1;
      if (vin_step_q == {STEP_W{1'b0}}) begin
        vin_div_q  <= vin_floor;
        vin_rem_q  <= VSEED;
        vin_quot_q <= {(VDIV_W - 1) {1'b0}};
      end else begin
        vin_rem_q  <= vin_fits ? vin_reduced[EVR_VIN_W-1:0] : vin_shifted[EVR_VIN_W-1:0];
        vin_quot_q <= {vin_quot_q[VDIV_W-3:0], vin_fits};
      end
      if (vin_step_q == {STEP_W{1'b1}}) begin
        vin_recip_q <= {vin_quot_q, vin_fits};
      end
    end
  end

  // on-time in fine steps that raises a phase current by the total current
  // the product with the current is formed in three slices and summed a clock later
  assign base_product = {base_high_q, {(2 * IP_SLICE) {1'b0}}} +
      {{IP_SLICE{1'b0}}, base_middle_q, {IP_SLICE{1'b0}}} + {{(2 * IP_SLICE) {1'b0}}, base_low_q};
  assign base_full = base_product[BPROD_W-1:BSHIFT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= {SCALE_W{1'b0}};
      itot_pos_q <= {IP_W{1'b0}};
      base_high_q <= {SLICE_W{1'b0}};
      base_middle_q <= {SLICE_W{1'b0}};
      base_low_q <= {SLICE_W{1'b0}};
      base_q <= {SHARE_W{1'b0}};
    end else begin
      scale_q <= cfg_ind_i * vin_recip_q;
      itot_pos_q <= itot_i[EVR_ITOT_W-1] ? {IP_W{1'b0}} : itot_i[IP_W-1:0];
      base_high_q <= scale_q * itot_pos_q[IP_W-1:2*IP_SLICE];
      base_middle_q <= scale_q * itot_pos_q[2*IP_SLICE-1:IP_SLICE];
      base_low_q <= scale_q * itot_pos_q[IP_SLICE-1:0];
      base_q <= (|base_full[BPROD_W-BSHIFT-1:SHARE_W]) ? SHARE_MAX : base_full[SHARE_W-1:0];
    end
  end

  // phase-count changes, seen one clock after the phase manager presents them
  // a drop hands every kept channel the share of its current rise, and a rise cancels every
  // raise
  // the gain is registered a clock ahead from the incoming mask, so the share product can be
  // split in halves in the clock of the drop and summed in the next one
  assign phases_coming = popcount(phase_mask_i);
  assign gain = inverse(phases_coming) - inverse(count_now_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {PHASES{1'b0}};
      mask_before_q <= {PHASES{1'b0}};
      count_now_q <= {COUNT_W{1'b0}};
      count_before_q <= {COUNT_W{1'b0}};
      gain_q <= {GAIN_W{1'b0}};
    end else begin
      mask_q <= phase_mask_i;
      mask_before_q <= mask_q;
      count_now_q <= phases_coming;
      count_before_q <= count_now_q;
      gain_q <= gain[GAIN_W-1:0];
    end
  end

  assign drop = (count_now_q < count_before_q) & (count_now_q != {COUNT_W{1'b0}});
  assign rise = count_now_q > count_before_q;
  assign boost = {PHASES{drop}} & mask_q & mask_before_q;
  assign share_high = base_q * gain_q[GAIN_W-1:GAIN_HALF];
  assign share_low = base_q * gain_q[GAIN_HALF-1:0];
  assign share_product = {share_high_q, {GAIN_HALF{1'b0}}} + {{GAIN_HALF{1'b0}}, share_low_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_high_q <= {PART_W{1'b0}};
      share_low_q <= {PART_W{1'b0}};
      share_q <= {SHARE_W{1'b0}};
    end else begin
      if (drop) begin
        share_high_q <= share_high;
        share_low_q  <= share_low;
      end
      share_q <= share_product[APROD_W-1:GAIN_W];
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
          .period_coming_i(period_coming),
          .period_coming_last_i(period_coming_last),
          .period_next_i(period_next),
          .period_next_last_i(period_next_last),
          .fit_wrap_i(fit_wrap_q),
          .fit_ahead_i(fit_ahead_q),
          .end_wrap_i(end_wrap_q),
          .end_ahead_i(end_ahead_q),
          .min_on_i(min_on_q),
          .min_off_i(min_off_q),
          .duty_i(duty_q[k*EVR_DUTY_W+:EVR_DUTY_W]),
          .duty_next_i(duty_next[k*EVR_DUTY_W+:EVR_DUTY_W]),
          .dmax_i(cfg_dmax_i),
          .share_i(share_q),
          .recip_i(recip_q),
          .boost_i(boost[k]),
          .cancel_i(rise),
          .offset_i(phase_offset_i[k*EVR_COARSE_W+:EVR_COARSE_W]),
          .mask_i(mask_q[k]),
          .installed_i(cfg_installed_i[k]),
          .fault_i(phase_fault_i[k]),
          .switch_i(switch_i),
          .kill_i(kill_i),
          .kill_next_i(kill_next_i),
          .fault_next_i(phase_fault_next_i[k]),
          .installed_next_i(installed_next_i[k]),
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
