module evr_tlm_log #(
    parameter integer PHASES = 8
) (
    clk,
    rst_n,
    time_i,
    fault_evt_i,
    phase_fault_evt_i,
    read_slot_i,
    entry_time_o,
    entry_fault_o,
    entry_phase_fault_o,
    slot_o,
    count_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"
  `include "evr_tlm.vh"

  localparam integer ENTRY_W = EVR_TIME_W + EVR_FAULT_W + PHASES;
  localparam [EVR_LOG_COUNT_W-1:0] COUNT_FULL = EVR_LOG_ENTRIES[EVR_LOG_COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [EVR_TIME_W-1:0] time_i;
  input wire [EVR_FAULT_W-1:0] fault_evt_i;
  input wire [PHASES-1:0] phase_fault_evt_i;
  input wire [EVR_LOG_SLOT_W-1:0] read_slot_i;
  output wire [EVR_TIME_W-1:0] entry_time_o;
  output wire [EVR_FAULT_W-1:0] entry_fault_o;
  output wire [PHASES-1:0] entry_phase_fault_o;
  output wire [EVR_LOG_SLOT_W-1:0] slot_o;
  output wire [EVR_LOG_COUNT_W-1:0] count_o;

  reg [EVR_LOG_SLOT_W-1:0] slot_q;
  reg [EVR_LOG_COUNT_W-1:0] count_q;

  wire [ENTRY_W-1:0] read_entry;

  // one entry for every clock with a latch event
  wire write = (|fault_evt_i) | (|phase_fault_evt_i);
  wire [ENTRY_W-1:0] write_entry = {phase_fault_evt_i, fault_evt_i, time_i};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q  <= {EVR_LOG_SLOT_W{1'b0}};
      count_q <= {EVR_LOG_COUNT_W{1'b0}};
    end else if (write) begin
      slot_q <= slot_q + 1'b1;
      if (count_q != COUNT_FULL) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  evr_ram16 #(
      .WIDTH(ENTRY_W)
  ) u_entries (
      .clk(clk),
      .write_i(write),
      .write_addr_i(slot_q),
      .write_data_i(write_entry),
      .read_addr_i(read_slot_i),
      .read_data_o(read_entry)
  );

  // slots not yet written since reset read zero, so the entries need no reset
  wire written = {1'b0, read_slot_i} < count_q;
  wire [ENTRY_W-1:0] entry = written ? read_entry : {ENTRY_W{1'b0}};

  assign entry_time_o = entry[EVR_TIME_W-1:0];
  assign entry_fault_o = entry[EVR_TIME_W+:EVR_FAULT_W];
  assign entry_phase_fault_o = entry[EVR_TIME_W+EVR_FAULT_W+:PHASES];
  assign slot_o = slot_q;
  assign count_o = count_q;

endmodule
