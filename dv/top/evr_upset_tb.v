`timescale 1ns / 1ps

module evr_upset_tb;

  localparam integer PHASES = 8;

  // shared clock, resets, pin and bus inputs
  reg clk;
  reg rst_n;
  reg presetn;
  reg en_pin_i;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;

  // upset-free twin
  wire [31:0] ref_prdata;
  wire ref_pready;
  wire ref_pslverr;
  wire ref_adc_err_start_o;
  reg [8:0] ref_adc_err_code_i;
  reg ref_adc_err_valid_i;
  wire ref_adc_vout_start_o;
  reg [11:0] ref_adc_vout_code_i;
  reg ref_adc_vout_valid_i;
  wire ref_adc_vin_start_o;
  reg [9:0] ref_adc_vin_code_i;
  reg ref_adc_vin_valid_i;
  wire ref_adc_iph_start_o;
  wire [2:0] ref_adc_iph_sel_o;
  reg [9:0] ref_adc_iph_code_i;
  reg [2:0] ref_adc_iph_tag_i;
  reg ref_adc_iph_valid_i;
  wire ref_adc_temp_start_o;
  reg [9:0] ref_adc_temp_code_i;
  reg ref_adc_temp_valid_i;
  wire [11:0] ref_dac_code_o;
  wire [PHASES-1:0] ref_pwm_o;
  wire [PHASES-1:0] ref_pwm_en_o;
  wire [5*PHASES-1:0] ref_fine_o;
  wire ref_pgood_o;
  wire ref_irq_o;
  wire ref_fault_n_o;

  // twin that takes the upsets
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire dut_adc_err_start_o;
  reg [8:0] dut_adc_err_code_i;
  reg dut_adc_err_valid_i;
  wire dut_adc_vout_start_o;
  reg [11:0] dut_adc_vout_code_i;
  reg dut_adc_vout_valid_i;
  wire dut_adc_vin_start_o;
  reg [9:0] dut_adc_vin_code_i;
  reg dut_adc_vin_valid_i;
  wire dut_adc_iph_start_o;
  wire [2:0] dut_adc_iph_sel_o;
  reg [9:0] dut_adc_iph_code_i;
  reg [2:0] dut_adc_iph_tag_i;
  reg dut_adc_iph_valid_i;
  wire dut_adc_temp_start_o;
  reg [9:0] dut_adc_temp_code_i;
  reg dut_adc_temp_valid_i;
  wire [11:0] dut_dac_code_o;
  wire [PHASES-1:0] dut_pwm_o;
  wire [PHASES-1:0] dut_pwm_en_o;
  wire [5*PHASES-1:0] dut_fine_o;
  wire dut_pgood_o;
  wire dut_irq_o;
  wire dut_fault_n_o;

  evr_top u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(ref_prdata),
      .pready(ref_pready),
      .pslverr(ref_pslverr),
      .en_pin_i(en_pin_i),
      .adc_err_start_o(ref_adc_err_start_o),
      .adc_err_code_i(ref_adc_err_code_i),
      .adc_err_valid_i(ref_adc_err_valid_i),
      .adc_vout_start_o(ref_adc_vout_start_o),
      .adc_vout_code_i(ref_adc_vout_code_i),
      .adc_vout_valid_i(ref_adc_vout_valid_i),
      .adc_vin_start_o(ref_adc_vin_start_o),
      .adc_vin_code_i(ref_adc_vin_code_i),
      .adc_vin_valid_i(ref_adc_vin_valid_i),
      .adc_iph_start_o(ref_adc_iph_start_o),
      .adc_iph_sel_o(ref_adc_iph_sel_o),
      .adc_iph_code_i(ref_adc_iph_code_i),
      .adc_iph_tag_i(ref_adc_iph_tag_i),
      .adc_iph_valid_i(ref_adc_iph_valid_i),
      .adc_temp_start_o(ref_adc_temp_start_o),
      .adc_temp_code_i(ref_adc_temp_code_i),
      .adc_temp_valid_i(ref_adc_temp_valid_i),
      .dac_code_o(ref_dac_code_o),
      .pwm_o(ref_pwm_o),
      .pwm_en_o(ref_pwm_en_o),
      .fine_o(ref_fine_o),
      .pgood_o(ref_pgood_o),
      .irq_o(ref_irq_o),
      .fault_n_o(ref_fault_n_o)
  );

  evr_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .en_pin_i(en_pin_i),
      .adc_err_start_o(dut_adc_err_start_o),
      .adc_err_code_i(dut_adc_err_code_i),
      .adc_err_valid_i(dut_adc_err_valid_i),
      .adc_vout_start_o(dut_adc_vout_start_o),
      .adc_vout_code_i(dut_adc_vout_code_i),
      .adc_vout_valid_i(dut_adc_vout_valid_i),
      .adc_vin_start_o(dut_adc_vin_start_o),
      .adc_vin_code_i(dut_adc_vin_code_i),
      .adc_vin_valid_i(dut_adc_vin_valid_i),
      .adc_iph_start_o(dut_adc_iph_start_o),
      .adc_iph_sel_o(dut_adc_iph_sel_o),
      .adc_iph_code_i(dut_adc_iph_code_i),
      .adc_iph_tag_i(dut_adc_iph_tag_i),
      .adc_iph_valid_i(dut_adc_iph_valid_i),
      .adc_temp_start_o(dut_adc_temp_start_o),
      .adc_temp_code_i(dut_adc_temp_code_i),
      .adc_temp_valid_i(dut_adc_temp_valid_i),
      .dac_code_o(dut_dac_code_o),
      .pwm_o(dut_pwm_o),
      .pwm_en_o(dut_pwm_en_o),
      .fine_o(dut_fine_o),
      .pgood_o(dut_pgood_o),
      .irq_o(dut_irq_o),
      .fault_n_o(dut_fault_n_o)
  );

  // the upset twin carries deliberate state corruption, so its bound
  // checkers are turned off and the campaign judges it instead
  initial $assertoff(0, u_dut);

endmodule
