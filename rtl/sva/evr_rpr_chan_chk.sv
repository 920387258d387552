module evr_rpr_chan_chk (
    input wire               clk,
    input wire               rst_n,
    input wire               vld_s1_i,
    input wire               run_s0_i,
    input wire               hold_s0_i,
    input wire               anchor_main_i,
    input wire               anchor_copy_i,
    input wire        [17:0] cfg_imax_i,
    input wire        [17:0] cfg_imin_i,
    input wire signed [19:0] base,
    input wire signed [19:0] integ,
    input wire signed [18:0] dstate,
    input wire               upd_i,
    input wire               take_rollback_i,
    input wire signed [18:0] rollback_dstate_i,
    input wire signed [19:0] recomp,
    input wire signed [19:0] anchor_recomp_s7,
    input wire signed [19:0] other_recomp_i
);

  wire signed [17:0] imax = cfg_imax_i;
  wire signed [17:0] imin = cfg_imin_i;
  wire signed [19:0] integ_max = 20'(imax);
  wire signed [19:0] integ_min = 20'(imin);

  // a copy from the other channel is left out, because it carries a value
  // that a test may have deposited there
  reg written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= 1'b0;
    end else begin
      written <= (vld_s1_i || anchor_main_i) && !anchor_copy_i;
    end
  end

  // the channel integrator never leaves its clamp when it is written
  a_integ_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (written && imin <= imax) |-> (integ >= integ_min && integ <= integ_max));
  a_integ_crossed_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (written && imin > imax) |-> integ == integ_max);

  // derivative state inside its saturation
  a_dstate_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      written |-> (dstate >= -19'sd131072 && dstate <= 19'sd131072));

  // a held update takes its writer's base, clamped, and keeps the derivative
  reg held;
  reg signed [19:0] base_q;
  reg signed [18:0] dstate_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      base_q <= 20'sd0;
      dstate_q <= 19'sd0;
    end else begin
      held <= vld_s1_i && run_s0_i && hold_s0_i && !anchor_main_i && !anchor_copy_i;
      base_q <= base;
      dstate_q <= dstate;
    end
  end

  wire signed [19:0] base_clamped = (imin > imax || base_q > integ_max) ? integ_max :
      (base_q < integ_min) ? integ_min : base_q;

  a_hold_takes_base :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> integ == base_clamped);
  // a rollback loads the derivative midpoint at its edge 0
  a_rollback_dstate :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && take_rollback_i && !anchor_main_i && !anchor_copy_i) |=> dstate == $past(
      rollback_dstate_i
  ));

  // a re-anchor carries the recompute value of the state it loads
  a_anchor_recomp :
  assert property (@(posedge clk) disable iff (!rst_n) anchor_main_i |=> recomp == $past(
      anchor_recomp_s7
  ));
  a_copy_recomp :
  assert property (@(posedge clk) disable iff (!rst_n)
      (anchor_copy_i && !anchor_main_i) |=> recomp == $past(
      other_recomp_i
  ));
  a_hold_keeps_dstate :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> dstate == dstate_q);

endmodule

bind evr_rpr_chan evr_rpr_chan_chk u_rpr_chan_chk (
    .clk(clk),
    .rst_n(rst_n),
    .vld_s1_i(vld_s1_i),
    .run_s0_i(run_s0),
    .hold_s0_i(hold_s0),
    .anchor_main_i(anchor_main_i),
    .anchor_copy_i(anchor_copy_i),
    .cfg_imax_i(cfg_imax_i),
    .cfg_imin_i(cfg_imin_i),
    .base(base),
    .integ(integ),
    .dstate(dstate),
    .upd_i(upd_i),
    .take_rollback_i(take_rollback_i),
    .rollback_dstate_i(rollback_dstate_i),
    .recomp(recomp),
    .anchor_recomp_s7(anchor_recomp_s7),
    .other_recomp_i(other_recomp_i)
);
