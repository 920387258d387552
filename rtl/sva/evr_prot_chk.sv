module evr_prot_chk #(
    parameter integer PHASES = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire              en_pin_i,
    input wire              sw_en_i,
    input wire [       2:0] prot_run_o,
    input wire [       1:0] prot_ramp_o,
    input wire              prot_loop_run_o,
    input wire              prot_regulate_o,
    input wire              prot_switch_o,
    input wire              prot_kill_o,
    input wire              prot_kill_next_o,
    input wire [PHASES-1:0] prot_lowside_o,
    input wire              prot_pgood_o,
    input wire              prot_uvlo_o,
    input wire              prot_discharge_o,
    input wire [      10:0] prot_fault_o,
    input wire              prot_fault_n_o,
    input wire [PHASES-1:0] prot_phase_fault_o,
    input wire [PHASES-1:0] prot_phase_fault_next_o,
    input wire              uvlo_warn,
    input wire              upd_i,
    input wire [      10:0] fault_event,
    input wire [      10:0] cfg_fault_mode_i,
    input wire [      15:0] cfg_hiccup_wait_i,
    input wire [       3:0] cfg_hiccup_retries_i,
    input wire [       3:0] prot_hiccup_count_o,
    input wire              hiccup_warn,
    input wire [      10:0] prot_fault_evt_o
);

  `include "evr_states.vh"
  `include "evr_regmap.vh"

  localparam [EVR_FAULT_W-1:0] FAULT_ONE = {{(EVR_FAULT_W - 1) {1'b0}}, 1'b1};
  localparam [EVR_FAULT_W-1:0] SHUTDOWN_MASK = ~(FAULT_ONE << EVR_FAULT_RPR_LSB);
  localparam [EVR_FAULT_W-1:0] HICCUP_ABLE = (FAULT_ONE << EVR_FAULT_OVP_LSB) |
      (FAULT_ONE << EVR_FAULT_UVP_LSB) | (FAULT_ONE << EVR_FAULT_OCP_LSB) |
      (FAULT_ONE << EVR_FAULT_OT_LSB);
  localparam [3:0] COUNT_MAX = 4'd15;

  wire enable = en_pin_i & sw_en_i;
  wire [EVR_FAULT_W-1:0] shutdown_bits = prot_fault_o & SHUTDOWN_MASK;
  wire shutdown = |shutdown_bits;
  wire running = (prot_run_o == EVR_RUN_SOFT_START) || (prot_run_o == EVR_RUN_REGULATE) ||
      (prot_run_o == EVR_RUN_SOFT_STOP);

  // kill follows the shutdown latches exactly
  a_kill_on_fault :
  assert property (@(posedge clk) disable iff (!rst_n) shutdown |-> prot_kill_o);
  a_kill_needs_fault :
  assert property (@(posedge clk) disable iff (!rst_n) prot_kill_o |-> shutdown);

  // the fault pin agrees with FAULT in every clock
  a_fault_pin :
  assert property (@(posedge clk) disable iff (!rst_n) prot_fault_n_o == !(|prot_fault_o));

  // the values handed to the pwm ahead of the kill and the phase faults
  a_kill_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> prot_kill_o == $past(
      prot_kill_next_o
  ));
  a_phase_fault_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> prot_phase_fault_o == $past(
      prot_phase_fault_next_o
  ));

  // no running state while a shutdown fault is latched
  a_no_run_on_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      shutdown |-> (!running && !prot_loop_run_o && !prot_switch_o));
  a_no_run_in_uvlo :
  assert property (@(posedge clk) disable iff (!rst_n) prot_uvlo_o |-> !running);

  // power good only in regulation
  a_pgood_regulate :
  assert property (@(posedge clk) disable iff (!rst_n)
      prot_pgood_o |-> (prot_run_o == EVR_RUN_REGULATE));

  // the run state is decided with the mode of the clock before
  wire [EVR_FAULT_W-1:0] hiccup_mask = cfg_fault_mode_i & HICCUP_ABLE;
  reg [EVR_FAULT_W-1:0] hiccup_mask_q;
  reg in_hiccup_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hiccup_mask_q <= {EVR_FAULT_W{1'b0}};
      in_hiccup_q   <= 1'b0;
    end else begin
      hiccup_mask_q <= hiccup_mask;
      in_hiccup_q   <= prot_run_o == EVR_RUN_HICCUP;
    end
  end

  wire latching = |(shutdown_bits & ~hiccup_mask_q);
  wire hiccup_set = |(prot_fault_o & hiccup_mask_q);
  wire in_hiccup = prot_run_o == EVR_RUN_HICCUP;
  wire restarted = in_hiccup_q && (prot_run_o == EVR_RUN_SOFT_START);

  // latching bits hold while enable is high; hiccup bits clear only when the wait ends
  a_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n) enable |=> ((prot_fault_o & $past(
      shutdown_bits & ~hiccup_mask
  )) == $past(
      shutdown_bits & ~hiccup_mask
  )));
  a_hiccup_bits_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enable && !in_hiccup) |=> ((prot_fault_o & $past(
      shutdown_bits
  )) == $past(
      shutdown_bits
  )));

  // a latched shutdown fault kills the pwm in the next clock, well within two
  a_kill_within_two :
  assert property (@(posedge clk) disable iff (!rst_n) (|(fault_event & SHUTDOWN_MASK)) |=> prot_kill_o);

  // fault and hiccup states follow the bits
  a_fault_state :
  assert property (@(posedge clk) disable iff (!rst_n) (prot_run_o == EVR_RUN_FAULT) |-> latching);
  a_hiccup_state :
  assert property (@(posedge clk) disable iff (!rst_n) in_hiccup |-> (hiccup_set && !latching));
  a_latch_wins :
  assert property (@(posedge clk) disable iff (!rst_n) latching |-> (prot_run_o == EVR_RUN_FAULT));

  // update strobes counted in hiccup, by the checker itself
  reg [16:0] strobes;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobes <= 17'd0;
    end else if (!in_hiccup) begin
      strobes <= 17'd0;
    end else if (upd_i && !strobes[16]) begin
      strobes <= strobes + 17'd1;
    end
  end

  // a restart comes after the wait, counts once and raises the warning
  a_restart_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) restarted |-> $past(
      strobes >= {1'b0, cfg_hiccup_wait_i}
  ));
  a_restart_counted :
  assert property (@(posedge clk) disable iff (!rst_n) restarted |->
      (hiccup_warn && prot_hiccup_count_o ==
      (($past(
      prot_hiccup_count_o
  ) == COUNT_MAX) ? COUNT_MAX : $past(
      prot_hiccup_count_o
  ) + 4'd1)));
  a_warn_only_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n) hiccup_warn |-> restarted);
  a_count_moves :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      prot_hiccup_count_o
  ) |-> (prot_hiccup_count_o == 4'd0 || restarted));

  // retry latches only at the limit, together with a hiccup bit
  a_retry_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      prot_fault_o[EVR_FAULT_RETRY_LSB]
  ) |-> $past(
      prot_hiccup_count_o >= cfg_hiccup_retries_i && |(fault_event & hiccup_mask)
  ));

  // fault events mark bits that rose
  a_fault_evt :
  assert property (@(posedge clk) disable iff (!rst_n) prot_fault_evt_o == (prot_fault_o & ~$past(
      prot_fault_o
  )));
  a_phase_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n) enable |=> ((prot_phase_fault_o & $past(
      prot_phase_fault_o
  )) == $past(
      prot_phase_fault_o
  )));

  // low sides only during an ovp discharge
  a_lowside_discharge :
  assert property (@(posedge clk) disable iff (!rst_n) (|prot_lowside_o) |-> prot_discharge_o);
  a_discharge_ovp :
  assert property (@(posedge clk) disable iff (!rst_n)
      prot_discharge_o |-> prot_fault_o[EVR_FAULT_OVP_LSB]);

  // sequencer outputs agree with the run state
  a_loop_run_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prot_loop_run_o == running) && (prot_switch_o == running));
  a_regulate_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      prot_regulate_o == (prot_run_o == EVR_RUN_REGULATE));
  a_ramp_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      prot_ramp_o == ((prot_run_o == EVR_RUN_SOFT_START) ? EVR_RAMP_START :
                      (prot_run_o == EVR_RUN_REGULATE) ? EVR_RAMP_TRACK :
                      (prot_run_o == EVR_RUN_SOFT_STOP) ? EVR_RAMP_STOP : EVR_RAMP_ZERO));

  // the uvlo warning marks the clock in which uvlo sets
  a_uvlo_warn :
  assert property (@(posedge clk) disable iff (!rst_n) uvlo_warn |-> $rose(prot_uvlo_o));

endmodule

bind evr_prot evr_prot_chk #(
    .PHASES(PHASES)
) u_prot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .en_pin_i(en_pin_i),
    .sw_en_i(sw_en_i),
    .prot_run_o(prot_run_o),
    .prot_ramp_o(prot_ramp_o),
    .prot_loop_run_o(prot_loop_run_o),
    .prot_regulate_o(prot_regulate_o),
    .prot_switch_o(prot_switch_o),
    .prot_kill_o(prot_kill_o),
    .prot_kill_next_o(prot_kill_next_o),
    .prot_lowside_o(prot_lowside_o),
    .prot_pgood_o(prot_pgood_o),
    .prot_uvlo_o(prot_uvlo_o),
    .prot_discharge_o(prot_discharge_o),
    .prot_fault_o(prot_fault_o),
    .prot_fault_n_o(prot_fault_n_o),
    .prot_phase_fault_o(prot_phase_fault_o),
    .prot_phase_fault_next_o(prot_phase_fault_next_o),
    .uvlo_warn(prot_warn_o[1]),
    .upd_i(upd_i),
    .fault_event(fault_event),
    .cfg_fault_mode_i(cfg_fault_mode_i),
    .cfg_hiccup_wait_i(cfg_hiccup_wait_i),
    .cfg_hiccup_retries_i(cfg_hiccup_retries_i),
    .prot_hiccup_count_o(prot_hiccup_count_o),
    .hiccup_warn(prot_warn_o[2]),
    .prot_fault_evt_o(prot_fault_evt_o)
);
