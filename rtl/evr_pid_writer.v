module evr_pid_writer (
    clk,
    rst_n,
    upd_i,
    upd_s0_i,
    vld_s4_i,
    vld_s5_i,
    vld_s6_i,
    run_s0_i,
    regulate_i,
    cfg_dvid_slew_i,
    ref_value_i,
    cfg_vid_i,
    err_now_i,
    ki_lsb_i,
    tre_active_i,
    tre_handback_i,
    tre_preset_i,
    rpr_rollback_i,
    rpr_rollback_integ_i,
    rpr_rollback_dstate_i,
    rpr_rollback_err_i,
    rpr_rollback_guard_i,
    restore_take_i,
    regs_recompute_i,
    cfg_next_kp_i,
    cfg_next_imax_i,
    cfg_next_imin_i,
    vc_i,
    err_i,
    integ_i,
    base_o,
    ki_on_o,
    kaw_on_o,
    ki_slow_o,
    ki_round_s1,
    guard_o,
    recompute_o,
    restore_o,
    restore_dstate_o,
    restore_err_o,
    parity_err_o
);

  `include "evr_formats.vh"

  localparam integer UC_W = EVR_CMD_W + EVR_ACC_FRAC;
  localparam integer KE_W = EVR_COEF_W + EVR_ERR_W;
  localparam integer P_SHIFT = EVR_ACC_FRAC - EVR_KP_FRAC;

  // parity groups
  localparam integer PARITY_N = 9;
  localparam integer PAR_BASE = 0;
  localparam integer PAR_PENDING = 1;
  localparam integer PAR_ROLLBACK = 2;
  localparam integer PAR_S5 = 3;
  localparam integer PAR_S6 = 4;
  localparam integer PAR_S7 = 5;
  localparam integer PAR_FLAGS = 6;
  localparam integer PAR_GUARD = 7;
  localparam integer PAR_MARK = 8;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire upd_s0_i;
  input wire vld_s4_i;
  input wire vld_s5_i;
  input wire vld_s6_i;
  input wire run_s0_i;
  input wire regulate_i;
  input wire [EVR_SLEW_W-1:0] cfg_dvid_slew_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_DAC_W-1:0] cfg_vid_i;
  input wire [EVR_ERR_W-1:0] err_now_i;
  input wire ki_lsb_i;
  input wire tre_active_i;
  input wire tre_handback_i;
  input wire [EVR_INTEG_W-1:0] tre_preset_i;
  input wire rpr_rollback_i;
  input wire [EVR_INTEG_W-1:0] rpr_rollback_integ_i;
  input wire [EVR_DSTATE_W-1:0] rpr_rollback_dstate_i;
  input wire [EVR_ERR_W-1:0] rpr_rollback_err_i;
  input wire [EVR_GUARD_WORD_W-1:0] rpr_rollback_guard_i;
  input wire restore_take_i;
  input wire regs_recompute_i;
  input wire [EVR_COEF_W-1:0] cfg_next_kp_i;
  input wire [EVR_LIMIT_W-1:0] cfg_next_imax_i;
  input wire [EVR_LIMIT_W-1:0] cfg_next_imin_i;
  input wire [UC_W-1:0] vc_i;
  input wire [EVR_ERR_W-1:0] err_i;
  input wire [EVR_INTEG_W-1:0] integ_i;
  output reg [EVR_INTEG_W-1:0] base_o;
  output reg ki_on_o;
  output reg kaw_on_o;
  output wire ki_slow_o;
  output reg ki_round_s1;
  output wire [EVR_GUARD_WORD_W-1:0] guard_o;
  output reg [EVR_INTEG_W-1:0] recompute_o;
  output wire restore_o;
  output wire [EVR_DSTATE_W-1:0] restore_dstate_o;
  output wire [EVR_ERR_W-1:0] restore_err_o;

  output wire [PARITY_N-1:0] parity_err_o;

  // rollback request, held until the next edge 0
  reg rollback_pending;
  reg [EVR_INTEG_W-1:0] rollback_value;
  reg [EVR_DSTATE_W-1:0] rollback_dstate;
  reg [EVR_ERR_W-1:0] rollback_err;
  reg [EVR_GUARD_WORD_W-1:0] rollback_guard;

  // recompute pipeline
  reg signed [EVR_SUM_W-1:0] diff_s5;
  reg signed [KE_W-1:0] kpe_s5;
  reg signed [EVR_SUM_W-1:0] room_hi_s6;
  reg signed [EVR_SUM_W-1:0] room_lo_s6;

  // a pulse in the clock of the update strobe is taken at that edge 0
  wire rollback_take = rpr_rollback_i || rollback_pending;
  wire [EVR_INTEG_W-1:0] rollback_now = rpr_rollback_i ? rpr_rollback_integ_i : rollback_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rollback_pending <= 1'b0;
      rollback_value <= {EVR_INTEG_W{1'b0}};
      rollback_dstate <= {EVR_DSTATE_W{1'b0}};
      rollback_err <= {EVR_ERR_W{1'b0}};
      rollback_guard <= {EVR_GUARD_WORD_W{1'b0}};
    end else if (upd_i) begin
      // the values are cleared once taken, so that an upset in them is
      // reported once and does not stay behind in the parity check
      rollback_pending <= 1'b0;
      rollback_value <= {EVR_INTEG_W{1'b0}};
      rollback_dstate <= {EVR_DSTATE_W{1'b0}};
      rollback_err <= {EVR_ERR_W{1'b0}};
      rollback_guard <= {EVR_GUARD_WORD_W{1'b0}};
    end else if (rpr_rollback_i) begin
      rollback_pending <= 1'b1;
      rollback_value <= rpr_rollback_integ_i;
      rollback_dstate <= rpr_rollback_dstate_i;
      rollback_err <= rpr_rollback_err_i;
      rollback_guard <= rpr_rollback_guard_i;
    end
  end

  // derivative state, previous error and guard state of a rollback, written
  // at the same edge 0 as the base
  assign restore_o = rollback_take;
  assign restore_dstate_o = rpr_rollback_i ? rpr_rollback_dstate_i : rollback_dstate;
  assign restore_err_o = rpr_rollback_i ? rpr_rollback_err_i : rollback_err;
  wire [EVR_GUARD_WORD_W-1:0] restore_guard = rpr_rollback_i ? rpr_rollback_guard_i : rollback_guard;

  // edge 0: integrator base, first writer that applies
  reg [EVR_INTEG_W-1:0] base_next;
  always @(*) begin
    if (rollback_take) begin
      base_next = rollback_now;
    end else if (tre_handback_i) begin
      base_next = tre_preset_i;
    end else if (regs_recompute_i) begin
      base_next = recompute_o;
    end else begin
      base_next = integ_i;
    end
  end

  wire ki_on_next = !tre_active_i;
  wire kaw_on_next = !tre_active_i && !rollback_take && !tre_handback_i && !regs_recompute_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_o   <= {EVR_INTEG_W{1'b0}};
      ki_on_o  <= 1'b0;
      kaw_on_o <= 1'b0;
    end else if (upd_i) begin
      base_o   <= base_next;
      ki_on_o  <= ki_on_next;
      kaw_on_o <= kaw_on_next;
    end
  end

  // windup guard
  wire guard_flags_parity_next;
  wire guard_flags_parity_seen;
  wire guard_parity_next;
  wire guard_parity_seen;
  wire mark_next;

  evr_wguard u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .upd_s0_i(upd_s0_i),
      .regulate_i(regulate_i),
      .dvid_slew_i(cfg_dvid_slew_i),
      .ref_value_i(ref_value_i),
      .cfg_vid_i(cfg_vid_i),
      .handback_i(tre_handback_i),
      .err_i(err_now_i),
      .load_i(restore_take_i),
      .load_word_i(restore_guard),
      .word_o(guard_o),
      .mark_next_o(mark_next),
      .mark_o(ki_slow_o),
      .flags_parity_next_o(guard_flags_parity_next),
      .flags_parity_seen_o(guard_flags_parity_seen),
      .state_parity_next_o(guard_parity_next),
      .state_parity_seen_o(guard_parity_seen)
  );

  // edge 1: carry of the cut step. The shift of a marked step drops the low
  // bit of ki x e, which is the and of the low bits of its operands, and the
  // carry adds it to the next marked step. Only an accumulate without hold
  // keeps the carry, because every written base is exact.
  reg  ki_carry;
  wire ki_odd = ki_lsb_i && err_now_i[0] && ki_on_o;
  wire carry_in = run_s0_i && kaw_on_o && ki_carry;
  wire ki_carry_next = carry_in ^ (mark_next && ki_odd);
  wire ki_round_next = carry_in && mark_next && ki_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ki_carry <= 1'b0;
      ki_round_s1 <= 1'b0;
    end else if (upd_s0_i) begin
      ki_carry <= ki_carry_next;
      ki_round_s1 <= ki_round_next;
    end
  end

  // edge 5: p + i clamped, and the product with the next kp
  // the derivative state is kept across the switch, so it is left out here
  // as it is left out of the anti-windup
  wire signed [EVR_SUM_W-1:0] diff_next = {{(EVR_SUM_W - UC_W) {1'b0}}, vc_i};
  wire signed [KE_W-1:0] kpe_next = $signed(cfg_next_kp_i) * $signed(err_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_s5 <= {EVR_SUM_W{1'b0}};
      kpe_s5  <= {KE_W{1'b0}};
    end else if (vld_s4_i) begin
      diff_s5 <= diff_next;
      kpe_s5  <= kpe_next;
    end
  end

  // edge 6: room to the next limits
  wire signed [EVR_LIMIT_W-1:0] imax = cfg_next_imax_i;
  wire signed [EVR_LIMIT_W-1:0] imin = cfg_next_imin_i;
  wire signed [EVR_SUM_W-1:0] imax_wide = {
    {(EVR_SUM_W - EVR_LIMIT_W - EVR_ACC_FRAC) {imax[EVR_LIMIT_W-1]}}, imax, {EVR_ACC_FRAC{1'b0}}
  };
  wire signed [EVR_SUM_W-1:0] imin_wide = {
    {(EVR_SUM_W - EVR_LIMIT_W - EVR_ACC_FRAC) {imin[EVR_LIMIT_W-1]}}, imin, {EVR_ACC_FRAC{1'b0}}
  };

  wire signed [EVR_SUM_W-1:0] room_hi_next = imax_wide - diff_s5;
  wire signed [EVR_SUM_W-1:0] room_lo_next = diff_s5 - imin_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_hi_s6 <= {EVR_SUM_W{1'b0}};
      room_lo_s6 <= {EVR_SUM_W{1'b0}};
    end else if (vld_s5_i) begin
      room_hi_s6 <= room_hi_next;
      room_lo_s6 <= room_lo_next;
    end
  end

  // edge 7: R with its clamp compares beside the subtract
  wire signed [EVR_SUM_W-1:0] kpe_wide = {{(EVR_SUM_W - KE_W) {kpe_s5[KE_W-1]}}, kpe_s5};
  wire signed [EVR_SUM_W-1:0] p_next = kpe_wide <<< P_SHIFT;
  // the top bits of the difference are sign copies once it is inside the limits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [EVR_SUM_W-1:0] r_sum = diff_s5 - p_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EVR_SUM_W-1:0] r_above = room_hi_s6 + p_next;
  wire signed [EVR_SUM_W-1:0] r_below = room_lo_s6 - p_next;

  reg [EVR_INTEG_W-1:0] recompute_next;
  always @(*) begin
    if (r_above[EVR_SUM_W-1] || imin > imax) begin
      recompute_next = imax_wide[EVR_INTEG_W-1:0];
    end else if (r_below[EVR_SUM_W-1]) begin
      recompute_next = imin_wide[EVR_INTEG_W-1:0];
    end else begin
      recompute_next = r_sum[EVR_INTEG_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recompute_o <= {EVR_INTEG_W{1'b0}};
    end else if (vld_s6_i) begin
      recompute_o <= recompute_next;
    end
  end

  // parity groups, loaded from the values written and compared every clock
  wire pending_en = upd_i || rpr_rollback_i;

  reg [PARITY_N-1:0] parity;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity <= {PARITY_N{1'b0}};
    end else begin
      if (upd_i) begin
        parity[PAR_BASE] <= ^{base_next, ki_on_next, kaw_on_next};
      end
      if (pending_en) begin
        parity[PAR_PENDING] <= !upd_i;
      end
      if (upd_i) begin
        parity[PAR_ROLLBACK] <= 1'b0;
      end else if (rpr_rollback_i) begin
        parity[PAR_ROLLBACK] <= ^{
          rpr_rollback_integ_i, rpr_rollback_dstate_i, rpr_rollback_err_i, rpr_rollback_guard_i
        };
      end
      if (vld_s4_i) begin
        parity[PAR_S5] <= ^{diff_next, kpe_next};
      end
      if (vld_s5_i) begin
        parity[PAR_S6] <= ^{room_hi_next, room_lo_next};
      end
      if (vld_s6_i) begin
        parity[PAR_S7] <= ^recompute_next;
      end
      if (upd_i) begin
        parity[PAR_FLAGS] <= guard_flags_parity_next;
      end
      if (upd_s0_i || restore_take_i) begin
        parity[PAR_GUARD] <= guard_parity_next;
      end
      if (upd_s0_i) begin
        parity[PAR_MARK] <= ^{mark_next, ki_carry_next, ki_round_next};
      end
    end
  end

  wire [PARITY_N-1:0] parity_seen;
  assign parity_seen[PAR_BASE] = ^{base_o, ki_on_o, kaw_on_o};
  assign parity_seen[PAR_PENDING] = rollback_pending;
  assign parity_seen[PAR_ROLLBACK] = ^{rollback_value, rollback_dstate, rollback_err, rollback_guard};
  assign parity_seen[PAR_S5] = ^{diff_s5, kpe_s5};
  assign parity_seen[PAR_S6] = ^{room_hi_s6, room_lo_s6};
  assign parity_seen[PAR_S7] = ^recompute_o;
  assign parity_seen[PAR_FLAGS] = guard_flags_parity_seen;
  assign parity_seen[PAR_GUARD] = guard_parity_seen;
  assign parity_seen[PAR_MARK] = ^{ki_slow_o, ki_carry, ki_round_s1};

  assign parity_err_o = parity_seen ^ parity;

endmodule
