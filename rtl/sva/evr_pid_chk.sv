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
    input wire        [35:0] pid_integ_o
);

  localparam integer UPD_GAP = 16;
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

  // updates at least a frame apart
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

  // integrator stays inside its clamp
  a_integ_written_at_edge3 :
  assert property (@(posedge clk) disable iff (!rst_n) !vld_s2 |=> $stable(pid_integ_o));
  a_integ_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vld_s3 && imin <= imax) |-> (integ >= integ_min && integ <= integ_max));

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
    .pid_integ_o(pid_integ_o)
);
