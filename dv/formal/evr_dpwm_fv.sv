module evr_dpwm_fv #(
    parameter integer PHASES = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              kill_i,
    input wire              kill_next_i,
    input wire [PHASES-1:0] phase_fault_i,
    input wire [PHASES-1:0] phase_fault_next_i,
    input wire [PHASES-1:0] cfg_installed_i,
    input wire [PHASES-1:0] installed_next_i,
    input wire [PHASES-1:0] pwm_o,
    input wire [PHASES-1:0] pwm_en_o
);

  reg               past_valid = 1'b0;
  reg               past_kill;
  reg               past_kill_next;
  reg  [PHASES-1:0] past_fault_next;
  reg  [PHASES-1:0] past_installed_next;
  reg  [PHASES-1:0] past_stop;
  reg  [PHASES-1:0] past_pwm;
  reg  [PHASES-1:0] past_enable;

  wire [PHASES-1:0] stop;
  wire [PHASES-1:0] rose;
  wire [PHASES-1:0] enable_rose;

  assign stop = {PHASES{kill_i}} | phase_fault_i | ~cfg_installed_i;
  assign rose = pwm_o & ~past_pwm;
  assign enable_rose = pwm_en_o & ~past_enable;

  always @(posedge clk) begin
    past_valid <= rst_n;
    past_kill <= kill_i && rst_n;
    past_kill_next <= kill_next_i;
    past_fault_next <= phase_fault_next_i;
    past_installed_next <= installed_next_i;
    past_stop <= stop;
    past_pwm <= pwm_o;
    past_enable <= pwm_en_o;
  end

  // the next-edge inputs hold what the stops take at the next edge, as the top drives them
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assume (kill_i == past_kill_next);
      assume (phase_fault_i == past_fault_next);
      assume (cfg_installed_i == past_installed_next);
    end
  end

  // a kill holds every pwm low from the next clock
  always @(posedge clk) begin
    if (rst_n && past_valid && past_kill) assert (pwm_o == {PHASES{1'b0}});
  end

  // no pwm rises at an edge at which a kill, a phase fault or an installed clear is latched,
  // and no enable rises at the edge at which such a stop latches
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert ((rose & stop) == {PHASES{1'b0}});
      assert ((enable_rose & stop & ~past_stop) == {PHASES{1'b0}});
    end
  end

endmodule

bind evr_dpwm evr_dpwm_fv #(
    .PHASES(PHASES)
) u_dpwm_fv (
    .clk(clk),
    .rst_n(rst_n),
    .kill_i(kill_i),
    .kill_next_i(kill_next_i),
    .phase_fault_i(phase_fault_i),
    .phase_fault_next_i(phase_fault_next_i),
    .cfg_installed_i(cfg_installed_i),
    .installed_next_i(installed_next_i),
    .pwm_o(pwm_o),
    .pwm_en_o(pwm_en_o)
);
