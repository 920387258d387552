module evr_regs_decode #(
    parameter integer PHASES = 8
) (
    rst_n,
    bus_rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    prdata,
    pready,
    pslverr,
    pending_i,
    shadow_rdata_i,
    derived_rdata_i,
    live_rdata_i,
    adc_iph_i,
    tlm_rdata_i,
    write_ok_o,
    read_ok_o,
    word_addr_o,
    cfg_space_o,
    tlm_rd_o,
    global_hit_o,
    global_index_o,
    bank_hit_o,
    bank_set_o,
    bank_word_o,
    derived_set_o,
    derived_word_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"
  `include "evr_sig.vh"

  localparam integer SHADOW_COEF_STRIDE = 32;
  localparam integer SHADOW_COEF_WORDS = EVR_DERIVED_WORDS;

  // address space
  localparam integer WORD_BYTES = EVR_DATA_W / 8;
  localparam integer WORD_SHIFT = $clog2(WORD_BYTES);
  localparam integer INDEX_W = EVR_ADDR_W - WORD_SHIFT;
  localparam integer GLOBAL_WORDS = EVR_GLOBAL_WORDS;
  localparam integer GLOBAL_INDEX_W = $clog2(GLOBAL_WORDS);
  localparam integer BANK_SET_W = $clog2(EVR_BANK_SETS);
  localparam integer BANK_WORD_W = $clog2(EVR_BANK_STRIDE / WORD_BYTES);
  localparam integer BANK_SPAN = EVR_BANK_SETS * EVR_BANK_STRIDE / WORD_BYTES;
  localparam integer LOG_SPAN = EVR_LOG_ENTRIES * EVR_LOG_STRIDE / WORD_BYTES;
  localparam integer SHADOW_COEF_SPAN = EVR_BANK_SETS * SHADOW_COEF_STRIDE / WORD_BYTES;
  localparam integer SHADOW_COEF_WORD_W = $clog2(SHADOW_COEF_STRIDE / WORD_BYTES);
  localparam integer TLM_SPAN = byte_offset(EVR_TLM_CTRL_ADDR, EVR_LOCKS_ADDR) / WORD_BYTES + 1;
  localparam integer CFG_SPAN = byte_offset(EVR_CFG_BASE_ADDR, EVR_CFG_LAST_ADDR) / WORD_BYTES + 1;
  localparam integer IPH_INDEX_W = (PHASES > 1) ? $clog2(PHASES) : 1;

  // apb3 and resets
  input wire rst_n;
  input wire bus_rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [EVR_ADDR_W-1:0] paddr;
  output reg [EVR_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // read sources
  input wire pending_i;
  input wire [EVR_DATA_W-1:0] shadow_rdata_i;
  input wire [EVR_DATA_W-1:0] derived_rdata_i;
  input wire [EVR_DATA_W-1:0] live_rdata_i;
  input wire [PHASES*EVR_IPH_W-1:0] adc_iph_i;
  input wire [EVR_DATA_W-1:0] tlm_rdata_i;

  // decoded transfer
  output wire write_ok_o;
  output wire read_ok_o;
  output wire [EVR_ADDR_W-1:0] word_addr_o;
  output wire cfg_space_o;
  output wire tlm_rd_o;
  output wire global_hit_o;
  output wire [GLOBAL_INDEX_W-1:0] global_index_o;
  output wire bank_hit_o;
  output wire [BANK_SET_W-1:0] bank_set_o;
  output wire [BANK_WORD_W-1:0] bank_word_o;
  output wire [BANK_SET_W-1:0] derived_set_o;
  output wire [SHADOW_COEF_WORD_W-1:0] derived_word_o;

  function integer byte_offset;
    input [EVR_ADDR_W-1:0] base;
    input [EVR_ADDR_W-1:0] addr;
    reg [EVR_ADDR_W-1:0] distance;
    begin
      distance = addr - base;
      byte_offset = 0;
      byte_offset[EVR_ADDR_W-1:0] = distance;
    end
  endfunction

  // address decode
  wire [INDEX_W-1:0] word_index = paddr[EVR_ADDR_W-1:WORD_SHIFT];
  wire [EVR_ADDR_W-1:0] word_addr = {word_index, {WORD_SHIFT{1'b0}}};
  wire [INDEX_W-1:0] global_offset = word_index - EVR_CFG_BASE_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [INDEX_W-1:0] bank_offset = word_index - EVR_BANK_BASE_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [INDEX_W-1:0] iph_offset = word_index - EVR_IPH_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [INDEX_W-1:0] tlm_offset = word_index - EVR_TLM_CTRL_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [INDEX_W-1:0] log_offset = word_index - EVR_LOG_BASE_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [INDEX_W-1:0] shadow_coef_offset =
      word_index - EVR_SHADOW_COEF_ADDR[EVR_ADDR_W-1:WORD_SHIFT];
  wire [BANK_WORD_W-1:0] bank_word = bank_offset[BANK_WORD_W-1:0];
  wire [IPH_INDEX_W-1:0] iph_index = iph_offset[IPH_INDEX_W-1:0];
  wire [SHADOW_COEF_WORD_W-1:0] derived_word = shadow_coef_offset[SHADOW_COEF_WORD_W-1:0];

  wire misaligned = |paddr[WORD_SHIFT-1:0];
  wire global_hit = global_offset < GLOBAL_WORDS[INDEX_W-1:0];
  wire bank_hit = bank_offset < BANK_SPAN[INDEX_W-1:0] &&
      bank_word < EVR_BANK_WORDS[BANK_WORD_W-1:0];
  wire iph_hit = iph_offset < PHASES[INDEX_W-1:0];
  wire tlm_hit = tlm_offset < TLM_SPAN[INDEX_W-1:0];
  wire log_hit = log_offset < LOG_SPAN[INDEX_W-1:0];
  wire shadow_coef_hit = shadow_coef_offset < SHADOW_COEF_SPAN[INDEX_W-1:0] &&
      derived_word < SHADOW_COEF_WORDS[SHADOW_COEF_WORD_W-1:0];
  wire cfg_space = global_offset < CFG_SPAN[INDEX_W-1:0];
  reg live_hit;

  always @(*) begin
    case (word_addr)
      EVR_ID_ADDR, EVR_BUILD_ADDR, EVR_CTRL_ADDR, EVR_COMMIT_ADDR, EVR_STATUS_ADDR,
      EVR_FAULT_ADDR, EVR_WARN_ADDR, EVR_IRQ_FAULT_EN_ADDR, EVR_IRQ_WARN_EN_ADDR,
      EVR_PHASE_FAULT_ADDR, EVR_ADC_CAUSE_ADDR, EVR_ERR_ADDR, EVR_VOUT_ADDR, EVR_VIN_ADDR,
      EVR_IOUT_ADDR, EVR_TEMP_ADDR, EVR_DAC_ADDR, EVR_DUTY_ADDR, EVR_REF_ADDR,
      EVR_HICCUP_COUNT_ADDR:
      live_hit = 1'b1;
      default: live_hit = 1'b0;
    endcase
  end

  wire mapped = live_hit || iph_hit || tlm_hit || log_hit || shadow_coef_hit || global_hit ||
      bank_hit;

  // transfer checks
  wire access = psel && penable && bus_rst_n;
  wire refused = misaligned || !mapped || (pwrite && cfg_space && pending_i);
  wire read_ok = access && !pwrite && rst_n && !refused;

  assign pready = 1'b1;
  assign pslverr = access && (!rst_n || refused);
  assign write_ok_o = access && pwrite && rst_n && !refused;
  assign read_ok_o = read_ok;

  assign word_addr_o = word_addr;
  assign cfg_space_o = cfg_space;
  assign global_hit_o = global_hit;
  assign global_index_o = global_offset[GLOBAL_INDEX_W-1:0];
  assign bank_hit_o = bank_hit;
  assign bank_set_o = bank_offset[BANK_WORD_W+:BANK_SET_W];
  assign bank_word_o = bank_word;
  assign derived_set_o = shadow_coef_offset[SHADOW_COEF_WORD_W+:BANK_SET_W];
  assign derived_word_o = derived_word;

  // read data
  wire tlm_data_hit = (tlm_hit && word_addr != EVR_TLM_CTRL_ADDR) || log_hit;

  assign tlm_rd_o = read_ok && tlm_data_hit;

  reg [EVR_IPH_W-1:0] iph_value;
  integer index;

  always @(*) begin
    iph_value = 0;
    for (index = 0; index < PHASES; index = index + 1) begin
      if (iph_index == index[IPH_INDEX_W-1:0]) begin
        iph_value = adc_iph_i[index*EVR_IPH_W+:EVR_IPH_W];
      end
    end
  end

  // the derated set's shadow words share their addresses with the fault log, which keeps them
  always @(*) begin
    if (!read_ok) begin
      prdata = 0;
    end else if (global_hit || bank_hit) begin
      prdata = shadow_rdata_i;
    end else if (iph_hit) begin
      prdata = {{(EVR_DATA_W - EVR_IPH_W) {iph_value[EVR_IPH_W-1]}}, iph_value};
    end else if (shadow_coef_hit && !log_hit) begin
      prdata = derived_rdata_i;
    end else if (tlm_data_hit) begin
      prdata = tlm_rdata_i;
    end else begin
      prdata = live_rdata_i;
    end
  end

endmodule
