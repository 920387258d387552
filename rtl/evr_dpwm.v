module evr_dpwm #(
    parameter integer PHASES = 8
) (
    clk,
    rst_n,
    cmd_duty_i,
    cmd_vld_i,
    cfg_period_i,
    cfg_min_on_i,
    cfg_min_off_i,
    cfg_installed_i,
    phase_mask_i,
    phase_offset_i,
    switch_i,
    kill_i,
    lowside_i,
    phase_fault_i,
    bal_end_i,
    bal_off_i,
    tre_allon_i,
    tre_alloff_i,
    pwm_o,
    pwm_en_o,
    fine_o,
    dpwm_load_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"

  localparam integer PERIOD_MIN = 32;
  localparam [EVR_COARSE_W-1:0] PERIOD_FLOOR = PERIOD_MIN[EVR_COARSE_W-1:0];
  localparam [EVR_COARSE_W-1:0] PERIOD_RESET = EVR_PWM_PERIOD_RESET[EVR_COARSE_W-1:0];
  localparam [EVR_MINTIME_W-1:0] MINTIME_FLOOR = {{(EVR_MINTIME_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire [PHASES*EVR_DUTY_W-1:0] cmd_duty_i;
  input wire cmd_vld_i;
  input wire [EVR_COARSE_W-1:0] cfg_period_i;
  input wire [EVR_MINTIME_W-1:0] cfg_min_on_i;
  input wire [EVR_MINTIME_W-1:0] cfg_min_off_i;
  input wire [PHASES-1:0] cfg_installed_i;
  input wire [PHASES-1:0] phase_mask_i;
  input wire [PHASES*EVR_COARSE_W-1:0] phase_offset_i;
  input wire switch_i;
  input wire kill_i;
  input wire [PHASES-1:0] lowside_i;
  input wire [PHASES-1:0] phase_fault_i;
  input wire [PHASES-1:0] bal_end_i;
  input wire [PHASES-1:0] bal_off_i;
  input wire tre_allon_i;
  input wire tre_alloff_i;
  output wire [PHASES-1:0] pwm_o;
  output wire [PHASES-1:0] pwm_en_o;
  output wire [PHASES*EVR_FINE_W-1:0] fine_o;
  output wire dpwm_load_o;

  reg counting_q;
  reg [EVR_COARSE_W-1:0] count_q;
  reg [EVR_COARSE_W-1:0] period_q;
  reg load_q;
  reg [PHASES*EVR_DUTY_W-1:0] duty_q;

  wire [EVR_COARSE_W-1:0] count_plus;
  wire wrap;
  wire [EVR_COARSE_W-1:0] period_next;
  wire [EVR_MINTIME_W-1:0] min_on;
  wire [EVR_MINTIME_W-1:0] min_off;
  wire [EVR_COARSE_W-1:0] window_min;
  wire [EVR_COARSE_W-1:0] end_margin;

  // limits, zero minimum times act as one clock
  assign period_next = (cfg_period_i < PERIOD_FLOOR) ? PERIOD_FLOOR : cfg_period_i;
  assign min_on = (cfg_min_on_i == {EVR_MINTIME_W{1'b0}}) ? MINTIME_FLOOR : cfg_min_on_i;
  assign min_off = (cfg_min_off_i == {EVR_MINTIME_W{1'b0}}) ? MINTIME_FLOOR : cfg_min_off_i;
  assign window_min = {1'b0, min_on} + {1'b0, min_off};
  assign end_margin = {1'b0, min_off} + 1'b1;

  // period counter
  // the first clock after reset only takes the period, so P is the value cfg_period_i holds
  // at reset release
  assign count_plus = count_q + 1'b1;
  assign wrap = count_plus == period_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting_q <= 1'b0;
      count_q <= {EVR_COARSE_W{1'b0}};
      period_q <= PERIOD_RESET;
    end else if (!counting_q) begin
      counting_q <= 1'b1;
      period_q   <= period_next;
    end else if (wrap) begin
      count_q  <= {EVR_COARSE_W{1'b0}};
      period_q <= period_next;
    end else begin
      count_q <= count_plus;
    end
  end

  // duty registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      duty_q <= {(PHASES * EVR_DUTY_W) {1'b0}};
    end else begin
      load_q <= cmd_vld_i;
      if (cmd_vld_i) begin
        duty_q <= cmd_duty_i;
      end
    end
  end

  assign dpwm_load_o = load_q;

  // channels
  genvar k;
  generate
    for (k = 0; k < PHASES; k = k + 1) begin : g_ch
      evr_dpwm_ch u_ch (
          .clk(clk),
          .rst_n(rst_n),
          .counting_i(counting_q),
          .count_i(count_q),
          .period_i(period_q),
          .min_on_i(min_on),
          .min_off_i(min_off),
          .window_min_i(window_min),
          .end_margin_i(end_margin),
          .duty_i(duty_q[k*EVR_DUTY_W+:EVR_DUTY_W]),
          .offset_i(phase_offset_i[k*EVR_COARSE_W+:EVR_COARSE_W]),
          .mask_i(phase_mask_i[k]),
          .installed_i(cfg_installed_i[k]),
          .fault_i(phase_fault_i[k]),
          .switch_i(switch_i),
          .kill_i(kill_i),
          .lowside_i(lowside_i[k]),
          .bal_end_i(bal_end_i[k]),
          .bal_off_i(bal_off_i[k]),
          .allon_i(tre_allon_i),
          .alloff_i(tre_alloff_i),
          .pwm_o(pwm_o[k]),
          .pwm_en_o(pwm_en_o[k]),
          .fine_o(fine_o[k*EVR_FINE_W+:EVR_FINE_W])
      );
    end
  endgenerate

endmodule
