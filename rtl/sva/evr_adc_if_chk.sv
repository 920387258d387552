module evr_adc_if_chk #(
    parameter integer PHASES = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire [       3:0] frame_q,
    input wire              adc_err_start_o,
    input wire              adc_vout_start_o,
    input wire              adc_vin_start_o,
    input wire              adc_temp_start_o,
    input wire              adc_iph_start_o,
    input wire [       2:0] adc_iph_sel_o,
    input wire [PHASES-1:0] phase_mask_i,
    input wire              regulate_i,
    input wire              adc_err_valid_i,
    input wire [       8:0] adc_err_code_i,
    input wire              adc_vout_valid_i,
    input wire              adc_vin_valid_i,
    input wire              adc_temp_valid_i,
    input wire              adc_iph_valid_i,
    input wire [       2:0] adc_iph_tag_i,
    input wire              iph_accept,
    input wire [      15:0] iph_lost,
    input wire [      15:0] iph_charge,
    input wire              iph_miss,
    input wire              iph_wrong,
    input wire              adc_upd_o,
    input wire              adc_upd_s0_o,
    input wire [       8:0] adc_err_s0_o,
    input wire [      11:0] adc_vout_o,
    input wire              adc_vout_vld_o,
    input wire [       9:0] adc_vin_o,
    input wire              adc_vin_vld_o,
    input wire [       9:0] adc_temp_o,
    input wire              adc_temp_vld_o,
    input wire              adc_iph_vld_o,
    input wire [       2:0] adc_iph_tag_o,
    input wire [      12:0] adc_itot_o,
    input wire [       6:5] adc_cause_o,
    input wire [       7:5] adc_warn_o
);

  localparam [2:0] LAST_PHASE = PHASES[2:0] - 1'b1;

  // frame starts
  a_frame_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      (adc_vout_start_o == adc_err_start_o) && (adc_vin_start_o == adc_err_start_o) &&
      (adc_temp_start_o == adc_err_start_o));

  a_frame_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) adc_err_start_o == (frame_q == 4'd0));

  a_frame_single :
  assert property (@(posedge clk) disable iff (!rst_n) adc_err_start_o |=> !adc_err_start_o);

  a_frame_period :
  assert property (@(posedge clk) disable iff (!rst_n) adc_err_start_o |-> ##16 adc_err_start_o);

  // current starts
  a_iph_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) adc_iph_start_o |=> !adc_iph_start_o);

  a_iph_even :
  assert property (@(posedge clk) disable iff (!rst_n) adc_iph_start_o |-> !frame_q[0]);

  a_iph_sel_active :
  assert property (@(posedge clk) disable iff (!rst_n) adc_iph_start_o |-> (($past(
      phase_mask_i
  ) >> adc_iph_sel_o) & {{(PHASES - 1) {1'b0}}, 1'b1}) != 0);

  a_iph_sel_range :
  assert property (@(posedge clk) disable iff (!rst_n) adc_iph_sel_o <= LAST_PHASE);

  // update strobe and edge 0 capture
  a_upd_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) adc_upd_o |-> adc_err_valid_i);

  a_upd_s0_follows :
  assert property (@(posedge clk) disable iff (!rst_n) adc_upd_s0_o == $past(adc_upd_o));

  // benches that deposit upsets into the error capture after edge 0 define
  // EVR_CAPTURE_DEPOSITS, because the upset is in the value that this check reads
`ifndef EVR_CAPTURE_DEPOSITS
  a_err_capture :
  assert property (@(posedge clk) disable iff (!rst_n) adc_upd_o |=> adc_err_s0_o == $past(
      adc_err_code_i
  ));
`endif

  a_err_held :
  assert property (@(posedge clk) disable iff (!rst_n) !adc_upd_o |=> $stable(adc_err_s0_o));

  a_itot_held :
  assert property (@(posedge clk) disable iff (!rst_n) !adc_upd_o |=> $stable(adc_itot_o));

  // captures need their valid strobe
  a_vout_vld :
  assert property (@(posedge clk) disable iff (!rst_n) adc_vout_vld_o |-> $past(adc_vout_valid_i));

  a_vin_vld :
  assert property (@(posedge clk) disable iff (!rst_n) adc_vin_vld_o |-> $past(adc_vin_valid_i));

  a_temp_vld :
  assert property (@(posedge clk) disable iff (!rst_n) adc_temp_vld_o |-> $past(adc_temp_valid_i));

  a_iph_vld :
  assert property (@(posedge clk) disable iff (!rst_n) adc_iph_vld_o |-> $past(adc_iph_valid_i));

  a_vout_held :
  assert property (@(posedge clk) disable iff (!rst_n) !adc_vout_vld_o |-> $stable(adc_vout_o));

  a_vin_held :
  assert property (@(posedge clk) disable iff (!rst_n) !adc_vin_vld_o |-> $stable(adc_vin_o));

  a_temp_held :
  assert property (@(posedge clk) disable iff (!rst_n) !adc_temp_vld_o |-> $stable(adc_temp_o));

  a_iph_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) adc_iph_vld_o |-> adc_iph_tag_o <= LAST_PHASE);

  // an accepted sample carries its own tag, whichever start it answered
  a_iph_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n) adc_iph_vld_o |-> adc_iph_tag_o == $past(
      adc_iph_tag_i
  ));

  a_iph_taken :
  assert property (@(posedge clk) disable iff (!rst_n) iph_accept |=> adc_iph_vld_o);

  a_iph_vld_accept :
  assert property (@(posedge clk) disable iff (!rst_n) adc_iph_vld_o |-> $past(iph_accept));

  a_iph_match_no_warn :
  assert property (@(posedge clk) disable iff (!rst_n) (iph_accept && (iph_lost == 0)) |-> ##2
      !adc_warn_o[7]);

  // lost starts give one warning, and their successor's sample is still taken
  a_iph_lost_warns :
  assert property (@(posedge clk) disable iff (!rst_n) (iph_accept && (iph_lost != 0)) |-> ##2
      adc_warn_o[7]);

  // a sample that matches no start is dropped
  a_iph_miss_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) iph_miss |=> !adc_iph_vld_o ##1
      adc_warn_o[7]);

  a_iph_miss_alone :
  assert property (@(posedge clk) disable iff (!rst_n) iph_miss |-> !iph_accept);

  // a wrong sample consumes its start, is dropped and warns once
  a_iph_wrong_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) iph_wrong |=> !adc_iph_vld_o ##1
      adc_warn_o[7]);

  a_iph_wrong_alone :
  assert property (@(posedge clk) disable iff (!rst_n) iph_wrong |-> !iph_accept && !iph_miss);

  // events
  a_tag_cause_with_warn :
  assert property (@(posedge clk) disable iff (!rst_n) adc_cause_o[5] |-> adc_warn_o[7]);

  a_tag_warn_after_valid :
  assert property (@(posedge clk) disable iff (!rst_n) adc_warn_o[7] |-> $past(adc_iph_valid_i, 2));

  a_xcheck_regulating :
  assert property (@(posedge clk) disable iff (!rst_n) adc_cause_o[6] |-> $past(regulate_i));

  a_range_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n) adc_warn_o[6] |-> $past(
      adc_vout_vld_o || adc_vin_vld_o || adc_temp_vld_o || adc_iph_vld_o
  ));

  a_err_rail_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) adc_warn_o[5] |-> $past(adc_upd_s0_o));


  // every wrong conversion charges one start, whose phase takes the mismatch
  a_iph_wrong_charges :
  assert property (@(posedge clk) disable iff (!rst_n) iph_wrong |-> $onehot(iph_charge));

  a_iph_charge_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) (iph_charge != 0) |->
      ((iph_miss || iph_wrong) && !iph_accept && (iph_lost == 0)));

endmodule

bind evr_adc_if evr_adc_if_chk #(
    .PHASES(PHASES)
) u_adc_if_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frame_q(frame_count),
    .adc_err_start_o(adc_err_start_o),
    .adc_vout_start_o(adc_vout_start_o),
    .adc_vin_start_o(adc_vin_start_o),
    .adc_temp_start_o(adc_temp_start_o),
    .adc_iph_start_o(adc_iph_start_o),
    .adc_iph_sel_o(adc_iph_sel_o),
    .phase_mask_i(phase_mask_i),
    .regulate_i(regulate_i),
    .adc_err_valid_i(adc_err_valid_i),
    .adc_err_code_i(adc_err_code_i),
    .adc_vout_valid_i(adc_vout_valid_i),
    .adc_vin_valid_i(adc_vin_valid_i),
    .adc_temp_valid_i(adc_temp_valid_i),
    .adc_iph_valid_i(adc_iph_valid_i),
    .adc_iph_tag_i(adc_iph_tag_i),
    .iph_accept(iph_accept),
    .iph_lost(iph_lost),
    .iph_charge(iph_charge),
    .iph_miss(iph_miss),
    .iph_wrong(iph_wrong),
    .adc_upd_o(adc_upd_o),
    .adc_upd_s0_o(adc_upd_s0_o),
    .adc_err_s0_o(adc_err_s0_o),
    .adc_vout_o(adc_vout_o),
    .adc_vout_vld_o(adc_vout_vld_o),
    .adc_vin_o(adc_vin_o),
    .adc_vin_vld_o(adc_vin_vld_o),
    .adc_temp_o(adc_temp_o),
    .adc_temp_vld_o(adc_temp_vld_o),
    .adc_iph_vld_o(adc_iph_vld_o),
    .adc_iph_tag_o(adc_iph_tag_o),
    .adc_itot_o(adc_itot_o),
    .adc_cause_o(adc_cause_o[6:5]),
    .adc_warn_o(adc_warn_o[7:5])
);
