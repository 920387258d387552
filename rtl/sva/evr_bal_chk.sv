module evr_bal_chk #(
    parameter integer PHASES = 8
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [         15:0] cmd_duty_i,
    input wire                 cmd_vld_i,
    input wire [   PHASES-1:0] phase_mask_i,
    input wire                 cfg_balance_i,
    input wire [          5:0] cfg_bal_limit_i,
    input wire [ PHASES*7-1:0] trim,
    input wire [PHASES*16-1:0] bal_duty_o,
    input wire                 bal_vld_o,
    input wire [   PHASES-1:0] bal_end_o,
    input wire [   PHASES-1:0] bal_off_o
);

  localparam integer TRIM_W = 7;
  localparam integer TRIM_MAX = 61;
  localparam integer DUTY_MAX = 65535;

  // properties read ports only: the simulator used for coverage samples a
  // checker's own nets after the clock edge, which shifts $past and $stable
  function automatic [5:0] cap(input [5:0] limit);
    cap = (limit > 6'(TRIM_MAX)) ? 6'(TRIM_MAX) : limit;
  endfunction

  function automatic [17:0] band_low(input [15:0] duty, input [5:0] limit);
    reg [27:0] scaled;
    begin
      scaled   = 28'(duty) * 28'(11'd1024 - 11'(cap(limit)));
      band_low = (scaled < 28'd2048) ? 18'd0 : 18'(scaled >> 10) - 18'd1;
    end
  endfunction

  function automatic [17:0] band_high(input [15:0] duty, input [5:0] limit);
    reg [27:0] scaled;
    begin
      scaled = 28'(duty) * 28'(11'd1024 + 11'(cap(limit)));
      band_high = (18'(scaled >> 10) >= 18'(DUTY_MAX)) ? 18'(DUTY_MAX) : 18'(scaled >> 10) + 18'd1;
    end
  endfunction

  // the trim in effect is registered, so a command may still use the limit of the clock before
  function automatic [5:0] wider(input [5:0] now_limit, input [5:0] last_limit);
    wider = (cap(now_limit) > cap(last_limit)) ? now_limit : last_limit;
  endfunction

  // command strobe
  a_vld_follows_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_vld_i |=> bal_vld_o);
  a_vld_only_after_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) bal_vld_o |-> $past(cmd_vld_i));

  genvar k;
  generate
    for (k = 0; k < PHASES; k = k + 1) begin : g_phase
      // trims inside the limit, zero when idle or balance is off
      a_trim_in_limit :
      assert property (@(posedge clk) disable iff (!rst_n) ($signed(
          trim[k*TRIM_W+:TRIM_W]
      ) <= $signed(
          {1'b0, cap(cfg_bal_limit_i)}
      )) && ($signed(
          trim[k*TRIM_W+:TRIM_W]
      ) >= -$signed(
          {1'b0, cap(cfg_bal_limit_i)}
      )));
      a_idle_trim_zero :
      assert property (@(posedge clk) disable iff (!rst_n) !phase_mask_i[k] |-> (trim[k*TRIM_W+:TRIM_W] == 0));
      a_trim_zero_without_balance :
      assert property (@(posedge clk) disable iff (!rst_n) !cfg_balance_i |-> (trim[k*TRIM_W+:TRIM_W] == 0));

      // trimmed command
      a_duty_in_band :
      assert property (@(posedge clk) disable iff (!rst_n)
          cmd_vld_i |=>
          (18'(bal_duty_o[k*16+:16]) >= band_low(
          $past(cmd_duty_i), wider($past(cfg_bal_limit_i), $past(cfg_bal_limit_i, 2))
      )) && (18'(bal_duty_o[k*16+:16]) <= band_high(
          $past(cmd_duty_i), wider($past(cfg_bal_limit_i), $past(cfg_bal_limit_i, 2))
      )));
      a_duty_held :
      assert property (@(posedge clk) disable iff (!rst_n) !cmd_vld_i |=> $stable(
          bal_duty_o[k*16+:16]
      ));

      // flags only on phases that were active
      a_end_active :
      assert property (@(posedge clk) disable iff (!rst_n) bal_end_o[k] |-> $past(phase_mask_i[k]));
      a_off_active :
      assert property (@(posedge clk) disable iff (!rst_n) bal_off_o[k] |-> $past(phase_mask_i[k]));
    end
  endgenerate

endmodule

bind evr_bal evr_bal_chk #(
    .PHASES(PHASES)
) u_bal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_duty_i(cmd_duty_i),
    .cmd_vld_i(cmd_vld_i),
    .phase_mask_i(phase_mask_i),
    .cfg_balance_i(cfg_balance_i),
    .cfg_bal_limit_i(cfg_bal_limit_i),
    .trim(trim),
    .bal_duty_o(bal_duty_o),
    .bal_vld_o(bal_vld_o),
    .bal_end_o(bal_end_o),
    .bal_off_o(bal_off_o)
);
