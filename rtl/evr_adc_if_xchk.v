module evr_adc_if_xchk (
    clk,
    rst_n,
    regulate_i,
    frame_push_i,
    frame_seq_i,
    err_take_i,
    err_seq_i,
    err_code_i,
    err_dac_i,
    vout_take_i,
    vout_seq_i,
    vout_code_i,
    cfg_tol_i,
    cfg_count_i,
    xcheck_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"

  localparam integer SLOTS = 2;
  localparam integer ERR5_W = EVR_ERR_W + 3;
  localparam integer GAP_W = EVR_DAC_W + 1;
  localparam integer DELTA_W = GAP_W + 2;
  localparam integer TOL5_W = EVR_ADC_CFG_XCHK_TOL_W + 3;
  localparam [EVR_ERR_W-1:0] ERR_TOP = EVR_ERR_MAX[EVR_ERR_W-1:0];
  localparam [EVR_ERR_W-1:0] ERR_BOTTOM = EVR_ERR_MIN[EVR_ERR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire regulate_i;
  input wire frame_push_i;
  input wire frame_seq_i;
  input wire err_take_i;
  input wire err_seq_i;
  input wire [EVR_ERR_W-1:0] err_code_i;
  input wire [EVR_DAC_W-1:0] err_dac_i;
  input wire vout_take_i;
  input wire vout_seq_i;
  input wire [EVR_VOUT_W-1:0] vout_code_i;
  input wire [EVR_ADC_CFG_XCHK_TOL_W-1:0] cfg_tol_i;
  input wire [EVR_COUNT_W-1:0] cfg_count_i;
  output wire xcheck_o;

  // one slot per frame parity
  reg [EVR_ERR_W-1:0] err_slot_q[0:SLOTS-1];
  reg [EVR_DAC_W-1:0] dac_slot_q[0:SLOTS-1];
  reg [EVR_VOUT_W-1:0] vout_slot_q[0:SLOTS-1];
  reg [SLOTS-1:0] err_full_q;
  reg [SLOTS-1:0] vout_full_q;

  wire [SLOTS-1:0] ready;
  wire launch;
  wire launch_slot;
  wire [EVR_ERR_W-1:0] launch_err;
  wire signed [ERR5_W-1:0] launch_err_wide;
  integer i;

  reg go_s1_q;
  reg rail_s1_q;
  reg signed [ERR5_W-1:0] err5_s1_q;
  reg signed [GAP_W-1:0] gap_s1_q;

  reg go_s2_q;
  reg rail_s2_q;
  reg signed [DELTA_W-1:0] delta_s2_q;

  reg [TOL5_W-1:0] tol5_q;
  reg [EVR_COUNT_W-1:0] fail_count_q;

  wire signed [DELTA_W-1:0] tol5_wide;
  wire signed [DELTA_W:0] over_high;
  wire signed [DELTA_W:0] over_low;
  wire fail;
  wire judge;
  wire [EVR_COUNT_W-1:0] count_limit;
  wire [EVR_COUNT_W:0] fail_count_inc;
  wire fail_limit;

  // pairing
  assign ready = err_full_q & vout_full_q;
  assign launch = |ready;
  assign launch_slot = ~ready[0];
  assign launch_err = err_slot_q[launch_slot];
  assign launch_err_wide = {{(ERR5_W - EVR_ERR_W) {launch_err[EVR_ERR_W-1]}}, launch_err};

  // a slot is emptied when its frame starts, because every answer of the frame
  // two back has arrived or timed out by then
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_full_q  <= {SLOTS{1'b0}};
      vout_full_q <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        err_slot_q[i]  <= {EVR_ERR_W{1'b0}};
        dac_slot_q[i]  <= {EVR_DAC_W{1'b0}};
        vout_slot_q[i] <= {EVR_VOUT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if ((frame_push_i && (frame_seq_i == i[0])) || (launch && (launch_slot == i[0]))) begin
          err_full_q[i]  <= 1'b0;
          vout_full_q[i] <= 1'b0;
        end else begin
          if (err_take_i && (err_seq_i == i[0])) begin
            err_full_q[i] <= 1'b1;
          end
          if (vout_take_i && (vout_seq_i == i[0])) begin
            vout_full_q[i] <= 1'b1;
          end
        end
      end
      if (err_take_i) begin
        err_slot_q[err_seq_i] <= err_code_i;
        dac_slot_q[err_seq_i] <= err_dac_i;
      end
      if (vout_take_i) begin
        vout_slot_q[vout_seq_i] <= vout_code_i;
      end
    end
  end

  // stage 1: 5e and d - v
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_s1_q   <= 1'b0;
      rail_s1_q <= 1'b0;
      err5_s1_q <= {ERR5_W{1'b0}};
      gap_s1_q  <= {GAP_W{1'b0}};
    end else begin
      go_s1_q <= launch & regulate_i;
      if (launch) begin
        rail_s1_q <= (launch_err == ERR_TOP) || (launch_err == ERR_BOTTOM);
        err5_s1_q <= (launch_err_wide <<< 2) + launch_err_wide;
        gap_s1_q <= $signed(
            {1'b0, dac_slot_q[launch_slot]}
        ) - $signed(
            {1'b0, vout_slot_q[launch_slot]}
        );
      end
    end
  end

  // stage 2: 5e - 2(d - v)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_s2_q    <= 1'b0;
      rail_s2_q  <= 1'b0;
      delta_s2_q <= {DELTA_W{1'b0}};
    end else begin
      go_s2_q <= go_s1_q;
      if (go_s1_q) begin
        rail_s2_q <= rail_s1_q;
        delta_s2_q <= {{(DELTA_W - ERR5_W) {err5_s1_q[ERR5_W-1]}}, err5_s1_q} -
            {gap_s1_q[GAP_W-1], gap_s1_q, 1'b0};
      end
    end
  end

  // stage 3: compare against the tolerance in both directions at once
  assign tol5_wide = $signed({{(DELTA_W - TOL5_W) {1'b0}}, tol5_q});
  assign over_high = tol5_wide - delta_s2_q;
  assign over_low = delta_s2_q + tol5_wide;
  assign fail = over_high[DELTA_W] | over_low[DELTA_W];
  assign judge = go_s2_q & ~rail_s2_q & regulate_i;

  assign count_limit = (cfg_count_i == {EVR_COUNT_W{1'b0}}) ? {{(EVR_COUNT_W - 1) {1'b0}}, 1'b1} :
      cfg_count_i;
  assign fail_count_inc = {1'b0, fail_count_q} + 1'b1;
  assign fail_limit = (fail_count_inc >= {1'b0, count_limit});

  // the count restarts after the cause is raised
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tol5_q <= {TOL5_W{1'b0}};
      fail_count_q <= {EVR_COUNT_W{1'b0}};
    end else begin
      tol5_q <= ({3'b000, cfg_tol_i} << 2) + {3'b000, cfg_tol_i};
      if (!regulate_i || (judge && (!fail || fail_limit))) begin
        fail_count_q <= {EVR_COUNT_W{1'b0}};
      end else if (judge) begin
        fail_count_q <= fail_count_inc[EVR_COUNT_W-1:0];
      end
    end
  end

  assign xcheck_o = judge & fail & fail_limit;

endmodule
