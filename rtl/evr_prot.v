module evr_prot #(
    parameter integer PHASES  = 8,
    parameter integer HAS_RPR = 1
) (
    clk,
    rst_n,
    en_pin_i,
    sw_en_i,
    upd_i,
    vout_i,
    vout_vld_i,
    vin_i,
    vin_vld_i,
    temp_i,
    temp_vld_i,
    iph_i,
    iph_vld_i,
    iph_tag_i,
    itot_i,
    adc_cause_i,
    dac_i,
    ref_at_target_i,
    ref_at_zero_i,
    phase_mask_i,
    fault_clr_i,
    phase_fault_clr_i,
    regs_cfg_fault_i,
    rpr_lock_evt_i,
    rpr_stop_i,
    phmgr_no_phase_i,
    cfg_ov_limit_i,
    cfg_ov_count_i,
    cfg_ov_end_i,
    cfg_uv_limit_i,
    cfg_uv_count_i,
    cfg_ocp_limit_i,
    cfg_ocp_count_i,
    cfg_ocp_phase_limit_i,
    cfg_ocp_phase_count_i,
    cfg_ocp_neg_i,
    cfg_ot_limit_i,
    cfg_ot_warn_i,
    cfg_ot_count_i,
    cfg_uvlo_off_i,
    cfg_uvlo_on_i,
    cfg_uvlo_count_i,
    cfg_pg_window_i,
    cfg_pg_delay_i,
    cfg_manage_i,
    cfg_fault_mode_i,
    cfg_hiccup_wait_i,
    cfg_hiccup_retries_i,
    prot_run_o,
    prot_ramp_o,
    prot_loop_run_o,
    prot_regulate_o,
    prot_switch_o,
    prot_kill_o,
    prot_kill_next_o,
    prot_lowside_o,
    prot_pgood_o,
    prot_enable_o,
    prot_uvlo_o,
    prot_discharge_o,
    prot_fault_o,
    prot_fault_n_o,
    prot_phase_fault_o,
    prot_phase_fault_next_o,
    prot_fault_evt_o,
    prot_phase_fault_evt_o,
    prot_hiccup_count_o,
    prot_warn_o,
    prot_tmr_err_o
);

  `include "evr_formats.vh"
  `include "evr_states.vh"
  `include "evr_regmap.vh"

  localparam integer N = PHASES;
  localparam integer CNT_W = EVR_COUNT_W;
  localparam integer PG_W = EVR_PGOOD_DELAY_W;
  localparam integer WARN_W = 3;
  localparam integer WARN_OT = 0;
  localparam integer WARN_UVLO = 1;
  localparam integer WARN_HICCUP = 2;
  localparam integer STATUS_ENABLE = WARN_W;
  localparam integer STATUS_OT_ABOVE = WARN_W + 1;
  localparam integer STATUS_W = WARN_W + 2;
  localparam integer EVENT_W = EVR_FAULT_W + PHASES;
  localparam integer TMR_NUM = 13;

  input wire clk;
  input wire rst_n;
  input wire en_pin_i;
  input wire sw_en_i;
  input wire upd_i;
  input wire [EVR_VOUT_W-1:0] vout_i;
  input wire vout_vld_i;
  input wire [EVR_VIN_W-1:0] vin_i;
  input wire vin_vld_i;
  input wire [EVR_TEMP_W-1:0] temp_i;
  input wire temp_vld_i;
  input wire [PHASES*EVR_IPH_W-1:0] iph_i;
  input wire iph_vld_i;
  input wire [EVR_TAG_W-1:0] iph_tag_i;
  input wire [EVR_ITOT_W-1:0] itot_i;
  input wire [EVR_ADC_CAUSE_W-1:0] adc_cause_i;
  input wire [EVR_DAC_W-1:0] dac_i;
  input wire ref_at_target_i;
  input wire ref_at_zero_i;
  input wire [PHASES-1:0] phase_mask_i;
  input wire [EVR_FAULT_W-1:0] fault_clr_i;
  input wire [PHASES-1:0] phase_fault_clr_i;
  input wire regs_cfg_fault_i;
  input wire rpr_lock_evt_i;
  input wire rpr_stop_i;
  input wire phmgr_no_phase_i;
  input wire [EVR_VOUT_W-1:0] cfg_ov_limit_i;
  input wire [EVR_COUNT_W-1:0] cfg_ov_count_i;
  input wire [EVR_VOUT_W-1:0] cfg_ov_end_i;
  input wire [EVR_VOUT_W-1:0] cfg_uv_limit_i;
  input wire [EVR_COUNT_W-1:0] cfg_uv_count_i;
  input wire [EVR_ITOT_W-1:0] cfg_ocp_limit_i;
  input wire [EVR_COUNT_W-1:0] cfg_ocp_count_i;
  input wire [EVR_IPH_W-1:0] cfg_ocp_phase_limit_i;
  input wire [EVR_COUNT_W-1:0] cfg_ocp_phase_count_i;
  input wire [EVR_IPH_W-1:0] cfg_ocp_neg_i;
  input wire [EVR_TEMP_W-1:0] cfg_ot_limit_i;
  input wire [EVR_TEMP_W-1:0] cfg_ot_warn_i;
  input wire [EVR_COUNT_W-1:0] cfg_ot_count_i;
  input wire [EVR_VIN_W-1:0] cfg_uvlo_off_i;
  input wire [EVR_VIN_W-1:0] cfg_uvlo_on_i;
  input wire [EVR_COUNT_W-1:0] cfg_uvlo_count_i;
  input wire [EVR_PGOOD_WINDOW_W-1:0] cfg_pg_window_i;
  input wire [EVR_PGOOD_DELAY_W-1:0] cfg_pg_delay_i;
  input wire cfg_manage_i;
  input wire [EVR_FAULT_W-1:0] cfg_fault_mode_i;
  input wire [EVR_HICCUP_WAIT_W-1:0] cfg_hiccup_wait_i;
  input wire [EVR_COUNT_W-1:0] cfg_hiccup_retries_i;
  output wire [EVR_RUN_W-1:0] prot_run_o;
  output wire [EVR_RAMP_W-1:0] prot_ramp_o;
  output wire prot_loop_run_o;
  output wire prot_regulate_o;
  output wire prot_switch_o;
  output wire prot_kill_o;
  output wire prot_kill_next_o;
  output wire [PHASES-1:0] prot_lowside_o;
  output wire prot_pgood_o;
  output wire prot_enable_o;
  output wire prot_uvlo_o;
  output wire prot_discharge_o;
  output wire [EVR_FAULT_W-1:0] prot_fault_o;
  output wire prot_fault_n_o;
  output wire [PHASES-1:0] prot_phase_fault_o;
  output wire [PHASES-1:0] prot_phase_fault_next_o;
  output wire [EVR_FAULT_W-1:0] prot_fault_evt_o;
  output wire [PHASES-1:0] prot_phase_fault_evt_o;
  output wire [EVR_COUNT_W-1:0] prot_hiccup_count_o;
  output wire [WARN_W-1:0] prot_warn_o;
  output wire prot_tmr_err_o;

  // shortest runs of samples that trip
  localparam [CNT_W-1:0] OV_MIN = 4'd1;
  localparam [CNT_W-1:0] UV_MIN = 4'd2;
  localparam [CNT_W-1:0] OCP_MIN = 4'd1;
  localparam [CNT_W-1:0] PHASE_MIN = 4'd1;
  localparam [CNT_W-1:0] OT_MIN = 4'd2;
  localparam [CNT_W-1:0] UVLO_MIN = 4'd2;
  localparam [PG_W-1:0] PG_MIN = 12'd1;

  // fault classes
  localparam [EVR_FAULT_W-1:0] FAULT_ONE = {{(EVR_FAULT_W - 1) {1'b0}}, 1'b1};
  localparam [EVR_FAULT_W-1:0] OVP_BIT = FAULT_ONE << EVR_FAULT_OVP_LSB;
  localparam [EVR_FAULT_W-1:0] UVP_BIT = FAULT_ONE << EVR_FAULT_UVP_LSB;
  localparam [EVR_FAULT_W-1:0] OCP_BIT = FAULT_ONE << EVR_FAULT_OCP_LSB;
  localparam [EVR_FAULT_W-1:0] OT_BIT = FAULT_ONE << EVR_FAULT_OT_LSB;
  localparam [EVR_FAULT_W-1:0] RPR_BIT = FAULT_ONE << EVR_FAULT_RPR_LSB;
  localparam [EVR_FAULT_W-1:0] RETRY_BIT = FAULT_ONE << EVR_FAULT_RETRY_LSB;
  localparam [EVR_FAULT_W-1:0] SHUTDOWN_MASK = ~RPR_BIT;
  localparam [EVR_FAULT_W-1:0] HICCUP_ABLE = OVP_BIT | UVP_BIT | OCP_BIT | OT_BIT;
  localparam [EVR_FAULT_W-1:0] COUNT_CLEAR_MASK = HICCUP_ABLE | RETRY_BIT;

  // detection counters packed in one register
  localparam integer CNT_OV = 0;
  localparam integer CNT_UV = 1;
  localparam integer CNT_OCP = 2;
  localparam integer CNT_OT = 3;
  localparam integer CNT_UVLO = 4;
  localparam integer CNT_NUM = 5;

  function [CNT_W-1:0] at_least;
    input [CNT_W-1:0] field;
    input [CNT_W-1:0] minimum;
    begin
      at_least = (field < minimum) ? minimum : field;
    end
  endfunction

  // consecutive hits, saturating
  function [CNT_W-1:0] run_length;
    input [CNT_W-1:0] count;
    input hit;
    begin
      if (!hit) begin
        run_length = {CNT_W{1'b0}};
      end else if (&count) begin
        run_length = count;
      end else begin
        run_length = count + 1'b1;
      end
    end
  endfunction

  // true when one more hit completes the run
  function completes;
    input [CNT_W-1:0] count;
    input [CNT_W-1:0] need;
    begin
      completes = ({1'b0, count} + 1'b1) >= {1'b0, need};
    end
  endfunction

  wire enable;

  wire [EVR_RUN_W-1:0] run_q;
  wire [EVR_RUN_W-1:0] run_d;
  wire [EVR_RAMP_W-1:0] ramp_q;
  wire switching_q;
  wire regulate_q;
  wire running;
  wire regulating;

  wire [EVR_FAULT_W-1:0] fault_q;
  wire [EVR_FAULT_W-1:0] fault_d;
  wire [EVR_FAULT_W-1:0] fault_next;
  reg [EVR_FAULT_W-1:0] fault_cause;
  wire [EVR_FAULT_W-1:0] fault_event;
  wire [EVR_FAULT_W-1:0] fault_clr;
  wire shutdown_q;
  wire [N-1:0] phase_fault_q;
  wire [N-1:0] phase_fault_d;

  wire [CNT_NUM*CNT_W-1:0] count_q;
  reg [CNT_NUM*CNT_W-1:0] count_d;
  wire [N*CNT_W-1:0] phase_count_q;
  reg [N*CNT_W-1:0] phase_count_d;

  wire uvlo_q;
  wire uvlo_d;
  wire [2:0] upd_q;

  wire [PG_W+1:0] pg_q;
  reg [PG_W+1:0] pg_d;
  wire pgood_q;
  wire [PG_W-1:0] pg_count_q;

  wire [N:0] discharge_q;
  wire [N:0] discharge_d;
  wire discharging_q;
  wire [N-1:0] lowside_ok_q;
  reg [N-1:0] lowside_ok_d;

  wire [STATUS_W-1:0] status_q;
  wire [STATUS_W-1:0] status_d;
  wire ot_above_q;

  wire [EVENT_W-1:0] event_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EVENT_W-1:0] event_d;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TMR_NUM-1:0] mismatch;

  wire [EVR_FAULT_W-1:0] hiccup_mask;
  wire in_hiccup;
  wire wait_done;
  wire wait_end;
  wire retry_limit;
  wire hiccup_trip;
  wire latch_d;
  wire hiccup_d;
  wire restart;
  wire count_clr;
  wire [EVR_COUNT_W-1:0] hiccup_count;

  assign enable = en_pin_i & sw_en_i;

  // sample checks
  wire vout_over = vout_i > cfg_ov_limit_i;
  wire vout_under = vout_i < cfg_uv_limit_i;
  wire vout_above_end = vout_i >= cfg_ov_end_i;
  wire itot_over = $signed(itot_i) > $signed(cfg_ocp_limit_i);
  wire temp_over = temp_i > cfg_ot_limit_i;
  wire temp_warm = temp_i > cfg_ot_warn_i;
  wire vin_low = vin_i < cfg_uvlo_off_i;
  wire vin_high = vin_i > cfg_uvlo_on_i;
  wire itot_judge = upd_q[2];

  // power-good window, both differences in parallel
  wire signed [EVR_VOUT_W+1:0] vout_minus_dac = $signed({2'b00, vout_i}) - $signed({2'b00, dac_i});
  wire signed [EVR_VOUT_W+1:0] dac_minus_vout = $signed({2'b00, dac_i}) - $signed({2'b00, vout_i});
  wire signed [EVR_VOUT_W+1:0] pg_window = $signed({2'b00, cfg_pg_window_i});
  wire in_window = (vout_minus_dac <= pg_window) && (dac_minus_vout <= pg_window);

  // negative current limit and its re-enable level
  wire signed [EVR_IPH_W+1:0] neg_limit = -$signed({2'b00, cfg_ocp_neg_i});
  wire signed [EVR_IPH_W+1:0] neg_rearm = neg_limit >>> 1;

  // required run lengths
  wire [CNT_W-1:0] ov_need = at_least(cfg_ov_count_i, OV_MIN);
  wire [CNT_W-1:0] uv_need = at_least(cfg_uv_count_i, UV_MIN);
  wire [CNT_W-1:0] ocp_need = at_least(cfg_ocp_count_i, OCP_MIN);
  wire [CNT_W-1:0] phase_need = at_least(cfg_ocp_phase_count_i, PHASE_MIN);
  wire [CNT_W-1:0] ot_need = at_least(cfg_ot_count_i, OT_MIN);
  wire [CNT_W-1:0] uvlo_need = at_least(cfg_uvlo_count_i, UVLO_MIN);
  wire [PG_W-1:0] pg_need = (cfg_pg_delay_i < PG_MIN) ? PG_MIN : cfg_pg_delay_i;

  assign running = (run_q == EVR_RUN_SOFT_START) || (run_q == EVR_RUN_REGULATE) ||
      (run_q == EVR_RUN_SOFT_STOP);
  assign regulating = run_q == EVR_RUN_REGULATE;

  wire [CNT_W-1:0] ov_count_q = count_q[CNT_OV*CNT_W+:CNT_W];
  wire [CNT_W-1:0] uv_count_q = count_q[CNT_UV*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ocp_count_q = count_q[CNT_OCP*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ot_count_q = count_q[CNT_OT*CNT_W+:CNT_W];
  wire [CNT_W-1:0] uvlo_count_q = count_q[CNT_UVLO*CNT_W+:CNT_W];

  // trips on the sample that completes its run
  wire ov_trip = running & vout_vld_i & vout_over & completes(ov_count_q, ov_need);
  wire uv_trip = regulating & vout_vld_i & vout_under & completes(uv_count_q, uv_need);
  wire ocp_trip = running & itot_judge & itot_over & completes(ocp_count_q, ocp_need);
  wire ot_trip = temp_vld_i & temp_over & completes(ot_count_q, ot_need);
  wire uvlo_hit = uvlo_q ? vin_high : vin_low;
  wire uvlo_flip = vin_vld_i & uvlo_hit & completes(uvlo_count_q, uvlo_need);

  always @* begin
    count_d = count_q;

    if (!running) begin
      count_d[CNT_OV*CNT_W+:CNT_W]  = {CNT_W{1'b0}};
      count_d[CNT_OCP*CNT_W+:CNT_W] = {CNT_W{1'b0}};
    end else begin
      if (vout_vld_i) begin
        count_d[CNT_OV*CNT_W+:CNT_W] = run_length(ov_count_q, vout_over);
      end
      if (itot_judge) begin
        count_d[CNT_OCP*CNT_W+:CNT_W] = run_length(ocp_count_q, itot_over);
      end
    end

    if (!regulating) begin
      count_d[CNT_UV*CNT_W+:CNT_W] = {CNT_W{1'b0}};
    end else if (vout_vld_i) begin
      count_d[CNT_UV*CNT_W+:CNT_W] = run_length(uv_count_q, vout_under);
    end

    if (temp_vld_i) begin
      count_d[CNT_OT*CNT_W+:CNT_W] = run_length(ot_count_q, temp_over);
    end

    // the run restarts toward the opposite level after every flip
    if (uvlo_flip) begin
      count_d[CNT_UVLO*CNT_W+:CNT_W] = {CNT_W{1'b0}};
    end else if (vin_vld_i) begin
      count_d[CNT_UVLO*CNT_W+:CNT_W] = run_length(uvlo_count_q, uvlo_hit);
    end
  end

  assign uvlo_d = uvlo_flip ? ~uvlo_q : uvlo_q;

  // per-phase current checks
  reg [N-1:0] phase_trip;
  reg [EVR_IPH_W-1:0] phase_sample;
  reg signed [EVR_IPH_W+1:0] phase_wide;
  reg phase_valid;
  reg phase_over;
  integer k;

  always @* begin
    phase_count_d = phase_count_q;
    lowside_ok_d = lowside_ok_q;
    phase_trip = {N{1'b0}};
    phase_sample = {EVR_IPH_W{1'b0}};
    phase_wide = {(EVR_IPH_W + 2) {1'b0}};
    phase_valid = 1'b0;
    phase_over = 1'b0;
    for (k = 0; k < N; k = k + 1) begin
      phase_sample = iph_i[k*EVR_IPH_W+:EVR_IPH_W];
      phase_wide   = {{2{phase_sample[EVR_IPH_W-1]}}, phase_sample};
      phase_valid  = iph_vld_i && (iph_tag_i == k[EVR_TAG_W-1:0]);
      phase_over   = $signed(phase_sample) > $signed(cfg_ocp_phase_limit_i);

      if (!running) begin
        phase_count_d[k*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      end else if (phase_valid) begin
        phase_count_d[k*CNT_W+:CNT_W] = run_length(phase_count_q[k*CNT_W+:CNT_W], phase_over);
        phase_trip[k] = phase_over && completes(phase_count_q[k*CNT_W+:CNT_W], phase_need);
      end

      if (phase_valid) begin
        if (phase_wide < neg_limit) begin
          lowside_ok_d[k] = 1'b0;
        end else if (phase_wide > neg_rearm) begin
          lowside_ok_d[k] = 1'b1;
        end
      end
    end
  end

  // hiccup bits, the four that may retry with their mode bit set
  assign hiccup_mask = cfg_fault_mode_i & HICCUP_ABLE;
  assign in_hiccup = run_q == EVR_RUN_HICCUP;
  assign wait_end = in_hiccup & wait_done;

  // fault events, where a managed phase that trips is only removed
  always @* begin
    fault_cause = {EVR_FAULT_W{1'b0}};
    fault_cause[EVR_FAULT_OVP_LSB] = ov_trip;
    fault_cause[EVR_FAULT_UVP_LSB] = uv_trip;
    fault_cause[EVR_FAULT_OCP_LSB] = ocp_trip;
    fault_cause[EVR_FAULT_PHASE_OCP_LSB] = |phase_trip & ~cfg_manage_i;
    fault_cause[EVR_FAULT_OT_LSB] = ot_trip;
    fault_cause[EVR_FAULT_ADC_LSB] = |adc_cause_i;
    fault_cause[EVR_FAULT_CFG_LSB] = regs_cfg_fault_i;
    fault_cause[EVR_FAULT_RPR_LSB] = rpr_lock_evt_i;
    fault_cause[EVR_FAULT_RPR_STOP_LSB] = rpr_stop_i;
    fault_cause[EVR_FAULT_NO_PHASE_LSB] = running & phmgr_no_phase_i;
  end

  // a hiccup trip at the retry limit latches
  assign hiccup_trip = |(fault_cause & hiccup_mask);
  assign fault_event = fault_cause | (RETRY_BIT & {EVR_FAULT_W{hiccup_trip & retry_limit}});

  // shutdown bits clear only with enable low, a same-clock event wins, and the
  // end of a hiccup wait clears the hiccup bits
  assign fault_clr = fault_clr_i & (enable ? ~SHUTDOWN_MASK : {EVR_FAULT_W{1'b1}});
  assign fault_d = (fault_q & ~fault_clr & ~(hiccup_mask &{EVR_FAULT_W{wait_end}})) | fault_event;
  assign phase_fault_d = (phase_fault_q & ~(phase_fault_clr_i &{N{~enable}})) | phase_trip;
  assign shutdown_q = |(fault_q & SHUTDOWN_MASK);
  assign latch_d = |(fault_d & SHUTDOWN_MASK & ~hiccup_mask);
  assign hiccup_d = |(fault_d & hiccup_mask);
  assign count_clr = |(fault_clr & COUNT_CLEAR_MASK);

  evr_prot_seq u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .enable_i(enable),
      .uvlo_i(uvlo_d),
      .latch_i(latch_d),
      .hiccup_i(hiccup_d),
      .wait_end_i(wait_end),
      .ref_at_target_i(ref_at_target_i),
      .ref_at_zero_i(ref_at_zero_i),
      .run_o(run_q),
      .run_next_o(run_d),
      .ramp_o(ramp_q),
      .running_o(switching_q),
      .regulate_o(regulate_q),
      .tmr_err_o(mismatch[0])
  );

  // power good counts in-window samples taken in regulation
  localparam integer PG_REGULATE = PG_W + 1;

  wire regulate_prev_q;

  assign pgood_q = pg_q[PG_W];
  assign pg_count_q = pg_q[PG_W-1:0];
  assign regulate_prev_q = pg_q[PG_REGULATE];

  // a sample is judged one edge after it was taken, so the run state of the clock
  // before its sampling edge comes from a flop
  always @* begin
    pg_d = pg_q;
    pg_d[PG_REGULATE] = regulating;
    if (!regulate_prev_q || (run_q != EVR_RUN_REGULATE) || (run_d != EVR_RUN_REGULATE)) begin
      pg_d[PG_W:0] = {(PG_W + 1) {1'b0}};
    end else if (vout_vld_i) begin
      if (!in_window) begin
        pg_d[PG_W:0] = {(PG_W + 1) {1'b0}};
      end else begin
        if (!(&pg_count_q)) begin
          pg_d[PG_W-1:0] = pg_count_q + 1'b1;
        end
        if (({1'b0, pg_count_q} + 1'b1) >= {1'b0, pg_need}) begin
          pg_d[PG_W] = 1'b1;
        end
      end
    end
  end

  // ovp discharge through the low sides; any other shutdown fault tri-states instead
  assign discharging_q = discharge_q[N];
  assign lowside_ok_q = discharge_q[N-1:0];
  assign discharge_d[N] = fault_d[EVR_FAULT_OVP_LSB] &
      ~(|(fault_d & SHUTDOWN_MASK & ~OVP_BIT & ~RETRY_BIT)) & (discharging_q | ov_trip) & vout_above_end;
  assign discharge_d[N-1:0] = lowside_ok_d;

  // enable, warning events and the over-temperature warning level
  assign ot_above_q = status_q[STATUS_OT_ABOVE];
  assign status_d[STATUS_OT_ABOVE] = temp_vld_i ? temp_warm : ot_above_q;
  assign status_d[STATUS_ENABLE] = enable;
  assign status_d[WARN_OT] = temp_vld_i & temp_warm & ~ot_above_q;
  assign status_d[WARN_UVLO] = uvlo_flip & ~uvlo_q;
  assign status_d[WARN_HICCUP] = restart;

  assign restart = wait_end & (run_d == EVR_RUN_SOFT_START);

  // bits that go from 0 to 1, for the fault log
  assign event_d = {phase_fault_d & ~phase_fault_q, fault_d & ~fault_q};

  evr_prot_hiccup u_hiccup (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .in_hiccup_i(in_hiccup),
      .restart_i(restart),
      .count_clr_i(count_clr),
      .vout_over_i(vout_over),
      .vout_vld_i(vout_vld_i),
      .temp_over_i(temp_over),
      .temp_vld_i(temp_vld_i),
      .cfg_wait_i(cfg_hiccup_wait_i),
      .cfg_retries_i(cfg_hiccup_retries_i),
      .wait_done_o(wait_done),
      .limit_o(retry_limit),
      .count_o(hiccup_count),
      .tmr_err_o(mismatch[11])
  );

  // state registers

  // without the shadow its two fault bits are constant 0, so the fault and event registers
  // leave them out, as synthesis would remove them and break the count of triplicated flops
  localparam integer RPR_LOW = EVR_FAULT_RPR_LSB;
  localparam integer RPR_HIGH = EVR_FAULT_RPR_STOP_LSB;
  localparam integer RPR_BITS = (HAS_RPR != 0) ? 0 : RPR_HIGH - RPR_LOW + 1;
  localparam integer FAULT_KEPT_W = EVR_FAULT_W - RPR_BITS;
  localparam integer EVENT_KEPT_W = EVENT_W - RPR_BITS;

  wire [FAULT_KEPT_W-1:0] fault_kept_q;
  wire [FAULT_KEPT_W-1:0] fault_kept_d;
  wire [EVENT_KEPT_W-1:0] event_kept_q;
  wire [EVENT_KEPT_W-1:0] event_kept_d;
  wire fault_n_q;

  generate
    if (HAS_RPR != 0) begin : g_rpr_bits
      assign fault_kept_d = fault_d;
      assign fault_q = fault_kept_q;
      assign fault_next = fault_kept_d;
      assign event_kept_d = event_d;
      assign event_q = event_kept_q;
    end else begin : g_no_rpr_bits
      assign fault_kept_d = {fault_d[EVR_FAULT_W-1:RPR_HIGH+1], fault_d[RPR_LOW-1:0]};
      assign fault_q = {
        fault_kept_q[FAULT_KEPT_W-1:RPR_LOW], {RPR_BITS{1'b0}}, fault_kept_q[RPR_LOW-1:0]
      };
      assign fault_next = {
        fault_kept_d[FAULT_KEPT_W-1:RPR_LOW], {RPR_BITS{1'b0}}, fault_kept_d[RPR_LOW-1:0]
      };
      assign event_kept_d = {event_d[EVENT_W-1:RPR_HIGH+1], event_d[RPR_LOW-1:0]};
      assign event_q = {
        event_kept_q[EVENT_KEPT_W-1:RPR_LOW], {RPR_BITS{1'b0}}, event_kept_q[RPR_LOW-1:0]
      };
    end
  endgenerate

  evr_tmr_reg #(
      .WIDTH(FAULT_KEPT_W),
      .RESET_VALUE({FAULT_KEPT_W{1'b0}})
  ) u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(fault_kept_d),
      .q_o(fault_kept_q),
      .mismatch_o(mismatch[1])
  );

  // the pin loads from the next fault state, so it changes at the same edge as FAULT
  evr_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_fault_n (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(~(|fault_kept_d)),
      .q_o(fault_n_q),
      .mismatch_o(mismatch[12])
  );

  evr_tmr_reg #(
      .WIDTH(N),
      .RESET_VALUE({N{1'b0}})
  ) u_phase_fault (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(phase_fault_d),
      .q_o(phase_fault_q),
      .mismatch_o(mismatch[2])
  );

  evr_tmr_reg #(
      .WIDTH(CNT_NUM * CNT_W),
      .RESET_VALUE({(CNT_NUM * CNT_W) {1'b0}})
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(count_d),
      .q_o(count_q),
      .mismatch_o(mismatch[3])
  );

  evr_tmr_reg #(
      .WIDTH(N * CNT_W),
      .RESET_VALUE({(N * CNT_W) {1'b0}})
  ) u_phase_count (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(phase_count_d),
      .q_o(phase_count_q),
      .mismatch_o(mismatch[4])
  );

  // vin counts as low from reset until the on level is seen
  evr_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_uvlo (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(uvlo_d),
      .q_o(uvlo_q),
      .mismatch_o(mismatch[5])
  );

  evr_tmr_reg #(
      .WIDTH(PG_W + 2),
      .RESET_VALUE({(PG_W + 2) {1'b0}})
  ) u_pgood (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(pg_d),
      .q_o(pg_q),
      .mismatch_o(mismatch[6])
  );

  evr_tmr_reg #(
      .WIDTH(N + 1),
      .RESET_VALUE({1'b0, {N{1'b1}}})
  ) u_discharge (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(discharge_d),
      .q_o(discharge_q),
      .mismatch_o(mismatch[7])
  );

  evr_tmr_reg #(
      .WIDTH(STATUS_W),
      .RESET_VALUE({STATUS_W{1'b0}})
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(status_d),
      .q_o(status_q),
      .mismatch_o(mismatch[8])
  );

  // update strobe delayed to edge 3, where the total current is settled
  evr_tmr_reg #(
      .WIDTH(3),
      .RESET_VALUE(3'b000)
  ) u_upd (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i({upd_q[1:0], upd_i}),
      .q_o(upd_q),
      .mismatch_o(mismatch[9])
  );

  evr_tmr_reg #(
      .WIDTH(EVENT_KEPT_W),
      .RESET_VALUE({EVENT_KEPT_W{1'b0}})
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(event_kept_d),
      .q_o(event_kept_q),
      .mismatch_o(mismatch[10])
  );

  reg tmr_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_err_q <= 1'b0;
    end else begin
      tmr_err_q <= |mismatch;
    end
  end

  // outputs
  assign prot_run_o = run_q;
  assign prot_ramp_o = ramp_q;
  assign prot_loop_run_o = switching_q;
  assign prot_switch_o = switching_q;
  assign prot_regulate_o = regulate_q;
  assign prot_kill_o = shutdown_q;
  // the kill and phase faults that the next edge latches, for the fine code of a pulse they end
  assign prot_kill_next_o = |(fault_next & SHUTDOWN_MASK);
  assign prot_lowside_o = {N{discharging_q}} & lowside_ok_q & phase_mask_i;
  assign prot_pgood_o = pgood_q;
  assign prot_enable_o = status_q[STATUS_ENABLE];
  assign prot_uvlo_o = uvlo_q;
  assign prot_discharge_o = discharging_q;
  assign prot_fault_o = fault_q;
  assign prot_fault_n_o = fault_n_q;
  assign prot_phase_fault_o = phase_fault_q;
  assign prot_phase_fault_next_o = phase_fault_d;
  assign prot_warn_o = status_q[WARN_W-1:0];
  assign prot_fault_evt_o = event_q[EVR_FAULT_W-1:0];
  assign prot_phase_fault_evt_o = event_q[EVENT_W-1:EVR_FAULT_W];
  assign prot_hiccup_count_o = hiccup_count;
  assign prot_tmr_err_o = tmr_err_q;

endmodule
