module evr_pid_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        upd_i,
    input wire        upd_s0_i,
    input wire        vld_s1,
    input wire        vld_s2,
    input wire        vld_s4,
    input wire [17:0] cfg_kp_i,
    input wire [17:0] cfg_ki_i,
    input wire [17:0] cfg_kd_i,
    input wire [17:0] cfg_alpha_i,
    input wire [17:0] cfg_kaw_i,
    input wire [17:0] cfg_imax_i,
    input wire [17:0] cfg_imin_i,
    input wire [15:0] cfg_umax_i,
    input wire [15:0] cfg_umin_i,
    input wire [17:0] cfg_integ_start_i,
    input wire [ 9:0] cfg_vin_nom_i,
    input wire        cfg_ff_en_i,
    input wire [15:0] cfg_dmin_i,
    input wire [15:0] cfg_dmax_i,
    input wire [15:0] pid_duty_s5_o,
    input wire        pid_vld_s5_o,
    input wire [35:0] pid_integ_o
);

  localparam integer UPD_GAP = 16;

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
  assert property (@(posedge clk) disable iff (!rst_n) upd_s0_i |-> ##5 pid_vld_s5_o);
  a_vld_only_after_upd :
  assert property (@(posedge clk) disable iff (!rst_n) pid_vld_s5_o |-> $past(upd_s0_i, 5));
  a_vld_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) pid_vld_s5_o |=> !pid_vld_s5_o);

  // integrator stays inside its clamp
  a_integ_written_at_edge2 :
  assert property (@(posedge clk) disable iff (!rst_n) !vld_s1 |=> $stable(pid_integ_o));
  a_integ_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vld_s2 && imin <= imax) |-> (integ >= integ_min && integ <= integ_max));

  // duty stays inside its clamp
  a_duty_written_at_edge5 :
  assert property (@(posedge clk) disable iff (!rst_n) !vld_s4 |=> $stable(pid_duty_s5_o));
  a_duty_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pid_vld_s5_o && cfg_dmin_i <= cfg_dmax_i) |->
      (pid_duty_s5_o >= cfg_dmin_i && pid_duty_s5_o <= cfg_dmax_i));

endmodule

bind evr_pid evr_pid_chk u_pid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_i(upd_i),
    .upd_s0_i(upd_s0_i),
    .vld_s1(vld_s1),
    .vld_s2(vld_s2),
    .vld_s4(vld_s4),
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
    .pid_duty_s5_o(pid_duty_s5_o),
    .pid_vld_s5_o(pid_vld_s5_o),
    .pid_integ_o(pid_integ_o)
);
