module evr_regs_status #(
    parameter integer PHASES  = 8,
    parameter integer HAS_RPR = 1,
    parameter integer HAS_TRE = 1
) (
    clk,
    rst_n,
    write_ok_i,
    word_addr_i,
    wdata_i,
    regs_en_i,
    pending_i,
    refused_i,
    scrub_repair_i,
    regs_tmr_err_i,
    rpr_lock_i,
    tre_active_i,
    prot_run_i,
    prot_pgood_i,
    prot_enable_i,
    prot_uvlo_i,
    prot_discharge_i,
    prot_fault_i,
    prot_phase_fault_i,
    prot_warn_i,
    prot_hiccup_count_i,
    prot_tmr_err_i,
    phmgr_tmr_err_i,
    ref_tmr_err_i,
    rpr_tmr_err_i,
    rpr_violation_i,
    rpr_reject_i,
    rpr_rollback_evt_i,
    tre_warn_i,
    pid_state_err_i,
    phmgr_count_i,
    phmgr_mask_i,
    adc_cause_i,
    adc_warn_i,
    adc_err_i,
    adc_vout_i,
    adc_vin_i,
    adc_itot_i,
    adc_temp_i,
    ref_dac_i,
    ref_value_i,
    pid_duty_i,
    pid_vld_i,
    fault_clr_o,
    phase_fault_clr_o,
    tlm_clear_o,
    tlm_window_o,
    irq_o,
    live_rdata_o
);

  `include "evr_formats.vh"
  `include "evr_states.vh"
  `include "evr_regmap.vh"

  localparam integer PROT_WARN_W = 3;
  localparam integer HICCUP_COUNT_W = EVR_HICCUP_COUNT_W;

  input wire clk;
  input wire rst_n;

  // decoded write and the state of the commit side
  input wire write_ok_i;
  input wire [EVR_ADDR_W-1:0] word_addr_i;
  input wire [EVR_DATA_W-1:0] wdata_i;
  input wire regs_en_i;
  input wire pending_i;
  input wire refused_i;
  input wire scrub_repair_i;
  input wire regs_tmr_err_i;

  // status sources
  input wire rpr_lock_i;
  input wire tre_active_i;
  input wire [EVR_RUN_W-1:0] prot_run_i;
  input wire prot_pgood_i;
  input wire prot_enable_i;
  input wire prot_uvlo_i;
  input wire prot_discharge_i;
  input wire [EVR_FAULT_W-1:0] prot_fault_i;
  input wire [PHASES-1:0] prot_phase_fault_i;
  input wire [PROT_WARN_W-1:0] prot_warn_i;
  input wire [HICCUP_COUNT_W-1:0] prot_hiccup_count_i;
  input wire prot_tmr_err_i;
  input wire phmgr_tmr_err_i;
  input wire ref_tmr_err_i;
  input wire rpr_tmr_err_i;
  input wire rpr_violation_i;
  input wire rpr_reject_i;
  input wire rpr_rollback_evt_i;
  input wire tre_warn_i;
  input wire pid_state_err_i;
  input wire [EVR_STATUS_COUNT_W-1:0] phmgr_count_i;
  input wire [PHASES-1:0] phmgr_mask_i;
  input wire [EVR_ADC_CAUSE_W-1:0] adc_cause_i;
  input wire [7:0] adc_warn_i;

  // live samples
  input wire [EVR_ERR_W-1:0] adc_err_i;
  input wire [EVR_VOUT_W-1:0] adc_vout_i;
  input wire [EVR_VIN_W-1:0] adc_vin_i;
  input wire [EVR_ITOT_W-1:0] adc_itot_i;
  input wire [EVR_TEMP_W-1:0] adc_temp_i;
  input wire [EVR_DAC_W-1:0] ref_dac_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_DUTY_W-1:0] pid_duty_i;
  input wire pid_vld_i;

  output reg [EVR_FAULT_W-1:0] fault_clr_o;
  output reg [PHASES-1:0] phase_fault_clr_o;
  output reg tlm_clear_o;
  output wire [EVR_TLM_CTRL_WINDOW_W-1:0] tlm_window_o;
  output reg irq_o;
  output reg [EVR_DATA_W-1:0] live_rdata_o;

  wire fault_write = write_ok_i && word_addr_i == EVR_FAULT_ADDR;
  wire warn_write = write_ok_i && word_addr_i == EVR_WARN_ADDR;
  wire irq_fault_en_write = write_ok_i && word_addr_i == EVR_IRQ_FAULT_EN_ADDR;
  wire irq_warn_en_write = write_ok_i && word_addr_i == EVR_IRQ_WARN_EN_ADDR;
  wire phase_fault_write = write_ok_i && word_addr_i == EVR_PHASE_FAULT_ADDR;
  wire tlm_ctrl_write = write_ok_i && word_addr_i == EVR_TLM_CTRL_ADDR;

  // control and status registers
  reg [EVR_FAULT_W-1:0] irq_fault_en_q;
  reg [EVR_WARN_W-1:0] irq_warn_en_q;
  reg [EVR_WARN_W-1:0] warn_q;
  reg [EVR_ADC_CAUSE_W-1:0] adc_cause_q;
  reg adc_fault_q;
  reg [EVR_DUTY_W-1:0] duty_q;
  reg [EVR_TLM_CTRL_WINDOW_W-1:0] tlm_window_q;
  reg [EVR_WARN_W-1:0] warn_event;

  always @(*) begin
    warn_event = 0;
    warn_event[EVR_WARN_ERR_REPEAT_LSB+:8] = adc_warn_i;
    warn_event[EVR_WARN_OT_LSB] = prot_warn_i[0];
    warn_event[EVR_WARN_UVLO_LSB] = prot_warn_i[1];
    warn_event[EVR_WARN_HICCUP_LSB] = prot_warn_i[2];
    warn_event[EVR_WARN_SCRUB_LSB] = scrub_repair_i;
    warn_event[EVR_WARN_VIOLATION_LSB] = rpr_violation_i;
    warn_event[EVR_WARN_REJECT_LSB] = rpr_reject_i;
    warn_event[EVR_WARN_ROLLBACK_LSB] = rpr_rollback_evt_i;
    warn_event[EVR_WARN_TRANSIENT_LSB] = tre_warn_i;
    warn_event[EVR_WARN_STATE_LSB] = pid_state_err_i;
    warn_event[EVR_WARN_CFG_ERR_LSB] = refused_i;
    warn_event[EVR_WARN_TMR_LSB] = prot_tmr_err_i || phmgr_tmr_err_i || ref_tmr_err_i ||
        rpr_tmr_err_i || regs_tmr_err_i;
  end

  wire adc_fault_end = adc_fault_q && !prot_fault_i[EVR_FAULT_ADC_LSB];
  wire [EVR_WARN_W-1:0] warn_clear = warn_write ? wdata_i[EVR_WARN_W-1:0] : {EVR_WARN_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_fault_en_q <= 0;
      irq_warn_en_q <= 0;
      warn_q <= 0;
      adc_cause_q <= 0;
      adc_fault_q <= 1'b0;
      duty_q <= 0;
      tlm_window_q <= EVR_TLM_CTRL_RESET[EVR_TLM_CTRL_WINDOW_LSB+:EVR_TLM_CTRL_WINDOW_W];
      fault_clr_o <= 0;
      phase_fault_clr_o <= 0;
      tlm_clear_o <= 1'b0;
      irq_o <= 1'b0;
    end else begin
      if (irq_fault_en_write) begin
        irq_fault_en_q <= wdata_i[EVR_FAULT_W-1:0];
      end
      if (irq_warn_en_write) begin
        irq_warn_en_q <= wdata_i[EVR_WARN_W-1:0];
      end
      warn_q <= (warn_q & ~warn_clear) | warn_event;
      adc_cause_q <= (adc_fault_end ? {EVR_ADC_CAUSE_W{1'b0}} : adc_cause_q) | adc_cause_i;
      adc_fault_q <= prot_fault_i[EVR_FAULT_ADC_LSB];
      if (pid_vld_i) begin
        duty_q <= pid_duty_i;
      end
      if (tlm_ctrl_write) begin
        tlm_window_q <= wdata_i[EVR_TLM_CTRL_WINDOW_LSB+:EVR_TLM_CTRL_WINDOW_W];
      end
      fault_clr_o <= fault_write ? wdata_i[EVR_FAULT_W-1:0] : {EVR_FAULT_W{1'b0}};
      phase_fault_clr_o <= phase_fault_write ? wdata_i[PHASES-1:0] : {PHASES{1'b0}};
      tlm_clear_o <= tlm_ctrl_write && wdata_i[EVR_TLM_CTRL_CLEAR_LSB];
      irq_o <= |(prot_fault_i & irq_fault_en_q) || |(warn_q & irq_warn_en_q);
    end
  end

  // live read values
  always @(*) begin
    live_rdata_o = 0;
    case (word_addr_i)
      EVR_ID_ADDR: live_rdata_o = EVR_ID_VALUE;
      EVR_BUILD_ADDR: begin
        live_rdata_o[EVR_BUILD_PHASES_LSB+:EVR_BUILD_PHASES_W] = PHASES[EVR_BUILD_PHASES_W-1:0];
        live_rdata_o[EVR_BUILD_HAS_RPR_LSB] = HAS_RPR != 0;
        live_rdata_o[EVR_BUILD_HAS_TRE_LSB] = HAS_TRE != 0;
      end
      EVR_CTRL_ADDR: live_rdata_o[EVR_CTRL_EN_LSB] = regs_en_i;
      EVR_COMMIT_ADDR: live_rdata_o[EVR_COMMIT_PENDING_LSB] = pending_i;
      EVR_STATUS_ADDR: begin
        live_rdata_o[EVR_STATUS_RUN_LSB+:EVR_STATUS_RUN_W] = prot_run_i;
        live_rdata_o[EVR_STATUS_PGOOD_LSB] = prot_pgood_i;
        live_rdata_o[EVR_STATUS_ENABLE_LSB] = prot_enable_i;
        live_rdata_o[EVR_STATUS_UVLO_LSB] = prot_uvlo_i;
        live_rdata_o[EVR_STATUS_PENDING_LSB] = pending_i;
        live_rdata_o[EVR_STATUS_LOCK_LSB] = rpr_lock_i;
        live_rdata_o[EVR_STATUS_OVERRIDE_LSB] = tre_active_i;
        live_rdata_o[EVR_STATUS_DISCHARGE_LSB] = prot_discharge_i;
        live_rdata_o[EVR_STATUS_COUNT_LSB+:EVR_STATUS_COUNT_W] = phmgr_count_i;
        live_rdata_o[EVR_STATUS_MASK_LSB+:PHASES] = phmgr_mask_i;
      end
      EVR_FAULT_ADDR: live_rdata_o[EVR_FAULT_W-1:0] = prot_fault_i;
      EVR_WARN_ADDR: live_rdata_o[EVR_WARN_W-1:0] = warn_q;
      EVR_IRQ_FAULT_EN_ADDR: live_rdata_o[EVR_FAULT_W-1:0] = irq_fault_en_q;
      EVR_IRQ_WARN_EN_ADDR: live_rdata_o[EVR_WARN_W-1:0] = irq_warn_en_q;
      EVR_PHASE_FAULT_ADDR: live_rdata_o[PHASES-1:0] = prot_phase_fault_i;
      EVR_ADC_CAUSE_ADDR: live_rdata_o[EVR_ADC_CAUSE_W-1:0] = adc_cause_q;
      EVR_ERR_ADDR: live_rdata_o = {{(EVR_DATA_W - EVR_ERR_W) {adc_err_i[EVR_ERR_W-1]}}, adc_err_i};
      EVR_VOUT_ADDR: live_rdata_o[EVR_VOUT_W-1:0] = adc_vout_i;
      EVR_VIN_ADDR: live_rdata_o[EVR_VIN_W-1:0] = adc_vin_i;
      EVR_IOUT_ADDR:
      live_rdata_o = {{(EVR_DATA_W - EVR_ITOT_W) {adc_itot_i[EVR_ITOT_W-1]}}, adc_itot_i};
      EVR_TEMP_ADDR: live_rdata_o[EVR_TEMP_W-1:0] = adc_temp_i;
      EVR_DAC_ADDR: live_rdata_o[EVR_DAC_W-1:0] = ref_dac_i;
      EVR_DUTY_ADDR: live_rdata_o[EVR_DUTY_W-1:0] = duty_q;
      EVR_REF_ADDR: live_rdata_o[EVR_REF_W-1:0] = ref_value_i;
      EVR_HICCUP_COUNT_ADDR: live_rdata_o[HICCUP_COUNT_W-1:0] = prot_hiccup_count_i;
      EVR_TLM_CTRL_ADDR:
      live_rdata_o[EVR_TLM_CTRL_WINDOW_LSB+:EVR_TLM_CTRL_WINDOW_W] = tlm_window_q;
      default: live_rdata_o = 0;
    endcase
  end

  assign tlm_window_o = tlm_window_q;

endmodule
