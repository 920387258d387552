module evr_tlm #(
    parameter integer PHASES = 8
) (
    clk,
    rst_n,
    upd_i,
    vout_i,
    itot_i,
    paddr_i,
    tlm_rd_i,
    tlm_clear_i,
    cfg_window_i,
    fault_evt_i,
    phase_fault_evt_i,
    prot_tmr_err_i,
    phmgr_tmr_err_i,
    rpr_tmr_err_i,
    scrub_repair_i,
    rpr_violation_i,
    rpr_reject_i,
    rpr_rollback_i,
    rpr_lock_i,
    tlm_rdata_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"
  `include "evr_tlm.vh"

  localparam integer WORD_SHIFT = 2;
  localparam integer LOG_WORD_BIT = WORD_SHIFT;
  localparam integer LOG_SLOT_LSB = LOG_WORD_BIT + 1;
  localparam integer LOG_BLOCK_LSB = LOG_SLOT_LSB + EVR_LOG_SLOT_W;

  // counter order
  localparam integer COUNT_UPSET_PROT = 0;
  localparam integer COUNT_UPSET_PHMGR = 1;
  localparam integer COUNT_UPSET_RPR = 2;
  localparam integer COUNT_SCRUB = 3;
  localparam integer COUNT_VIOLATION = 4;
  localparam integer COUNT_REJECT = 5;
  localparam integer COUNT_ROLLBACK = 6;
  localparam integer COUNT_LOCK = 7;
  localparam integer COUNTERS = 8;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire [EVR_VOUT_W-1:0] vout_i;
  input wire [EVR_ITOT_W-1:0] itot_i;
  input wire [EVR_ADDR_W-1:0] paddr_i;
  input wire tlm_rd_i;
  input wire tlm_clear_i;
  input wire [EVR_WINDOW_W-1:0] cfg_window_i;
  input wire [EVR_FAULT_W-1:0] fault_evt_i;
  input wire [PHASES-1:0] phase_fault_evt_i;
  input wire prot_tmr_err_i;
  input wire phmgr_tmr_err_i;
  input wire rpr_tmr_err_i;
  input wire scrub_repair_i;
  input wire rpr_violation_i;
  input wire rpr_reject_i;
  input wire rpr_rollback_i;
  input wire rpr_lock_i;
  output reg [EVR_DATA_W-1:0] tlm_rdata_o;

  wire [EVR_VOUT_W-1:0] vout_avg;
  wire [EVR_ITOT_W-1:0] iout_avg;
  wire [EVR_POWER_W-1:0] pout_avg;
  wire [EVR_VOUT_W-1:0] vout_peak;
  wire [EVR_ITOT_W-1:0] iout_peak;
  wire [EVR_POWER_W-1:0] pout_peak;
  wire [EVR_ENERGY_W-1:0] energy;
  wire [EVR_TIME_W-1:0] entry_time;
  wire [EVR_FAULT_W-1:0] entry_fault;
  wire [PHASES-1:0] entry_phase_fault;
  wire [EVR_LOG_SLOT_W-1:0] log_slot;
  wire [EVR_LOG_COUNT_W-1:0] log_count;
  wire [COUNTERS-1:0] counter_event;
  wire [COUNTERS*EVR_COUNTER_W-1:0] counter_value;

  reg [EVR_TIME_W-1:0] time_q;
  reg [EVR_ENERGY_W-EVR_DATA_W-1:0] energy_hi_q;

  // address decode
  wire [EVR_ADDR_W-1:0] word_addr = {paddr_i[EVR_ADDR_W-1:WORD_SHIFT], {WORD_SHIFT{1'b0}}};
  wire log_hit = paddr_i[EVR_ADDR_W-1:LOG_BLOCK_LSB] ==
      EVR_LOG_BASE_ADDR[EVR_ADDR_W-1:LOG_BLOCK_LSB];
  wire log_cause_word = paddr_i[LOG_WORD_BIT];
  wire [EVR_LOG_SLOT_W-1:0] log_read_slot = paddr_i[LOG_SLOT_LSB+:EVR_LOG_SLOT_W];
  wire energy_lo_read = tlm_rd_i && word_addr == EVR_ENERGY_LO_ADDR;

  // update counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= {EVR_TIME_W{1'b0}};
    end else if (upd_i) begin
      time_q <= time_q + 1'b1;
    end
  end

  evr_tlm_meter u_meter (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .clear_i(tlm_clear_i),
      .window_i(cfg_window_i),
      .vout_i(vout_i),
      .itot_i(itot_i),
      .vout_avg_o(vout_avg),
      .iout_avg_o(iout_avg),
      .pout_avg_o(pout_avg),
      .vout_peak_o(vout_peak),
      .iout_peak_o(iout_peak),
      .pout_peak_o(pout_peak),
      .energy_o(energy)
  );

  // high half held for the read that follows the low half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_hi_q <= {(EVR_ENERGY_W - EVR_DATA_W) {1'b0}};
    end else if (tlm_clear_i) begin
      energy_hi_q <= {(EVR_ENERGY_W - EVR_DATA_W) {1'b0}};
    end else if (energy_lo_read) begin
      energy_hi_q <= energy[EVR_ENERGY_W-1:EVR_DATA_W];
    end
  end

  evr_tlm_log #(
      .PHASES(PHASES)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .time_i(time_q),
      .fault_evt_i(fault_evt_i),
      .phase_fault_evt_i(phase_fault_evt_i),
      .read_slot_i(log_read_slot),
      .entry_time_o(entry_time),
      .entry_fault_o(entry_fault),
      .entry_phase_fault_o(entry_phase_fault),
      .slot_o(log_slot),
      .count_o(log_count)
  );

  // upset and event counters
  assign counter_event[COUNT_UPSET_PROT] = prot_tmr_err_i;
  assign counter_event[COUNT_UPSET_PHMGR] = phmgr_tmr_err_i;
  assign counter_event[COUNT_UPSET_RPR] = rpr_tmr_err_i;
  assign counter_event[COUNT_SCRUB] = scrub_repair_i;
  assign counter_event[COUNT_VIOLATION] = rpr_violation_i;
  assign counter_event[COUNT_REJECT] = rpr_reject_i;
  assign counter_event[COUNT_ROLLBACK] = rpr_rollback_i;
  assign counter_event[COUNT_LOCK] = rpr_lock_i;

  genvar c;
  generate
    for (c = 0; c < COUNTERS; c = c + 1) begin : g_counter
      evr_tlm_counter u_counter (
          .clk(clk),
          .rst_n(rst_n),
          .event_i(counter_event[c]),
          .count_o(counter_value[c*EVR_COUNTER_W+:EVR_COUNTER_W])
      );
    end
  endgenerate

  // read data, decoded in the access phase
  always @(*) begin
    tlm_rdata_o = {EVR_DATA_W{1'b0}};
    if (log_hit) begin
      if (log_cause_word) begin
        tlm_rdata_o[EVR_LOG_CAUSE_LSB+:EVR_FAULT_W] = entry_fault;
        tlm_rdata_o[EVR_LOG_PHASE_LSB+:PHASES] = entry_phase_fault;
      end else begin
        tlm_rdata_o[EVR_TIME_W-1:0] = entry_time;
      end
    end else begin
      case (word_addr)
        EVR_VOUT_AVG_ADDR: tlm_rdata_o[EVR_VOUT_W-1:0] = vout_avg;
        EVR_IOUT_AVG_ADDR:
        tlm_rdata_o = {{(EVR_DATA_W - EVR_ITOT_W) {iout_avg[EVR_ITOT_W-1]}}, iout_avg};
        EVR_POUT_AVG_ADDR: tlm_rdata_o[EVR_POWER_W-1:0] = pout_avg;
        EVR_VOUT_PEAK_ADDR: tlm_rdata_o[EVR_VOUT_W-1:0] = vout_peak;
        EVR_IOUT_PEAK_ADDR:
        tlm_rdata_o = {{(EVR_DATA_W - EVR_ITOT_W) {iout_peak[EVR_ITOT_W-1]}}, iout_peak};
        EVR_POUT_PEAK_ADDR: tlm_rdata_o[EVR_POWER_W-1:0] = pout_peak;
        EVR_ENERGY_LO_ADDR: tlm_rdata_o = energy[EVR_DATA_W-1:0];
        EVR_ENERGY_HI_ADDR: tlm_rdata_o[EVR_ENERGY_W-EVR_DATA_W-1:0] = energy_hi_q;
        EVR_TIMESTAMP_ADDR: tlm_rdata_o = time_q;
        EVR_LOG_STATUS_ADDR:
        tlm_rdata_o[EVR_LOG_SLOT_W+EVR_LOG_COUNT_W-1:0] = {log_count, log_slot};
        EVR_UPSET_PROT_ADDR:
        tlm_rdata_o = counter_value[COUNT_UPSET_PROT*EVR_COUNTER_W+:EVR_COUNTER_W];
        EVR_UPSET_PHMGR_ADDR:
        tlm_rdata_o = counter_value[COUNT_UPSET_PHMGR*EVR_COUNTER_W+:EVR_COUNTER_W];
        EVR_UPSET_RPR_ADDR:
        tlm_rdata_o = counter_value[COUNT_UPSET_RPR*EVR_COUNTER_W+:EVR_COUNTER_W];
        EVR_SCRUB_REPAIRS_ADDR:
        tlm_rdata_o = counter_value[COUNT_SCRUB*EVR_COUNTER_W+:EVR_COUNTER_W];
        EVR_VIOLATIONS_ADDR:
        tlm_rdata_o = counter_value[COUNT_VIOLATION*EVR_COUNTER_W+:EVR_COUNTER_W];
        EVR_REJECTIONS_ADDR: tlm_rdata_o = counter_value[COUNT_REJECT*EVR_COUNTER_W+:EVR_COUNTER_W];
        EVR_ROLLBACKS_ADDR:
        tlm_rdata_o = counter_value[COUNT_ROLLBACK*EVR_COUNTER_W+:EVR_COUNTER_W];
        EVR_LOCKS_ADDR: tlm_rdata_o = counter_value[COUNT_LOCK*EVR_COUNTER_W+:EVR_COUNTER_W];
        default: tlm_rdata_o = {EVR_DATA_W{1'b0}};
      endcase
    end
  end

endmodule
