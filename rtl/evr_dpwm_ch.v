module evr_dpwm_ch (
    clk,
    rst_n,
    counting_i,
    count_i,
    period_coming_i,
    period_coming_last_i,
    period_next_i,
    period_next_last_i,
    fit_wrap_i,
    fit_ahead_i,
    end_wrap_i,
    end_ahead_i,
    min_on_i,
    min_off_i,
    duty_i,
    duty_next_i,
    dmax_i,
    share_i,
    recip_i,
    boost_i,
    cancel_i,
    offset_i,
    mask_i,
    installed_i,
    fault_i,
    switch_i,
    kill_i,
    kill_next_i,
    fault_next_i,
    installed_next_i,
    lowside_i,
    bal_end_i,
    bal_off_i,
    allon_i,
    alloff_i,
    pwm_o,
    pwm_en_o,
    fine_o
);

  `include "evr_formats.vh"

  localparam integer HIGH_W = EVR_COARSE_W + 1;
  localparam [HIGH_W-1:0] HIGH_MAX = {HIGH_W{1'b1}};
  // signed offset bounds reach below zero and up to twice the largest period
  localparam integer BOUND_W = EVR_COARSE_W + 2;
  localparam integer COARSE_LSB = EVR_FINE_W + EVR_DITHER_W;
  localparam integer DUTY_PAD_W = EVR_DUTY_W - EVR_MINTIME_W - COARSE_LSB;
  localparam integer STEPS_W = EVR_DUTY_W - EVR_DITHER_W;
  // raise in fine steps: the share is at most 16 bits, recip_i is 2^16 / P, and an offset
  // moves by less than one period, so the stretch fraction d x Q / 256 lies in -256 to 255
  localparam integer SHARE_W = 16;
  localparam integer RECIP_W = 12;
  localparam integer STRETCH_FRAC = 8;
  localparam integer SHIFT_W = EVR_COARSE_W + 2;
  localparam integer SPAN_W = SHIFT_W + RECIP_W + 1;
  localparam integer FRACTION_W = 9;
  localparam integer PRODUCT_W = STEPS_W + 1 + FRACTION_W;
  localparam integer STRETCH_W = PRODUCT_W - STRETCH_FRAC;
  localparam integer RAISE_W = STRETCH_W + 1;
  localparam integer RAISED_W = RAISE_W + EVR_DITHER_W + 1;
  // the low count reaches MIN_OFF + 1 for a rise after a stretched falling edge
  localparam integer LOW_W = EVR_MINTIME_W + 1;
  localparam [LOW_W-1:0] LOW_MAX = {LOW_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire counting_i;
  input wire [EVR_COARSE_W-1:0] count_i;
  input wire [EVR_COARSE_W-1:0] period_coming_i;
  input wire [EVR_COARSE_W-1:0] period_coming_last_i;
  input wire [EVR_COARSE_W-1:0] period_next_i;
  input wire [EVR_COARSE_W-1:0] period_next_last_i;
  input wire [BOUND_W-1:0] fit_wrap_i;
  input wire [BOUND_W-1:0] fit_ahead_i;
  input wire [BOUND_W-1:0] end_wrap_i;
  input wire [BOUND_W-1:0] end_ahead_i;
  input wire [EVR_MINTIME_W-1:0] min_on_i;
  input wire [EVR_MINTIME_W-1:0] min_off_i;
  input wire [EVR_DUTY_W-1:0] duty_i;
  input wire [EVR_DUTY_W-1:0] duty_next_i;
  input wire [EVR_DUTY_W-1:0] dmax_i;
  input wire [SHARE_W-1:0] share_i;
  input wire [RECIP_W-1:0] recip_i;
  input wire boost_i;
  input wire cancel_i;
  input wire [EVR_COARSE_W-1:0] offset_i;
  input wire mask_i;
  input wire installed_i;
  input wire fault_i;
  input wire switch_i;
  input wire kill_i;
  input wire kill_next_i;
  input wire fault_next_i;
  input wire installed_next_i;
  input wire lowside_i;
  input wire bal_end_i;
  input wire bal_off_i;
  input wire allon_i;
  input wire alloff_i;
  output wire pwm_o;
  output wire pwm_en_o;
  output wire [EVR_FINE_W-1:0] fine_o;

  reg [EVR_COARSE_W-1:0] offset_in_q;
  reg [EVR_COARSE_W-1:0] offset_in_live_q;
  reg [EVR_COARSE_W-1:0] offset_q;
  reg [EVR_COARSE_W-1:0] offset_live_q;
  reg [EVR_COARSE_W-1:0] offset_in_wrap_q;
  reg [EVR_COARSE_W-1:0] offset_wrap_q;
  reg active_q;
  reg pending_q;
  reg pwm_q;
  reg stopping_q;
  reg last_q;
  reg enable_q;
  reg [HIGH_W-1:0] high_count_q;
  reg [LOW_W-1:0] low_count_q;
  reg [EVR_FINE_W-1:0] fine_q;
  reg [EVR_DITHER_W-1:0] dither_acc_q;
  reg dither_carry_q;
  reg held_off_q;
  reg fired_pulse_q;
  reg began_q;
  reg boost_wait_q;
  reg boost_q;
  reg signed [SHIFT_W-1:0] shift_q;
  reg signed [FRACTION_W-1:0] fraction_q;
  reg [SHARE_W-1:0] share_q;
  reg signed [STRETCH_W-1:0] stretch_q;
  reg [STEPS_W-1:0] raised_q;
  reg [1:0] stage_q;
  reg [2:0] started_q;

  function [EVR_COARSE_W-1:0] live;
    input [EVR_COARSE_W-1:0] offset;
    input [EVR_COARSE_W-1:0] period;
    input [EVR_COARSE_W-1:0] period_last;
    begin
      live = (offset >= period) ? period_last : offset;
    end
  endfunction

  wire idle;
  wire [EVR_COARSE_W-1:0] offset_now;
  wire [EVR_COARSE_W-1:0] offset_wrap_now;
  wire began;
  wire start;
  wire ahead;
  wire signed [BOUND_W-1:0] fit_wrap;
  wire signed [BOUND_W-1:0] fit_ahead;
  wire signed [BOUND_W-1:0] end_wrap;
  wire signed [BOUND_W-1:0] end_ahead;
  wire signed [BOUND_W-1:0] new_wide;
  wire signed [BOUND_W-1:0] now_wide;
  wire signed [BOUND_W-1:0] wrap_wide;
  wire window_ok;
  wire at_limit;
  wire [EVR_DITHER_W:0] dither_sum;
  wire carry;
  wire boost_wait;
  wire boost;
  wire signed [SHIFT_W-1:0] shift;
  // the fraction bits of the span and the stretch product are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SPAN_W-1:0] span;
  wire signed [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RAISED_W-1:0] raised_sum;
  wire [EVR_DUTY_W-1:0] raised_cap;
  // the dither bits of the raised word are never read, because the carry comes from the duty word
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EVR_DUTY_W-1:0] raised_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STEPS_W-1:0] plain_steps;
  wire [STEPS_W-1:0] raised_steps;
  wire [STEPS_W-1:0] on_steps;
  wire [EVR_COARSE_W-1:0] on_coarse;
  wire [EVR_FINE_W-1:0] on_fine;
  wire carry_over;
  wire [HIGH_W-1:0] coarse_wide;
  wire [HIGH_W-1:0] coarse_up;
  wire reached;
  wire exact;
  wire [EVR_FINE_W-1:0] fine_on;
  wire duty_ok;
  wire [HIGH_W-1:0] high_next;
  wire min_on_met;
  wire end_request;
  wire end_exact;
  wire last_next;
  wire [EVR_FINE_W-1:0] end_fine;
  wire stop_hard;
  wire stop_next;
  wire go;
  wire held_off;
  wire fired;
  wire stopping;
  wire cut;
  wire run;
  wire rise_request;
  wire low_ready;
  wire rise;
  wire pwm_next;
  wire pending_next;
  wire active_next;
  wire enable_next;
  wire [LOW_W-1:0] low_need;
  wire [LOW_W-1:0] low_count_next;
  wire began_next;
  wire [EVR_COARSE_W-1:0] offset_next;

  // offsets
  // the offset input is registered, and both offsets are held beside their value against
  // the period of each clock, formed a clock ahead, so no period compare sits in the start path
  // an offset at or above the period acts as P - 1, so a period that shrinks under a held
  // offset still gives the channel one period of at least the new P
  // a period that ends in the next counter cycle ends under the P that the counter takes at the
  // wrap, so its bounds use a second pair, clipped against the registered period field instead
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_in_q <= {EVR_COARSE_W{1'b0}};
      offset_in_live_q <= {EVR_COARSE_W{1'b0}};
      offset_in_wrap_q <= {EVR_COARSE_W{1'b0}};
      offset_q <= {EVR_COARSE_W{1'b0}};
      offset_live_q <= {EVR_COARSE_W{1'b0}};
      offset_wrap_q <= {EVR_COARSE_W{1'b0}};
    end else begin
      offset_in_q <= offset_i;
      offset_in_live_q <= live(offset_i, period_coming_i, period_coming_last_i);
      offset_in_wrap_q <= live(offset_i, period_next_i, period_next_last_i);
      offset_q <= offset_next;
      offset_live_q <= live(offset_next, period_coming_i, period_coming_last_i);
      offset_wrap_q <= live(offset_next, period_next_i, period_next_last_i);
    end
  end

  // with the enable low there is no pulse or period to cut short, so an idle channel follows
  // the offset input every clock and its first period after activation starts at that offset
  assign idle = ~enable_q;
  assign offset_now = idle ? offset_in_live_q : offset_live_q;
  assign offset_wrap_now = idle ? offset_in_wrap_q : offset_wrap_q;
  assign offset_next = (start | idle) ? offset_in_q : offset_q;

  // one period start per counter cycle once the channel runs
  // an offset taken at the start may lie ahead in the same cycle, and matching it there again
  // would give a runt and a second pulse, so the moved period starts in the next cycle
  assign began = began_q & (count_i != {EVR_COARSE_W{1'b0}});
  assign start = counting_i & (count_i == offset_now) & ~began;

  // the start settles late, so it only picks among the bound compares
  assign ahead = (offset_now > count_i) & ~began;
  assign new_wide = $signed({2'b00, offset_in_wrap_q});
  assign now_wide = $signed({2'b00, offset_now});
  assign wrap_wide = $signed({2'b00, offset_wrap_now});
  assign fit_wrap = fit_wrap_i;
  assign fit_ahead = fit_ahead_i;
  assign end_wrap = end_wrap_i;
  assign end_ahead = end_ahead_i;
  assign window_ok = start ? (new_wide >= fit_wrap) :
      ahead ? (now_wide >= fit_ahead) : (wrap_wide >= fit_wrap);
  assign at_limit = start ? (new_wide <= end_wrap) :
      ahead ? (now_wide <= end_ahead) : (wrap_wide <= end_wrap);

  // dither
  assign dither_sum = {1'b0, dither_acc_q} + {1'b0, duty_i[EVR_DITHER_W-1:0]};
  assign carry = start ? dither_sum[EVR_DITHER_W] : dither_carry_q;

  // raised period after a drop in the phase count
  // offset change, stretch fraction and stretch take a clock each and the raised word one more,
  // and the raise counts from the fourth clock after the period start, so no multiply sits in
  // the trailing-edge path
  // the share is added to the stretch only in the raised word, to keep it out of the product
  assign boost_wait = (boost_i | boost_wait_q) & ~cancel_i;
  assign boost = boost_q & ~start & ~(|started_q) & ~cancel_i;
  assign shift = $signed({2'b00, offset_in_live_q}) - $signed({2'b00, offset_live_q});
  assign span = shift_q * $signed({1'b0, recip_i});
  assign product = $signed({1'b0, duty_i[EVR_DUTY_W-1:EVR_DITHER_W]}) * fraction_q;

  // raised word, at least 0 and at most the larger of the duty word and DMAX
  assign raised_sum = $signed(
      {{(RAISED_W - EVR_DUTY_W) {1'b0}}, duty_next_i}
  ) + $signed(
      {{(RAISED_W - SHARE_W - EVR_DITHER_W) {1'b0}}, share_q, {EVR_DITHER_W{1'b0}}}
  ) + $signed(
      {stretch_q[STRETCH_W-1], stretch_q, {EVR_DITHER_W{1'b0}}}
  );
  assign raised_cap = (duty_next_i > dmax_i) ? duty_next_i : dmax_i;
  assign raised_next = raised_sum[RAISED_W-1] ? {EVR_DUTY_W{1'b0}} : (raised_sum > $signed(
      {{(RAISED_W - EVR_DUTY_W) {1'b0}}, raised_cap}
  )) ? raised_cap : raised_sum[EVR_DUTY_W-1:0];

  // on-time, with the dither carry taken from the coarse compare rather than through an adder
  assign plain_steps = duty_i[EVR_DUTY_W-1:EVR_DITHER_W];
  assign raised_steps = raised_q;
  assign on_steps = boost ? raised_steps : plain_steps;
  assign on_coarse = on_steps[STEPS_W-1:EVR_FINE_W];
  assign on_fine = on_steps[EVR_FINE_W-1:0];
  assign carry_over = carry & (&on_fine);
  assign coarse_wide = {1'b0, on_coarse};
  assign coarse_up = coarse_wide + 1'b1;
  assign reached = carry_over ? (high_next >= coarse_up) : (high_next >= coarse_wide);
  assign exact = carry_over ? (high_next == coarse_up) : (high_next == coarse_wide);
  assign fine_on = on_fine + {{(EVR_FINE_W - 1) {1'b0}}, carry};
  assign duty_ok = duty_i >= {{DUTY_PAD_W{1'b0}}, min_on_i, {COARSE_LSB{1'b0}}};

  // soft overrides end a pulse at min-on
  // a switch-off or tri-state is held for the rest of the pulse, the current limit only while high
  assign go = switch_i & ~bal_off_i & ~alloff_i;
  assign stopping = ~go | stopping_q;
  assign cut = stopping | bal_end_i;

  // transient all-on fires shed phases too, but not a channel that was stopped in this period
  assign held_off = ~go | stop_hard | (held_off_q & ~start);
  assign fired = allon_i & ~held_off & ~stopping_q;

  // trailing edge, decided one clock ahead so that fine_o is ready in the last high clock
  // a fired pulse ends only on the current limit, and once all-on is over it ends at min-on
  // the high count saturates, because a fired pulse can outlast it and must still meet min-on
  assign high_next = (high_count_q == HIGH_MAX) ? HIGH_MAX : high_count_q + 1'b1;
  assign min_on_met = high_next >= {{(HIGH_W - EVR_MINTIME_W) {1'b0}}, min_on_i};
  assign end_request = fired ? bal_end_i : (reached | at_limit | cut | fired_pulse_q);
  // a kill, phase fault or removed phase that the next edge latches makes the clock that edge
  // starts the last high clock, with fine code 0
  assign stop_next = kill_next_i | fault_next_i | ~installed_next_i;
  assign end_exact = exact & ~at_limit & ~cut & ~fired & ~fired_pulse_q & ~stop_next;
  assign last_next = stop_next | (min_on_met & end_request);
  assign end_fine = end_exact ? fine_on : {EVR_FINE_W{1'b0}};

  // leading edge
  assign stop_hard = kill_i | fault_i | ~installed_i;
  assign run = go & mask_i & ~stop_hard;
  assign rise_request = start ? run : (pending_q & go);
  // the delay cell stretches a pulse with a nonzero fine code into its first low clock, so the
  // next rise waits one clock more to keep MIN_OFF at the power stage
  assign low_need = {1'b0, min_off_i} + {{(LOW_W - 1) {1'b0}}, |fine_q};
  assign low_ready = low_count_q >= low_need;
  // a fired channel waits out its end flag as well, because a limited phase that kept
  // switching at MIN_ON and MIN_OFF would run on up to its phase OCP level
  assign rise = fired ? (low_ready & ~bal_end_i) : (rise_request & window_ok & low_ready & duty_ok);

  // next state
  // a stop that latches at this edge keeps a rise from starting, whatever its kind
  assign pwm_next = ~stop_hard & (pwm_q ? ~last_q : (rise & ~stop_next));
  // the low count is zero during a pulse, so a period that starts under it waits as well
  // a period start under all-on requests no rise of its own
  assign pending_next = ~stop_hard & ~fired & rise_request & window_ok & ~low_ready;
  assign active_next = ~stop_hard & (start ? run : (active_q & go));
  // a pulse that the kill ends keeps the stage enabled for one clock, as after any falling edge
  // and the same stop keeps an enable that was low from rising at this edge
  assign enable_next = kill_i ? (lowside_i | pwm_q) :
      (~stop_hard & (active_next | pwm_next | pwm_q | fired) & (enable_q | ~stop_next));
  assign low_count_next = pwm_next ? {LOW_W{1'b0}} :
      pwm_q ? {{(LOW_W - 1) {1'b0}}, 1'b1} :
      (low_count_q == LOW_MAX) ? LOW_MAX : low_count_q + 1'b1;
  assign began_next = (start & (enable_q | run)) | began;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_q <= 1'b0;
      stopping_q <= 1'b0;
      last_q <= 1'b0;
      high_count_q <= {HIGH_W{1'b0}};
      low_count_q <= LOW_MAX;
      fine_q <= {EVR_FINE_W{1'b0}};
      pending_q <= 1'b0;
      active_q <= 1'b0;
      enable_q <= 1'b0;
      held_off_q <= 1'b0;
      fired_pulse_q <= 1'b0;
      began_q <= 1'b0;
    end else begin
      pwm_q <= pwm_next;
      stopping_q <= pwm_next & stopping;
      last_q <= pwm_next & last_next;
      high_count_q <= pwm_next ? high_next : {HIGH_W{1'b0}};
      low_count_q <= low_count_next;
      if (pwm_next & last_next) begin
        fine_q <= end_fine;
      end
      pending_q <= pending_next;
      active_q <= active_next;
      enable_q <= enable_next;
      held_off_q <= held_off;
      fired_pulse_q <= pwm_next & (fired | fired_pulse_q);
      began_q <= began_next;
    end
  end

  // per-period state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dither_acc_q   <= {EVR_DITHER_W{1'b0}};
      dither_carry_q <= 1'b0;
    end else if (start) begin
      dither_acc_q   <= dither_sum[EVR_DITHER_W-1:0];
      dither_carry_q <= dither_sum[EVR_DITHER_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boost_wait_q <= 1'b0;
      boost_q <= 1'b0;
      shift_q <= {SHIFT_W{1'b0}};
      fraction_q <= {FRACTION_W{1'b0}};
      share_q <= {SHARE_W{1'b0}};
      stretch_q <= {STRETCH_W{1'b0}};
      raised_q <= {STEPS_W{1'b0}};
      stage_q <= 2'b00;
      started_q <= 3'b000;
    end else begin
      boost_wait_q <= boost_wait & ~start;
      boost_q <= start ? boost_wait : (boost_q & ~cancel_i);
      stage_q <= {stage_q[0], boost_i};
      started_q <= {started_q[1:0], start};
      if (boost_i) begin
        shift_q <= shift;
      end
      if (stage_q[0]) begin
        fraction_q <= span[STRETCH_FRAC+FRACTION_W-1:STRETCH_FRAC];
      end
      if (stage_q[1]) begin
        share_q   <= share_i;
        stretch_q <= product[PRODUCT_W-1:STRETCH_FRAC];
      end
      raised_q <= raised_next[EVR_DUTY_W-1:EVR_DITHER_W];
    end
  end

  assign pwm_o = pwm_q;
  assign pwm_en_o = enable_q;
  assign fine_o = fine_q;

endmodule
