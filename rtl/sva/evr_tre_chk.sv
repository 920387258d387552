module evr_tre_chk #(
    parameter integer TIME_W  = 12,
    parameter integer BLANK_W = 13
) (
    input wire               clk,
    input wire               rst_n,
    input wire               upd_i,
    input wire               upd_s0_q,
    input wire               regulate_i,
    input wire               cfg_tre_en_i,
    input wire [ TIME_W-1:0] cfg_tre_time_apply_i,
    input wire [ TIME_W-1:0] cfg_tre_time_release_i,
    input wire               tre_allon_o,
    input wire               tre_alloff_o,
    input wire               tre_active_o,
    input wire               tre_apply_o,
    input wire               tre_warn_o,
    input wire               tre_handback_o,
    input wire               waiting,
    input wire [BLANK_W-1:0] blank_q,
    input wire               armed_apply_q,
    input wire               armed_release_q,
    input wire               phmgr_dvid_up_i,
    input wire               ramp_q
);

  logic              active_prev_q;
  logic              pending_q;
  logic              pending;
  logic [  TIME_W:0] high_run_q;
  logic [TIME_W-1:0] limit_q;
  logic              start;
  logic [TIME_W-1:0] limit_now;

  assign start = tre_active_o & ~active_prev_q;
  assign pending = pending_q | (active_prev_q & ~tre_active_o);
  assign limit_now = tre_allon_o ? cfg_tre_time_apply_i : cfg_tre_time_release_i;

  // own count of the override clocks, against the time taken at its start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_prev_q <= 1'b0;
      pending_q     <= 1'b0;
      high_run_q    <= '0;
      limit_q       <= '0;
    end else begin
      active_prev_q <= tre_active_o;
      pending_q     <= pending & ~tre_handback_o;
      high_run_q    <= tre_active_o ? high_run_q + 1'b1 : '0;
      if (start) begin
        limit_q <= (limit_now == '0) ? TIME_W'(1) : limit_now;
      end
    end
  end

  // the two overrides exclude each other and make up the active flag
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(tre_allon_o && tre_alloff_o));
  a_active :
  assert property (@(posedge clk) disable iff (!rst_n) tre_active_o == (tre_allon_o || tre_alloff_o));

  // override length bounded by its time
  a_time_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      tre_active_o && !start |-> high_run_q < (TIME_W + 1)'(limit_q));
  a_time_first :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> high_run_q == '0);

  // a start follows edge 1 in REGULATE with the engine enabled, and not while blanked or waiting
  a_start_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_s0_q && !tre_active_o |=> !start || $past(
      regulate_i && cfg_tre_en_i && !waiting && blank_q == '0
  ));
  a_start_only_edge1 :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_s0_q |=> !start);

  // pulses in the first override clock
  a_apply :
  assert property (@(posedge clk) disable iff (!rst_n) tre_apply_o == (start && tre_allon_o));
  a_warn :
  assert property (@(posedge clk) disable iff (!rst_n) tre_warn_o == start);

  // every override hands back once, on the first adc_upd after it, and none starts before that
  a_handback_after :
  assert property (@(posedge clk) disable iff (!rst_n) tre_handback_o |-> pending);
  a_handback_first :
  assert property (@(posedge clk) disable iff (!rst_n) pending && upd_i |-> tre_handback_o);
  a_no_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> !start);

  // a start disarms the level of its direction, and the flags move only at edge 1
  a_disarm_on :
  assert property (@(posedge clk) disable iff (!rst_n) tre_apply_o |-> !armed_apply_q);
  a_disarm_off :
  assert property (@(posedge clk) disable iff (!rst_n) tre_warn_o && tre_alloff_o |-> !armed_release_q);
  a_arm_apply_edge1 :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_s0_q |=> $stable(armed_apply_q));
  a_arm_release_edge1 :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_s0_q |=> $stable(armed_release_q));

  // the ramp flag follows the DVID flag at edge 1 and moves only there
  a_ramp_set :
  assert property (@(posedge clk) disable iff (!rst_n) upd_s0_q && phmgr_dvid_up_i |=> ramp_q);
  a_ramp_edge1 :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_s0_q |=> $stable(ramp_q));

  // abort: out of REGULATE or disabled, the override ends at the next clock
  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      tre_active_o && !(regulate_i && cfg_tre_en_i) |=> !tre_active_o);

endmodule

bind evr_tre evr_tre_chk #(
    .TIME_W (EVR_TRE_TIME_W),
    .BLANK_W(EVR_TRE_BLANK_W + 1)
) u_tre_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_i(upd_i),
    .upd_s0_q(upd_s0_q),
    .regulate_i(regulate_i),
    .cfg_tre_en_i(cfg_tre_en_i),
    .cfg_tre_time_apply_i(cfg_tre_time_apply_i),
    .cfg_tre_time_release_i(cfg_tre_time_release_i),
    .tre_allon_o(tre_allon_o),
    .tre_alloff_o(tre_alloff_o),
    .tre_active_o(tre_active_o),
    .tre_apply_o(tre_apply_o),
    .tre_warn_o(tre_warn_o),
    .tre_handback_o(tre_handback_o),
    .waiting(waiting),
    .blank_q(blank_q),
    .armed_apply_q(armed_apply_q),
    .armed_release_q(armed_release_q),
    .phmgr_dvid_up_i(phmgr_dvid_up_i),
    .ramp_q(ramp_q)
);
