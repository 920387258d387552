module evr_ref_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        upd_i,
    input wire        upd_s1_q,
    input wire [ 1:0] ramp_i,
    input wire [11:0] cfg_vid_i,
    input wire [17:0] cfg_dvid_slew_i,
    input wire [17:0] cfg_ss_slew_i,
    input wire [17:0] cfg_sd_slew_i,
    input wire [11:0] ref_dac_o,
    input wire [27:0] ref_value_o,
    input wire        ref_at_target_o,
    input wire        ref_at_zero_o
);

  localparam [1:0] RAMP_ZERO = 2'd0;
  localparam [1:0] RAMP_START = 2'd1;
  localparam [1:0] RAMP_TRACK = 2'd2;
  localparam [1:0] RAMP_STOP = 2'd3;

  wire [29:0] ref_wide = {2'b00, ref_value_o};
  wire [29:0] target_wide = {2'b00, cfg_vid_i, 16'h0000};
  wire [29:0] slew_wide = (ramp_i == RAMP_START) ? {12'h000, cfg_ss_slew_i} :
      (ramp_i == RAMP_TRACK) ? {12'h000, cfg_dvid_slew_i} : {12'h000, cfg_sd_slew_i};
  wire ramping = (ramp_i == RAMP_START) || (ramp_i == RAMP_TRACK);

  // the reference and the dac code move only on their own edges
  a_ref_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_i |=> $stable(ref_value_o));

  a_dac_on_edge2 :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_s1_q |=> $stable(ref_dac_o));

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_at_target_o == (ref_wide == target_wide)) && (ref_at_zero_o == (ref_value_o == 28'd0)));

  // ramp modes
  a_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && (ramp_i == RAMP_ZERO)) |=> ref_value_o == 28'd0);

  a_stop_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && (ramp_i == RAMP_STOP)) |=>
      ({2'b00, ref_value_o} <= $past(
      ref_wide
  )) && ({2'b00, ref_value_o} + $past(
      slew_wide
  ) >= $past(
      ref_wide
  )));

  a_ramp_up_no_overshoot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && ramping && (ref_wide <= target_wide)) |=>
      ({2'b00, ref_value_o} <= $past(
      target_wide
  )) && ({2'b00, ref_value_o} >= $past(
      ref_wide
  )) && ({2'b00, ref_value_o} <= $past(
      ref_wide
  ) + $past(
      slew_wide
  )));

  a_ramp_down_no_overshoot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && ramping && (ref_wide >= target_wide)) |=>
      ({2'b00, ref_value_o} >= $past(
      target_wide
  )) && ({2'b00, ref_value_o} <= $past(
      ref_wide
  )) && ({2'b00, ref_value_o} + $past(
      slew_wide
  ) >= $past(
      ref_wide
  )));

endmodule

bind evr_ref evr_ref_chk u_ref_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_i(upd_i),
    .upd_s1_q(upd_s1_q),
    .ramp_i(ramp_i),
    .cfg_vid_i(cfg_vid_i),
    .cfg_dvid_slew_i(cfg_dvid_slew_i),
    .cfg_ss_slew_i(cfg_ss_slew_i),
    .cfg_sd_slew_i(cfg_sd_slew_i),
    .ref_dac_o(ref_dac_o),
    .ref_value_o(ref_value_o),
    .ref_at_target_o(ref_at_target_o),
    .ref_at_zero_o(ref_at_zero_o)
);
