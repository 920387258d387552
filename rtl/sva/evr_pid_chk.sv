module evr_pid_chk (
    input wire               clk,
    input wire               rst_n,
    input wire               upd_i,
    input wire               upd_s0_i,
    input wire               vld_s2,
    input wire               vld_s3,
    input wire               vld_s5,
    input wire signed [37:0] dpart_hi_s2,
    input wire signed [17:0] dpart_lo_s2,
    input wire               dstate_fits,
    input wire        [17:0] cfg_kp_i,
    input wire        [17:0] cfg_ki_i,
    input wire        [17:0] cfg_kd_i,
    input wire        [17:0] cfg_alpha_i,
    input wire        [17:0] cfg_kaw_i,
    input wire        [17:0] cfg_imax_i,
    input wire        [17:0] cfg_imin_i,
    input wire        [15:0] cfg_umax_i,
    input wire        [15:0] cfg_umin_i,
    input wire        [17:0] cfg_integ_start_i,
    input wire        [ 9:0] cfg_vin_nom_i,
    input wire               cfg_ff_en_i,
    input wire        [15:0] cfg_dmin_i,
    input wire        [15:0] cfg_dmax_i,
    input wire        [15:0] pid_duty_s6_o,
    input wire               pid_vld_s6_o,
    input wire               pid_state_err_o,
    input wire        [35:0] pid_integ_o,
    input wire        [33:0] pid_dstate_o,
    input wire               run_s0,
    input wire               vld_s4,
    input wire               tre_active_i,
    input wire               tre_handback_i,
    input wire        [35:0] tre_preset_i,
    input wire               rpr_rollback_i,
    input wire        [35:0] rpr_rollback_integ_i,
    input wire        [33:0] rpr_rollback_dstate_i,
    input wire        [ 8:0] rpr_rollback_err_i,
    input wire               run_i,
    input wire               regs_recompute_i,
    input wire        [17:0] cfg_next_kp_i,
    input wire        [17:0] cfg_next_imax_i,
    input wire        [17:0] cfg_next_imin_i,
    input wire        [31:0] vc,
    input wire        [ 8:0] err_prev,
    input wire        [35:0] integ_base,
    input wire        [35:0] recompute
);

  // edges 0 come 9 to 23 clocks apart (Update spacing)
  localparam integer UPD_GAP = 9;
  localparam integer DUTY_EDGE = 6;

  wire signed [17:0] imax = cfg_imax_i;
  wire signed [17:0] imin = cfg_imin_i;
  wire signed [35:0] integ = pid_integ_o;
  wire signed [35:0] integ_max = {{2{imax[17]}}, imax, 16'd0};
  wire signed [35:0] integ_min = {{2{imin[17]}}, imin, 16'd0};

  // update strobes
  a_upd_s0_follows :
  assert property (@(posedge clk) disable iff (!rst_n) upd_i |=> upd_s0_i);
  a_upd_s0_only_after_upd :
  assert property (@(posedge clk) disable iff (!rst_n) upd_s0_i |-> $past(upd_i));

  // updates at least the shortest spacing apart
  reg [3:0] since_upd;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_upd <= 4'(UPD_GAP - 1);
    end else if (upd_i) begin
      since_upd <= 4'd0;
    end else if (since_upd != 4'(UPD_GAP - 1)) begin
      since_upd <= since_upd + 4'd1;
    end
  end

  a_upd_gap :
  assert property (@(posedge clk) disable iff (!rst_n) upd_i |-> since_upd == 4'(UPD_GAP - 1));

  // applied settings move only at edge 0
  wire [218:0] cfg_all = {
    cfg_kp_i,
    cfg_ki_i,
    cfg_kd_i,
    cfg_alpha_i,
    cfg_kaw_i,
    cfg_imax_i,
    cfg_imin_i,
    cfg_umax_i,
    cfg_umin_i,
    cfg_integ_start_i,
    cfg_vin_nom_i,
    cfg_ff_en_i,
    cfg_dmin_i,
    cfg_dmax_i
  };

  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(upd_i) |-> $stable(cfg_all));

  // command strobe
  a_vld_after_upd :
  assert property (@(posedge clk) disable iff (!rst_n) upd_s0_i |-> ##DUTY_EDGE pid_vld_s6_o);
  a_vld_only_after_upd :
  assert property (@(posedge clk) disable iff (!rst_n) pid_vld_s6_o |-> $past(upd_s0_i, DUTY_EDGE));
  a_vld_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) pid_vld_s6_o |=> !pid_vld_s6_o);

  // a state error is reported only with the command strobe, so at most once
  // per update
  a_state_err_with_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) pid_state_err_o |-> pid_vld_s6_o);

  // benches that deposit upsets into the registers of the state check define
  // EVR_PID_DEPOSITS, because a deposit changes a register without a write and
  // the checks below compare register contents
`ifndef EVR_PID_DEPOSITS

  // the integrator is written at edge 3 only. The value after an edge is
  // compared at the falling edge with the one sampled at that edge, so that a
  // test may deposit into the register after a falling edge.
  reg history;
  reg written;
  reg [35:0] integ_sampled;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= 1'b0;
      written <= 1'b0;
      integ_sampled <= 36'd0;
    end else begin
      history <= 1'b1;
      written <= vld_s2;
      integ_sampled <= pid_integ_o;
    end
  end

  a_integ_written_at_edge3 :
  assert property (@(negedge clk) disable iff (!rst_n)
      (history && !written) |-> pid_integ_o == integ_sampled);

  // integrator stays inside its clamp
  a_integ_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vld_s3 && imin <= imax) |-> (integ >= integ_min && integ <= integ_max));
  a_integ_crossed_limits :
  assert property (@(posedge clk) disable iff (!rst_n) (vld_s3 && imin > imax) |-> integ == integ_max);

  // writer inputs sampled with the update strobe
  reg rollback_pending;
  reg [35:0] rollback_value;
  reg [33:0] rollback_dstate;
  reg [8:0] rollback_err;
  reg hold;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rollback_pending <= 1'b0;
      rollback_value <= 36'd0;
      rollback_dstate <= 34'd0;
      rollback_err <= 9'd0;
      hold <= 1'b0;
    end else if (upd_i) begin
      rollback_pending <= 1'b0;
      hold <= tre_active_i;
    end else if (rpr_rollback_i) begin
      rollback_pending <= 1'b1;
      rollback_value <= rpr_rollback_integ_i;
      rollback_dstate <= rpr_rollback_dstate_i;
      rollback_err <= rpr_rollback_err_i;
    end
  end

  wire rollback_take = rpr_rollback_i || rollback_pending;
  wire [35:0] rollback_now = rpr_rollback_i ? rpr_rollback_integ_i : rollback_value;
  wire [35:0] base_expected = rollback_take ? rollback_now : tre_handback_i ? tre_preset_i :
      regs_recompute_i ? recompute : pid_integ_o;

  // a rollback that the start value does not drop replaces D and e[n-1]
  wire [33:0] rollback_dstate_now = rpr_rollback_i ? rpr_rollback_dstate_i : rollback_dstate;
  wire [8:0] rollback_err_now = rpr_rollback_i ? rpr_rollback_err_i : rollback_err;
  a_rollback_restores :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && run_i && rollback_take) |=>
      (pid_dstate_o == $past(
      rollback_dstate_now
  ) && err_prev == $past(
      rollback_err_now
  )));

  // the first writer that applies supplies the base
  a_writer_priority :
  assert property (@(posedge clk) disable iff (!rst_n) upd_i |=> integ_base == $past(
      base_expected
  ));

  // the start value outranks every writer and the hold
  wire signed [17:0] istart = cfg_integ_start_i;
  wire signed [17:0] istart_clamped = (istart > imax || imin > imax) ? imax : (istart < imin) ? imin : istart;
  a_start_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vld_s3 && !run_s0) |-> (integ == {{2{istart_clamped[17]}}, istart_clamped, 16'd0} && pid_dstate_o == 34'd0));

  // a held update takes the base clamped, with no Ki or Kaw term, and keeps D
  wire signed [35:0] base = integ_base;
  wire signed [35:0] base_clamped = (base > integ_max || imin > imax) ? integ_max :
      (base < integ_min) ? integ_min : base;
  a_hold_integ :
  assert property (@(posedge clk) disable iff (!rst_n) (vld_s3 && run_s0 && hold) |-> integ == base_clamped);
  a_hold_dstate :
  assert property (@(posedge clk) disable iff (!rst_n) (vld_s2 && run_s0 && hold) |=> $stable(
      pid_dstate_o
  ));

  // recompute against its equation, from the operands of edges 5 to 7
  reg signed [37:0] diff_held;
  reg signed [26:0] kpe_held;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_held <= 38'sd0;
      kpe_held  <= 27'sd0;
    end else if (vld_s4) begin
      diff_held <= $signed({6'd0, vc});
      kpe_held  <= $signed(cfg_next_kp_i) * $signed(err_prev);
    end
  end

  wire signed [17:0] next_imax = cfg_next_imax_i;
  wire signed [17:0] next_imin = cfg_next_imin_i;
  wire signed [37:0] r_free = diff_held - (38'(kpe_held) <<< 10);
  wire signed [37:0] r_max = 38'(next_imax) <<< 16;
  wire signed [37:0] r_min = 38'(next_imin) <<< 16;
  wire signed [37:0] r_expected = (r_free > r_max || next_imin > next_imax) ? r_max :
      (r_free < r_min) ? r_min : r_free;

  // the announced limits are read before edges 6 and 7, so the check needs
  // them held over both clocks as the interface requires
  a_recompute_value :
  assert property (@(posedge clk) disable iff (!rst_n) (pid_vld_s6_o && $stable(
      cfg_next_imax_i
  ) && $stable(
      cfg_next_imin_i
  )) |=> 38'($signed(
      recompute
  )) == $past(
      r_expected
  ));

  // the early saturation select of the derivative agrees with its full sum
  wire signed [38:0] dstate_full = 39'(dpart_hi_s2) + 39'(dpart_lo_s2);
  wire dstate_full_fits = dstate_full >= -(39'sd1 <<< 33) && dstate_full < (39'sd1 <<< 33);

  a_dstate_fits :
  assert property (@(posedge clk) disable iff (!rst_n) vld_s2 |-> dstate_fits == dstate_full_fits);

  // duty stays inside its clamp
  a_duty_written_at_edge6 :
  assert property (@(posedge clk) disable iff (!rst_n) !vld_s5 |=> $stable(pid_duty_s6_o));
  a_duty_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pid_vld_s6_o && cfg_dmin_i <= cfg_dmax_i) |->
      (pid_duty_s6_o >= cfg_dmin_i && pid_duty_s6_o <= cfg_dmax_i));

`endif

endmodule

bind evr_pid evr_pid_chk u_pid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_i(upd_i),
    .upd_s0_i(upd_s0_i),
    .vld_s2(vld_s2),
    .vld_s3(vld_s3),
    .vld_s5(vld_s5),
    .dpart_hi_s2(dpart_hi_s2),
    .dpart_lo_s2(dpart_lo_s2),
    .dstate_fits(dstate_fits),
    .cfg_kp_i(cfg_kp_i),
    .cfg_ki_i(cfg_ki_i),
    .cfg_kd_i(cfg_kd_i),
    .cfg_alpha_i(cfg_alpha_i),
    .cfg_kaw_i(cfg_kaw_i),
    .cfg_imax_i(cfg_imax_i),
    .cfg_imin_i(cfg_imin_i),
    .cfg_umax_i(cfg_umax_i),
    .cfg_umin_i(cfg_umin_i),
    .cfg_integ_start_i(cfg_integ_start_i),
    .cfg_vin_nom_i(cfg_vin_nom_i),
    .cfg_ff_en_i(cfg_ff_en_i),
    .cfg_dmin_i(cfg_dmin_i),
    .cfg_dmax_i(cfg_dmax_i),
    .pid_duty_s6_o(pid_duty_s6_o),
    .pid_vld_s6_o(pid_vld_s6_o),
    .pid_state_err_o(pid_state_err_o),
    .pid_integ_o(pid_integ_o),
    .pid_dstate_o(pid_dstate_o),
    .run_s0(run_s0),
    .vld_s4(vld_s4),
    .tre_active_i(tre_active_i),
    .tre_handback_i(tre_handback_i),
    .tre_preset_i(tre_preset_i),
    .rpr_rollback_i(rpr_rollback_i),
    .rpr_rollback_integ_i(rpr_rollback_integ_i),
    .rpr_rollback_dstate_i(rpr_rollback_dstate_i),
    .rpr_rollback_err_i(rpr_rollback_err_i),
    .run_i(run_i),
    .regs_recompute_i(regs_recompute_i),
    .cfg_next_kp_i(cfg_next_kp_i),
    .cfg_next_imax_i(cfg_next_imax_i),
    .cfg_next_imin_i(cfg_next_imin_i),
    .vc(vc),
    .err_prev(err_prev),
    .integ_base(integ_base),
    .recompute(recompute)
);
