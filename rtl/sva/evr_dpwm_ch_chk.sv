module evr_dpwm_ch_chk #(
    parameter integer MINTIME_W = 8,
    parameter integer COARSE_W  = 9,
    parameter integer DUTY_W    = 16
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 start,
    input wire                 run,
    input wire [ COARSE_W-1:0] count_i,
    input wire                 pwm_o,
    input wire                 pwm_en_o,
    input wire                 kill_i,
    input wire                 kill_next_i,
    input wire                 fault_next_i,
    input wire                 installed_next_i,
    input wire                 lowside_i,
    input wire                 fault_i,
    input wire                 installed_i,
    input wire                 switch_i,
    input wire                 bal_end_i,
    input wire                 bal_off_i,
    input wire                 allon_i,
    input wire                 alloff_i,
    input wire [MINTIME_W-1:0] min_on_i,
    input wire [MINTIME_W-1:0] min_off_i,
    input wire                 boost_i,
    input wire                 cancel_i,
    input wire                 boost,
    input wire [   DUTY_W-1:0] duty_i,
    input wire [   DUTY_W-1:0] dmax_i,
    input wire [   DUTY_W-3:0] on_steps,
    input wire [          4:0] fine_o
);

  localparam integer HIGH_W = MINTIME_W + 2;
  localparam integer LOW_W = MINTIME_W + 1;
  localparam logic [LOW_W-1:0] LOW_MAX = '1;
  localparam logic [HIGH_W-1:0] HIGH_MAX = '1;

  logic [HIGH_W-1:0] high_run_q;
  logic [ LOW_W-1:0] low_run_q;
  logic              pwm_prev_q;
  logic              stop_seen_q;
  logic              rise_seen_q;
  logic              stop_prev_q;
  logic [HIGH_W-1:0] min_on_prev_q;
  logic [HIGH_W-1:0] min_on_prev2_q;
  logic [ LOW_W-1:0] min_off_prev_q;
  logic              rose;
  logic              fell_normally;
  logic              phase_off;
  logic              soft_off;
  logic              cut;
  logic              cut_due;
  logic              hard;
  logic              hard_next;
  logic              enable_prev_q;
  logic              kill_enable;
  logic              held_q;
  logic              held;
  logic              fired;
  logic              fired_prev_q;
  logic              end_prev_q;
  logic              allon_prev_q;
  logic              enabled_start_q;
  logic              drop_seen_q;
  logic              raised_q;
  logic [       2:0] start_prev_q;
  logic [DUTY_W-1:0] dmax_prev_q;
  logic [       4:0] fine_prev_q;
  logic [DUTY_W-1:0] cap;
  logic [       2:0] stops;
  logic [       2:0] stops_next;

  // own run lengths up to the previous clock, and the limits that were applied
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_run_q      <= '0;
      low_run_q       <= LOW_MAX;
      pwm_prev_q      <= 1'b0;
      stop_seen_q     <= 1'b0;
      rise_seen_q     <= 1'b0;
      stop_prev_q     <= 1'b0;
      enable_prev_q   <= 1'b0;
      min_on_prev_q   <= '0;
      min_on_prev2_q  <= '0;
      min_off_prev_q  <= '0;
      held_q          <= 1'b0;
      fired_prev_q    <= 1'b0;
      end_prev_q      <= 1'b0;
      allon_prev_q    <= 1'b0;
      enabled_start_q <= 1'b0;
      drop_seen_q     <= 1'b0;
      raised_q        <= 1'b0;
      start_prev_q    <= 3'b000;
      dmax_prev_q     <= '0;
      fine_prev_q     <= '0;
    end else begin
      high_run_q      <= pwm_o ? ((high_run_q == HIGH_MAX) ? HIGH_MAX : high_run_q + 1'b1) : '0;
      low_run_q       <= pwm_o ? '0 : (low_run_q == LOW_MAX) ? LOW_MAX : low_run_q + 1'b1;
      pwm_prev_q      <= pwm_o;
      stop_seen_q     <= pwm_o & (stop_seen_q | soft_off);
      rise_seen_q     <= start ? 1'b0 : (rise_seen_q | rose);
      stop_prev_q     <= kill_i | fault_i | ~installed_i;
      enable_prev_q   <= pwm_en_o;
      min_on_prev_q   <= HIGH_W'(min_on_i);
      min_on_prev2_q  <= min_on_prev_q;
      min_off_prev_q  <= LOW_W'(min_off_i);
      held_q          <= held;
      fired_prev_q    <= fired;
      end_prev_q      <= bal_end_i;
      allon_prev_q    <= allon_i;
      enabled_start_q <= (start & (pwm_en_o | run)) | (enabled_start_q & (count_i != '0));
      drop_seen_q     <= (drop_seen_q | boost_i) & ~start & ~cancel_i;
      raised_q        <= (start ? (drop_seen_q | boost_i) : raised_q) & ~cancel_i;
      start_prev_q    <= {start_prev_q[1:0], start};
      dmax_prev_q     <= dmax_i;
      fine_prev_q     <= fine_o;
    end
  end

  assign rose = pwm_o & ~pwm_prev_q;
  assign fell_normally = ~pwm_o & pwm_prev_q & ~stop_prev_q;
  assign phase_off = (fault_i | ~installed_i) & ~kill_i;
  assign soft_off = ~switch_i | bal_off_i | alloff_i;
  assign cut = soft_off | stop_seen_q | bal_end_i;
  assign cut_due = cut & pwm_o & ({1'b0, high_run_q} + (HIGH_W + 1)'(2) >= (HIGH_W + 1)'(min_on_i));

  // all-on fires a channel that nothing has stopped since its last period start
  assign hard = kill_i | fault_i | ~installed_i;
  assign held = soft_off | hard | (held_q & ~start);
  assign fired = allon_i & ~held & ~stop_seen_q;

  // minimum on-time unless a kill or a phase fault ended the pulse
  a_min_on :
  assert property (@(posedge clk) disable iff (!rst_n) fell_normally |-> high_run_q >= min_on_prev2_q);

  // minimum off-time before every rising edge
  a_min_off :
  assert property (@(posedge clk) disable iff (!rst_n) rose |-> low_run_q >= min_off_prev_q);

  // and one clock more after a falling edge that the delay cell stretches
  a_min_off_fine :
  assert property (@(posedge clk) disable iff (!rst_n)
      rose && fine_prev_q != '0 |-> low_run_q > min_off_prev_q);

  // one rising edge per channel period, except for the pulses that all-on fires
  a_one_rise :
  assert property (@(posedge clk) disable iff (!rst_n) rose && !allon_prev_q |-> !rise_seen_q);

  // an enabled channel, or one that becomes active, starts one period per counter cycle,
  // whatever its offset did
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) start && count_i != '0 |-> !enabled_start_q);

  // the drop share raises only the first period that starts after a drop, not in its first
  // four clocks, and not in or past the clock of a rise of the count
  a_share_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      boost |-> raised_q && !cancel_i && !start && start_prev_q == 3'b000);
  a_share_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      raised_q && !cancel_i && !start && start_prev_q == 3'b000 |-> boost);

  // a raised on-time stays within the larger of the duty word and DMAX
  assign cap = (duty_i > dmax_prev_q) ? duty_i : dmax_prev_q;
  a_share_dmax :
  assert property (@(posedge clk) disable iff (!rst_n) boost |-> on_steps <= cap[DUTY_W-1:2]);

  // no high side without the power stage enabled
  a_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) pwm_o |-> pwm_en_o);

  // fault kill, with the stage enabled one clock more after a pulse that the kill ended
  assign kill_enable = lowside_i | pwm_o;
  a_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_i |=> !pwm_o);
  a_kill_enable :
  assert property (@(posedge clk) disable iff (!rst_n) kill_i |=> pwm_en_o == $past(kill_enable));

  // the next-edge values of the hard stops, and fine code 0 in a pulse's last high clock that
  // they make
  assign stops = {kill_i, fault_i, installed_i};
  assign stops_next = {kill_next_i, fault_next_i, installed_next_i};
  a_hard_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> stops == $past(stops_next));
  a_hard_end_fine :
  assert property (@(posedge clk) disable iff (!rst_n) pwm_o && hard |-> fine_o == '0);

  // a stop that latches at an edge keeps every kind of rise from starting at it, and keeps an
  // enable that was low from rising at it; from the next edge the override list rules
  assign hard_next = kill_next_i | fault_next_i | ~installed_next_i;
  a_hard_no_rise :
  assert property (@(posedge clk) disable iff (!rst_n) rose |-> !hard);
  a_hard_no_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwm_en_o && !enable_prev_q && hard |-> stop_prev_q);
  a_hard_enable_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !hard && hard_next && pwm_o |=> pwm_en_o);

  // faulted or missing phase, all-on included
  a_phase_off :
  assert property (@(posedge clk) disable iff (!rst_n) phase_off |=> !pwm_o && !pwm_en_o);

  // switch-off and balance tri-state: no rise, and tri-state once the pulse is over
  a_soft_no_rise :
  assert property (@(posedge clk) disable iff (!rst_n) soft_off |=> !rose);
  a_soft_off :
  assert property (@(posedge clk) disable iff (!rst_n) soft_off && !pwm_o && !kill_i |=> !pwm_en_o);

  // a pulse cut by the limit, or after a switch-off or tri-state, whose min-on is met has its
  // last high clock next
  // a new rise in the second clock is allowed when the pulse had already ended
  a_cut_end :
  assert property (@(posedge clk) disable iff (!rst_n) cut_due |-> ##2 (!pwm_o || !pwm_prev_q));

  // all-on: a fired channel rises once MIN_OFF has passed (one clock more after a stretched
  // falling edge) and its end flag is low, holds its pulse until the current limit, and keeps
  // the stage enabled
  a_allon_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      fired && !pwm_o && !bal_end_i && !hard_next &&
      low_run_q + 1'b1 >= LOW_W'(min_off_i) + LOW_W'(fine_o != '0) |=> pwm_o);
  a_allon_limit_low :
  assert property (@(posedge clk) disable iff (!rst_n) fired && bal_end_i && !pwm_o |=> !pwm_o);
  a_allon_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fired_prev_q && !end_prev_q && fired && pwm_o |=> pwm_o);
  a_allon_enable :
  assert property (@(posedge clk) disable iff (!rst_n) fired && (pwm_en_o || !hard_next) |=> pwm_en_o);

endmodule

bind evr_dpwm_ch evr_dpwm_ch_chk #(
    .MINTIME_W(EVR_MINTIME_W),
    .COARSE_W (EVR_COARSE_W),
    .DUTY_W   (EVR_DUTY_W)
) u_ch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .run(run),
    .count_i(count_i),
    .pwm_o(pwm_o),
    .pwm_en_o(pwm_en_o),
    .kill_i(kill_i),
    .kill_next_i(kill_next_i),
    .fault_next_i(fault_next_i),
    .installed_next_i(installed_next_i),
    .lowside_i(lowside_i),
    .fault_i(fault_i),
    .installed_i(installed_i),
    .switch_i(switch_i),
    .bal_end_i(bal_end_i),
    .bal_off_i(bal_off_i),
    .allon_i(allon_i),
    .alloff_i(alloff_i),
    .min_on_i(min_on_i),
    .min_off_i(min_off_i),
    .boost_i(boost_i),
    .cancel_i(cancel_i),
    .boost(boost),
    .duty_i(duty_i),
    .dmax_i(dmax_i),
    .on_steps(on_steps),
    .fine_o(fine_o)
);
