module evr_dpwm_fv #(
    parameter integer PHASES = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              kill_i,
    input wire [PHASES-1:0] pwm_o
);

  reg past_valid = 1'b0;
  reg past_kill;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_kill <= kill_i && rst_n;
  end

  // a kill holds every pwm low from the next clock
  always @(posedge clk) begin
    if (rst_n && past_valid && past_kill) assert (pwm_o == {PHASES{1'b0}});
  end

endmodule

bind evr_dpwm evr_dpwm_fv #(
    .PHASES(PHASES)
) u_dpwm_fv (
    .clk(clk),
    .rst_n(rst_n),
    .kill_i(kill_i),
    .pwm_o(pwm_o)
);
