module evr_rpr_chk (
    input wire               clk,
    input wire               rst_n,
    input wire               upd_i,
    input wire               vld_s5_i,
    input wire               pid_vld_s6_i,
    input wire               regs_commit_i,
    input wire               cfg_rpr_en_i,
    input wire signed [17:0] bound_lo,
    input wire signed [17:0] bound_up,
    input wire               inverted,
    input wire               wide,
    input wire               state_bad,
    input wire               copies_differ_i,
    input wire               lock,
    input wire        [15:0] rpr_duty_s7_o,
    input wire               rpr_vld_s7_o,
    input wire               rpr_rollback_o,
    input wire               rpr_lock_o,
    input wire               rpr_violation_o,
    input wire               rpr_reject_o,
    input wire               rpr_rollback_evt_o,
    input wire               rpr_lock_evt_o,
    input wire               rpr_stop_o,
    input wire               anchor_main_o,
    input wire               anchor_copy_lo_o,
    input wire               anchor_copy_up_o,
    input wire               pid_state_err_i,
    input wire               repair_pending,
    input wire               repair_take,
    input wire               repair_direct
);

  // values of the clock before, reset so that a reset without a clock edge
  // leaves no history from before it
  reg history;
  reg vld_s6_q;
  reg vld_s5_q;
  reg en_q;
  reg rollback_q;
  reg lock_q;
  reg signed [17:0] bound_lo_q;
  reg signed [17:0] bound_up_q;
  reg repair_vote_q;
  reg repair_direct_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= 1'b0;
      vld_s6_q <= 1'b0;
      vld_s5_q <= 1'b0;
      en_q <= 1'b0;
      rollback_q <= 1'b0;
      lock_q <= 1'b0;
      bound_lo_q <= 18'sd0;
      bound_up_q <= 18'sd0;
      repair_vote_q <= 1'b0;
      repair_direct_q <= 1'b0;
    end else begin
      history <= 1'b1;
      vld_s6_q <= pid_vld_s6_i;
      vld_s5_q <= vld_s5_i;
      en_q <= cfg_rpr_en_i;
      rollback_q <= rpr_rollback_o;
      lock_q <= rpr_lock_o;
      bound_lo_q <= bound_lo;
      bound_up_q <= bound_up;
      repair_vote_q <= repair_take;
      repair_direct_q <= repair_direct;
    end
  end

  wire accepted = history && en_q && !inverted && !wide && !copies_differ_i;
  wire rollback_rose = history && rpr_rollback_o && !rollback_q;
  wire lock_rose = history && rpr_lock_o && !lock_q;
  wire lock_fell = history && !rpr_lock_o && lock_q;
  wire bounds_held = bound_lo == bound_lo_q && bound_up == bound_up_q;

  wire signed [17:0] voted = {2'b00, rpr_duty_s7_o};
  // a repair requested after the vote raises its event outside the vote
  wire [6:0] pulses = {
    rpr_violation_o,
    rpr_reject_o,
    rpr_rollback_evt_o && !repair_direct_q,
    rpr_lock_evt_o,
    rpr_stop_o,
    anchor_main_o,
    anchor_copy_lo_o | anchor_copy_up_o
  };

  // vote strobe, one clock after the main command
  a_vld_follows :
  assert property (@(posedge clk) disable iff (!rst_n) pid_vld_s6_i |=> rpr_vld_s7_o);
  a_vld_only_after_main :
  assert property (@(posedge clk) disable iff (!rst_n) (history && rpr_vld_s7_o) |-> vld_s6_q);
  a_pulses_with_vld :
  assert property (@(posedge clk) disable iff (!rst_n) !rpr_vld_s7_o |-> pulses == 7'd0);

  // the voter never passes a command outside an accepted pair
  a_vote_in_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpr_vld_s7_o && accepted) |-> (voted >= bound_lo && voted <= bound_up));

  // a held command with the main state outside the channel pairs is a
  // violation outside lock
  a_held_state_violation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pid_vld_s6_i && cfg_rpr_en_i && !lock && state_bad && !inverted && !wide && !copies_differ_i)
      |=> rpr_violation_o);

  // a pair whose channel copies differ is rejected, whatever its bounds
  a_copies_differ_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pid_vld_s6_i && cfg_rpr_en_i && copies_differ_i) |=> rpr_reject_o);

  // bounds move only at edge 6
  a_bounds_at_edge6 :
  assert property (@(posedge clk) disable iff (!rst_n) (history && !vld_s5_q) |-> bounds_held);

  // rollback only on the third violation in a row
  reg [1:0] violation_run;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      violation_run <= 2'd0;
    end else if (rpr_vld_s7_o) begin
      if (!rpr_violation_o || rpr_rollback_evt_o || rpr_lock_evt_o) begin
        violation_run <= 2'd0;
      end else if (violation_run != 2'd3) begin
        violation_run <= violation_run + 2'd1;
      end
    end else if (regs_commit_i && lock) begin
      violation_run <= 2'd0;
    end
  end

  a_rollback_after_three :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpr_rollback_evt_o && !repair_vote_q && !repair_direct_q) |->
      (rpr_violation_o && violation_run == 2'd2));

  // a state-error pulse leaves a request or a pending repair, unless lock,
  // a disabled voter or a request already set answers it
  a_repair_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pid_state_err_i && cfg_rpr_en_i && !lock && !rpr_rollback_o && !pid_vld_s6_i) |=>
      (rpr_rollback_o || repair_pending));

  // a repair after the vote sets the request in the clock of its event
  a_repair_direct_request :
  assert property (@(posedge clk) disable iff (!rst_n) repair_direct_q |-> rollback_rose && rpr_rollback_evt_o);

  // a request comes from a rollback or from the exit from lock
  reg exit_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_seen <= 1'b0;
    end else if (regs_commit_i && lock) begin
      exit_seen <= 1'b1;
    end else if (rpr_vld_s7_o && !rpr_reject_o) begin
      exit_seen <= 1'b0;
    end
  end

  a_rollback_request_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      rollback_rose |-> (rpr_rollback_evt_o || exit_seen));
  a_rollback_without_anchor :
  assert property (@(posedge clk) disable iff (!rst_n)
      rollback_rose |-> !(anchor_main_o || anchor_copy_lo_o || anchor_copy_up_o));
  a_rollback_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpr_rollback_o && !upd_i) |=> rpr_rollback_o);

  // lock and its faults
  a_lock_rises_by_vote :
  assert property (@(posedge clk) disable iff (!rst_n) lock_rose |-> rpr_lock_evt_o);
  a_lock_falls_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) lock_fell |-> (regs_commit_i || !en_q));
  a_stop_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) rpr_stop_o |-> (rpr_reject_o && rpr_lock_o));
  a_no_main_anchor_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      (history && anchor_main_o && en_q) |-> !rpr_lock_o);
  wire [2:0] anchors = {anchor_main_o, anchor_copy_lo_o, anchor_copy_up_o};

  a_one_anchor :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(anchors));

endmodule

bind evr_rpr_vote evr_rpr_chk u_rpr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_i(upd_i),
    .vld_s5_i(vld_s5_i),
    .pid_vld_s6_i(pid_vld_s6_i),
    .regs_commit_i(regs_commit_i),
    .cfg_rpr_en_i(cfg_rpr_en_i),
    .bound_lo(bound_lo),
    .bound_up(bound_up),
    .inverted(inverted),
    .wide(wide),
    .state_bad(state_bad),
    .copies_differ_i(copies_differ_i),
    .lock(lock),
    .rpr_duty_s7_o(rpr_duty_s7_o),
    .rpr_vld_s7_o(rpr_vld_s7_o),
    .rpr_rollback_o(rpr_rollback_o),
    .rpr_lock_o(rpr_lock_o),
    .rpr_violation_o(rpr_violation_o),
    .rpr_reject_o(rpr_reject_o),
    .rpr_rollback_evt_o(rpr_rollback_evt_o),
    .rpr_lock_evt_o(rpr_lock_evt_o),
    .rpr_stop_o(rpr_stop_o),
    .anchor_main_o(anchor_main_o),
    .anchor_copy_lo_o(anchor_copy_lo_o),
    .anchor_copy_up_o(anchor_copy_up_o),
    .pid_state_err_i(pid_state_err_i),
    .repair_pending(repair_pending),
    .repair_take(repair_take),
    .repair_direct(repair_direct)
);
