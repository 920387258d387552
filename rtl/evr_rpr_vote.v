module evr_rpr_vote (
    clk,
    rst_n,
    upd_i,
    vld_s5_i,
    pid_duty_s6_i,
    pid_vld_s6_i,
    regs_commit_i,
    duty_lo_i,
    duty_up_i,
    integ_lo_i,
    integ_up_i,
    dstate_lo_i,
    dstate_up_i,
    rollback_err_i,
    rollback_guard_i,
    recomp_lo_i,
    recomp_up_i,
    recompute_i,
    held_lo_i,
    held_up_i,
    state_out_lo_i,
    state_out_up_i,
    state_far_lo_i,
    state_far_up_i,
    copies_differ_i,
    pid_state_err_i,
    cfg_rpr_guard_i,
    width_limit_i,
    cfg_rpr_fine_i,
    cfg_rpr_reject_i,
    cfg_rpr_relock_i,
    cfg_rpr_en_i,
    rpr_duty_s7_o,
    rpr_vld_s7_o,
    rpr_rollback_o,
    rpr_rollback_integ_o,
    rpr_rollback_dstate_o,
    rpr_rollback_err_o,
    rpr_rollback_guard_o,
    rollback_dmid_o,
    rpr_lock_o,
    rpr_violation_o,
    rpr_reject_o,
    rpr_rollback_evt_o,
    rpr_lock_evt_o,
    rpr_stop_o,
    rpr_tmr_err_o,
    anchor_main_o,
    anchor_copy_lo_o,
    anchor_copy_up_o
);

  `include "evr_formats.vh"

  localparam integer GUARD_W = 16;
  localparam integer FINE_W = 8;
  localparam integer REJECT_W = 8;
  localparam integer RELOCK_W = 12;
  localparam integer BOUND_W = EVR_DUTY_W + 2;
  localparam integer PAIR_W = EVR_DUTY_W + 1;
  localparam integer FLAG_W = BOUND_W + 2;
  localparam integer LIMIT_W = GUARD_W + EVR_FF_W - EVR_FF_FRAC;
  localparam integer SDSTATE_W = EVR_SINTEG_W - 1;

  // voter counts
  localparam integer VRUN_W = 2;
  localparam integer RRUN_W = 9;
  localparam integer RB_W = 2;
  localparam integer STATE_W = 1 + VRUN_W + RRUN_W + RB_W + RELOCK_W + 1;
  localparam [VRUN_W-1:0] VRUN_ROLLBACK = 2;
  localparam [RRUN_W-1:0] RRUN_MAX = {RRUN_W{1'b1}};
  localparam [RB_W-1:0] RB_LOCK = 2;

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire vld_s5_i;
  input wire [EVR_DUTY_W-1:0] pid_duty_s6_i;
  input wire pid_vld_s6_i;
  input wire regs_commit_i;
  input wire [EVR_DUTY_W-1:0] duty_lo_i;
  input wire [EVR_DUTY_W-1:0] duty_up_i;
  input wire [EVR_SINTEG_W-1:0] integ_lo_i;
  input wire [EVR_SINTEG_W-1:0] integ_up_i;
  input wire [SDSTATE_W-1:0] dstate_lo_i;
  input wire [SDSTATE_W-1:0] dstate_up_i;
  input wire [EVR_ERR_W-1:0] rollback_err_i;
  input wire [EVR_GUARD_WORD_W-1:0] rollback_guard_i;
  input wire [EVR_SINTEG_W-1:0] recomp_lo_i;
  input wire [EVR_SINTEG_W-1:0] recomp_up_i;
  input wire recompute_i;
  input wire held_lo_i;
  input wire held_up_i;
  input wire state_out_lo_i;
  input wire state_out_up_i;
  input wire state_far_lo_i;
  input wire state_far_up_i;
  input wire copies_differ_i;
  input wire pid_state_err_i;
  input wire [GUARD_W-1:0] cfg_rpr_guard_i;
  input wire [LIMIT_W-1:0] width_limit_i;
  input wire [FINE_W-1:0] cfg_rpr_fine_i;
  input wire [REJECT_W-1:0] cfg_rpr_reject_i;
  input wire [RELOCK_W-1:0] cfg_rpr_relock_i;
  input wire cfg_rpr_en_i;
  output reg [EVR_DUTY_W-1:0] rpr_duty_s7_o;
  output reg rpr_vld_s7_o;
  output wire rpr_rollback_o;
  output reg [EVR_INTEG_W-1:0] rpr_rollback_integ_o;
  output wire [EVR_DSTATE_W-1:0] rpr_rollback_dstate_o;
  output reg [EVR_ERR_W-1:0] rpr_rollback_err_o;
  output reg [EVR_GUARD_WORD_W-1:0] rpr_rollback_guard_o;
  output reg [SDSTATE_W-1:0] rollback_dmid_o;
  output wire rpr_lock_o;
  output reg rpr_violation_o;
  output reg rpr_reject_o;
  output reg rpr_rollback_evt_o;
  output wire rpr_lock_evt_o;
  output wire rpr_stop_o;
  output reg rpr_tmr_err_o;
  output reg anchor_main_o;
  output reg anchor_copy_lo_o;
  output reg anchor_copy_up_o;

  // edge 6 registers
  reg signed [BOUND_W-1:0] bound_lo;
  reg signed [BOUND_W-1:0] bound_up;
  reg signed [BOUND_W-1:0] band_lo;
  reg signed [BOUND_W-1:0] band_up;
  reg [EVR_DUTY_W-1:0] mid;
  reg [EVR_SINTEG_W-1:0] integ_mid;
  reg [EVR_SINTEG_W-1:0] recomp_mid;
  reg [SDSTATE_W-1:0] dstate_mid;
  reg state_bad;
  reg state_far;
  reg inverted;
  reg wide;
  reg upper_farther;

  // sums of which only the sign or a slice is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FLAG_W-1:0] bound_lo_sum;
  wire signed [FLAG_W-1:0] bound_up_sum;
  wire signed [FLAG_W-1:0] invert_room;
  wire signed [FLAG_W-1:0] width_room;
  wire signed [FLAG_W-1:0] band_lo_sum;
  wire signed [FLAG_W-1:0] band_up_sum;
  wire [PAIR_W-1:0] pair_sum;
  wire [EVR_SINTEG_W:0] integ_sum;
  wire [EVR_SINTEG_W:0] recomp_sum;
  wire [SDSTATE_W:0] dstate_sum;
  wire signed [PAIR_W:0] lo_from_cmd;
  wire signed [PAIR_W:0] up_from_cmd;
  wire signed [FLAG_W-1:0] pair_from_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  // edge 6: bounds, midpoint and the rejection flags, side by side
  wire signed [FLAG_W-1:0] lo_wide = {{(FLAG_W - EVR_DUTY_W) {1'b0}}, duty_lo_i};
  wire signed [FLAG_W-1:0] up_wide = {{(FLAG_W - EVR_DUTY_W) {1'b0}}, duty_up_i};
  wire signed [FLAG_W-1:0] guard_wide = {{(FLAG_W - GUARD_W) {1'b0}}, cfg_rpr_guard_i};
  wire signed [FLAG_W-1:0] width_wide = {{(FLAG_W - LIMIT_W) {1'b0}}, width_limit_i};
  wire signed [FLAG_W-1:0] fine_wide = {{(FLAG_W - FINE_W) {1'b0}}, cfg_rpr_fine_i};

  assign bound_lo_sum = lo_wide - guard_wide;
  assign bound_up_sum = up_wide + guard_wide;

  assign invert_room = up_wide - lo_wide + (guard_wide <<< 1);
  assign width_room = width_wide - up_wide + lo_wide - (guard_wide <<< 1);

  // the fine band is the pair itself widened by FINE, because the main sits
  // anywhere inside the pair and not at its midpoint
  assign pair_sum = {1'b0, duty_lo_i} + {1'b0, duty_up_i};
  assign band_lo_sum = lo_wide - fine_wide;
  assign band_up_sum = up_wide + fine_wide;
  assign integ_sum = {integ_lo_i[EVR_SINTEG_W-1], integ_lo_i} +
      {integ_up_i[EVR_SINTEG_W-1], integ_up_i};
  assign dstate_sum = {dstate_lo_i[SDSTATE_W-1], dstate_lo_i} +
      {dstate_up_i[SDSTATE_W-1], dstate_up_i};
  assign recomp_sum = {recomp_lo_i[EVR_SINTEG_W-1], recomp_lo_i} +
      {recomp_up_i[EVR_SINTEG_W-1], recomp_up_i};

  // the channel farther from the held command, taken apart by the signs of
  // the two distances so that no absolute value sits in front of a compare
  wire [PAIR_W-1:0] held_wide = {1'b0, rpr_duty_s7_o};

  assign lo_from_cmd   = {2'b00, duty_lo_i} - {1'b0, held_wide};
  assign up_from_cmd   = {2'b00, duty_up_i} - {1'b0, held_wide};
  assign pair_from_cmd = lo_wide + up_wide - {{(FLAG_W - PAIR_W - 1) {1'b0}}, held_wide, 1'b0};
  wire lo_below_cmd = lo_from_cmd[PAIR_W];
  wire up_below_cmd = up_from_cmd[PAIR_W];
  wire pair_zero = ~|pair_from_cmd;

  reg  farther;
  always @(*) begin
    case ({
      lo_below_cmd, up_below_cmd
    })
      2'b00:   farther = duty_up_i > duty_lo_i;
      2'b11:   farther = duty_up_i < duty_lo_i;
      2'b10:   farther = !pair_from_cmd[FLAG_W-1] && !pair_zero;
      default: farther = pair_from_cmd[FLAG_W-1];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_lo <= {BOUND_W{1'b0}};
      bound_up <= {BOUND_W{1'b0}};
      band_lo <= {BOUND_W{1'b0}};
      band_up <= {BOUND_W{1'b0}};
      mid <= {EVR_DUTY_W{1'b0}};
      integ_mid <= {EVR_SINTEG_W{1'b0}};
      recomp_mid <= {EVR_SINTEG_W{1'b0}};
      dstate_mid <= {SDSTATE_W{1'b0}};
      state_bad <= 1'b0;
      state_far <= 1'b0;
      inverted <= 1'b0;
      wide <= 1'b0;
      upper_farther <= 1'b0;
    end else if (vld_s5_i) begin
      bound_lo <= bound_lo_sum[BOUND_W-1:0];
      bound_up <= bound_up_sum[BOUND_W-1:0];
      band_lo <= band_lo_sum[BOUND_W-1:0];
      band_up <= band_up_sum[BOUND_W-1:0];
      mid <= pair_sum[PAIR_W-1:1];
      integ_mid <= integ_sum[EVR_SINTEG_W:1];
      recomp_mid <= recomp_sum[EVR_SINTEG_W:1];
      dstate_mid <= dstate_sum[SDSTATE_W:1];
      state_bad <= (held_lo_i || held_up_i) && (state_out_lo_i || state_out_up_i);
      state_far <= state_far_lo_i || state_far_up_i;
      inverted <= invert_room[FLAG_W-1];
      wide <= width_room[FLAG_W-1];
      upper_farther <= farther;
    end
  end

  // voter state, triplicated
  wire [STATE_W-1:0] state;
  reg [STATE_W-1:0] state_next;
  wire state_mismatch;
  wire request_set;
  wire request_mismatch;

  wire lock = state[STATE_W-1];
  wire [VRUN_W-1:0] vrun = state[STATE_W-2-:VRUN_W];
  wire [RRUN_W-1:0] rrun = state[STATE_W-2-VRUN_W-:RRUN_W];
  wire [RB_W-1:0] rollbacks = state[STATE_W-2-VRUN_W-RRUN_W-:RB_W];
  wire [RELOCK_W-1:0] window = state[RELOCK_W:1];
  wire exit_owed = state[0];

  // edge 7: the main command against the bounds, and while a command is
  // held, the main state against the channel state
  wire signed [BOUND_W-1:0] main = {2'b00, pid_duty_s6_i};
  wire in_bounds = main >= bound_lo && main <= bound_up && !state_bad;
  wire agree = main >= band_lo && main <= band_up && !state_far;
  wire reject_pair = inverted || wide || copies_differ_i;
  wire reject;
  wire violation = !reject_pair && !in_bounds;
  wire window_open = |window;
  wire lock_enter = violation && rollbacks == RB_LOCK && window_open;
  wire rollback = violation && !lock_enter && vrun == VRUN_ROLLBACK;
  wire reject_limit = rrun == {1'b0, cfg_rpr_reject_i};
  wire exit_take = lock && regs_commit_i;
  wire exit_wait = cfg_rpr_en_i && exit_owed && reject;
  wire vote = pid_vld_s6_i;

  wire [RRUN_W-1:0] rrun_step = (rrun == RRUN_MAX) ? rrun : rrun + 1'b1;
  wire [RELOCK_W-1:0] window_step = window_open ? window - 1'b1 : window;
  wire [RB_W-1:0] rollbacks_step = (rollbacks == RB_LOCK) ? rollbacks : rollbacks + 1'b1;

  reg lock_d;
  reg [VRUN_W-1:0] vrun_d;
  reg [RRUN_W-1:0] rrun_d;
  reg [RB_W-1:0] rollbacks_d;
  reg [RELOCK_W-1:0] window_d;

  always @(*) begin
    lock_d = lock;
    vrun_d = {VRUN_W{1'b0}};
    rrun_d = reject ? rrun_step : {RRUN_W{1'b0}};
    rollbacks_d = rollbacks;
    window_d = window_step;
    if (!cfg_rpr_en_i) begin
      lock_d = 1'b0;
      rrun_d = {RRUN_W{1'b0}};
      rollbacks_d = {RB_W{1'b0}};
      window_d = {RELOCK_W{1'b0}};
    end else if (lock) begin
      rollbacks_d = {RB_W{1'b0}};
      window_d = {RELOCK_W{1'b0}};
    end else if (lock_enter) begin
      lock_d = 1'b1;
      rollbacks_d = {RB_W{1'b0}};
      window_d = {RELOCK_W{1'b0}};
    end else if (rollback) begin
      rollbacks_d = rollbacks_step;
      window_d = cfg_rpr_relock_i;
    end else begin
      if (violation) begin
        vrun_d = vrun + 1'b1;
      end
      if (window_step == {RELOCK_W{1'b0}}) begin
        rollbacks_d = {RB_W{1'b0}};
      end
    end
  end

  always @(*) begin
    if (exit_take) begin
      state_next = {{(STATE_W - 1) {1'b0}}, 1'b1};
    end else begin
      state_next = {lock_d, vrun_d, rrun_d, rollbacks_d, window_d, exit_wait};
    end
  end

  evr_tmr_reg #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(vote || exit_take),
      .d_i(state_next),
      .q_o(state),
      .mismatch_o(state_mismatch)
  );

  // lock drops in the clock of the commit strobe, before evr_regs selects the
  // set for the next edge 0 at edge 1; the state itself clears at that edge
  assign rpr_lock_o = lock && !regs_commit_i;

  // edge 7: voted command, pulses and requests
  wire checking = cfg_rpr_en_i;
  wire unlocked_check = checking && !lock;

  // the exit rollback waits out a rejected pair, because the re-anchor of that
  // vote would leave the main on the old midpoint and the channels on the new
  wire exit_rollback = checking && exit_owed && !reject;

  // state-error repair: a pulse of the main's state checks becomes a rollback
  // request at the vote, or right away after a vote that left the request open
  wire [1:0] repair_state;
  wire repair_mismatch;
  wire repair_open = repair_state[1];
  wire repair_pending = repair_state[0];
  wire repair_pulse = pid_state_err_i && !rpr_rollback_o;
  wire repair_live = checking && !lock;
  wire repair_vote = vote && repair_live && (repair_pending || repair_pulse);

  // stale pair: the second vote in a row that finds the main inside but not
  // close, outside lock and with no rollback coming, is taken as a rejection,
  // because a fault-free main is close on every vote
  reg stale;
  wire drift = vote && unlocked_check && !reject_pair && in_bounds && !agree && !repair_vote &&
      !exit_owed;
  wire stale_reject = drift && stale;
  assign reject = reject_pair || stale_reject;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale <= 1'b0;
    end else if (vote) begin
      stale <= drift && !stale;
    end
  end

  wire repair_take = repair_vote && !reject && !lock_enter;
  wire repair_keep = repair_vote && reject;
  wire repair_direct = !vote && !upd_i && repair_open && repair_pulse;

  wire rollback_request = checking &&
      ((unlocked_check && rollback) || exit_rollback || repair_take);
  wire rollback_counted = (unlocked_check && rollback) || repair_take;

  reg [1:0] repair_next;
  always @(*) begin
    if (vote) begin
      repair_next = {checking && !lock_d && !reject && !rollback_request, repair_keep};
    end else begin
      repair_next = {
        repair_open && !upd_i && !repair_direct,
        repair_live && (repair_pending || (repair_pulse && !repair_direct))
      };
    end
  end

  // a spurious pending repair or open window would request a rollback, so
  // the repair state is triplicated like the request it leads to
  evr_tmr_reg #(
      .WIDTH(2)
  ) u_repair (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(repair_next),
      .q_o(repair_state),
      .mismatch_o(repair_mismatch)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpr_duty_s7_o <= {EVR_DUTY_W{1'b0}};
      rpr_violation_o <= 1'b0;
      rpr_reject_o <= 1'b0;
      rpr_rollback_evt_o <= 1'b0;
      anchor_main_o <= 1'b0;
      anchor_copy_lo_o <= 1'b0;
      anchor_copy_up_o <= 1'b0;
    end else if (vote) begin
      if (!checking) begin
        rpr_duty_s7_o <= pid_duty_s6_i;
      end else if (lock) begin
        if (!reject) begin
          rpr_duty_s7_o <= mid;
        end
      end else if (violation) begin
        rpr_duty_s7_o <= mid;
      end else begin
        rpr_duty_s7_o <= pid_duty_s6_i;
      end
      rpr_violation_o <= unlocked_check && violation;
      rpr_reject_o <= checking && reject;
      rpr_rollback_evt_o <= rollback_counted;
      anchor_main_o <= !checking ||
          (!lock && !exit_rollback && !repair_take && (reject || (in_bounds && agree)));
      anchor_copy_lo_o <= checking && lock && reject && !upper_farther;
      anchor_copy_up_o <= checking && lock && reject && upper_farther;
    end else begin
      rpr_violation_o <= 1'b0;
      rpr_reject_o <= 1'b0;
      rpr_rollback_evt_o <= repair_direct;
      anchor_main_o <= 1'b0;
      anchor_copy_lo_o <= 1'b0;
      anchor_copy_up_o <= 1'b0;
    end
  end

  // the two fault pulses latch faults in evr_prot, and FAULT.RPR_STOP stops
  // the rail, so they are triplicated like the state they come from
  wire lock_evt_next = vote && unlocked_check && (lock_enter || (reject && reject_limit));
  wire stop_next = vote && checking && lock && reject && reject_limit;
  wire [1:0] fault_pulse;
  wire fault_mismatch;

  evr_tmr_reg #(
      .WIDTH(2)
  ) u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i({lock_evt_next, stop_next}),
      .q_o(fault_pulse),
      .mismatch_o(fault_mismatch)
  );

  assign rpr_lock_evt_o = fault_pulse[1];
  assign rpr_stop_o = fault_pulse[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpr_vld_s7_o  <= 1'b0;
      rpr_tmr_err_o <= 1'b0;
    end else begin
      rpr_vld_s7_o  <= vote;
      rpr_tmr_err_o <= state_mismatch || request_mismatch || fault_mismatch || repair_mismatch;
    end
  end

  // rollback request, held until the next edge 0 takes it. It writes the main
  // and both channels at once, so a single upset of it would move all three
  // together unseen, and it is triplicated for that reason.
  assign request_set = (vote && rollback_request) || repair_direct;

  evr_tmr_reg #(
      .WIDTH(1)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(request_set || upd_i),
      .d_i(request_set),
      .q_o(rpr_rollback_o),
      .mismatch_o(request_mismatch)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpr_rollback_integ_o <= {EVR_INTEG_W{1'b0}};
      rollback_dmid_o <= {SDSTATE_W{1'b0}};
      rpr_rollback_err_o <= {EVR_ERR_W{1'b0}};
      rpr_rollback_guard_o <= {EVR_GUARD_WORD_W{1'b0}};
    end else if (request_set) begin
      rpr_rollback_integ_o <= {recompute_i ? recomp_mid : integ_mid, {EVR_ACC_FRAC{1'b0}}};
      rollback_dmid_o <= dstate_mid;
      rpr_rollback_err_o <= rollback_err_i;
      rpr_rollback_guard_o <= rollback_guard_i;
    end
  end

  // derivative midpoint in the main format, saturated: the channel limit of
  // +2^17 is already one step of 2^-16 past the main's range
  wire dmid_sign = rollback_dmid_o[SDSTATE_W-1];
  wire dmid_fits = dmid_sign == rollback_dmid_o[SDSTATE_W-2];

  assign rpr_rollback_dstate_o = dmid_fits ?
      {rollback_dmid_o[SDSTATE_W-2:0], {EVR_ACC_FRAC{1'b0}}} :
      {dmid_sign, {(EVR_DSTATE_W - 1) {~dmid_sign}}};

endmodule
