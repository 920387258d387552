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
    input wire [PHASES-1:0] prot_lowside_o,
    input wire              prot_pgood_o,
    input wire              prot_uvlo_o,
    input wire              prot_discharge_o,
    input wire [      10:0] prot_fault_o,
    input wire [PHASES-1:0] prot_phase_fault_o,
    input wire              uvlo_warn
);

  `include "evr_states.vh"
  `include "evr_regmap.vh"

  localparam [EVR_FAULT_W-1:0] SHUTDOWN_MASK = ~({{(EVR_FAULT_W - 1) {1'b0}}, 1'b1} << EVR_FAULT_RPR_LSB);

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

  // latched shutdown and phase bits hold while enable is high
  a_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n) enable |=> ((prot_fault_o & $past(
      shutdown_bits
  )) == $past(
      shutdown_bits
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
    .prot_lowside_o(prot_lowside_o),
    .prot_pgood_o(prot_pgood_o),
    .prot_uvlo_o(prot_uvlo_o),
    .prot_discharge_o(prot_discharge_o),
    .prot_fault_o(prot_fault_o),
    .prot_phase_fault_o(prot_phase_fault_o),
    .uvlo_warn(prot_warn_o[1])
);
