module evr_phmgr #(
    parameter integer PHASES = 8
) (
    clk,
    rst_n,
    upd_i,
    regulate_i,
    itot_i,
    cfg_installed_i,
    cfg_manage_i,
    cfg_rotate_i,
    cfg_dwell_i,
    cfg_rotate_time_i,
    cfg_ph_filter_i,
    cfg_ph_add_i,
    cfg_ph_drop_i,
    cfg_dvid_fast_i,
    cfg_dvid_slew_i,
    cfg_vid_i,
    ref_value_i,
    cfg_period_i,
    phase_fault_i,
    tre_apply_i,
    tre_active_i,
    bank_hold_i,
    phmgr_bank_o,
    phmgr_count_o,
    phmgr_mask_o,
    phmgr_offset_o,
    phmgr_no_phase_o,
    phmgr_dvid_up_o,
    phmgr_tmr_err_o
);

  `include "evr_formats.vh"

  localparam integer N = PHASES;
  localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam integer COUNT_W = EVR_PH_COUNT_W;
  localparam integer TIMER_W = EVR_PH_TIMER_W;
  localparam integer SLOT_W = N * IDX_W;
  localparam integer OFS_W = EVR_COARSE_W;
  localparam integer TABLE_W = N * OFS_W;
  localparam integer LEVELS_W = EVR_PH_LEVELS * EVR_ITOT_W;
  localparam integer STAGED_W = N + 2;
  localparam integer FLAG_W = 3;
  localparam integer TMR_NUM = 12;
  localparam integer LAST_INDEX = N - 1;
  localparam [IDX_W-1:0] LAST_PHASE = LAST_INDEX[IDX_W-1:0];
  localparam [TIMER_W-1:0] TIMER_MAX = {TIMER_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire upd_i;
  input wire regulate_i;
  input wire [EVR_ITOT_W-1:0] itot_i;
  input wire [N-1:0] cfg_installed_i;
  input wire cfg_manage_i;
  input wire cfg_rotate_i;
  input wire [TIMER_W-1:0] cfg_dwell_i;
  input wire [TIMER_W-1:0] cfg_rotate_time_i;
  input wire [EVR_PH_FILTER_W-1:0] cfg_ph_filter_i;
  input wire [LEVELS_W-1:0] cfg_ph_add_i;
  input wire [LEVELS_W-1:0] cfg_ph_drop_i;
  input wire [EVR_SLEW_W-1:0] cfg_dvid_fast_i;
  input wire [EVR_SLEW_W-1:0] cfg_dvid_slew_i;
  input wire [EVR_DAC_W-1:0] cfg_vid_i;
  input wire [EVR_REF_W-1:0] ref_value_i;
  input wire [EVR_COARSE_W-1:0] cfg_period_i;
  input wire [N-1:0] phase_fault_i;
  input wire tre_apply_i;
  input wire tre_active_i;
  input wire bank_hold_i;
  output wire [COUNT_W-1:0] phmgr_bank_o;
  output wire [COUNT_W-1:0] phmgr_count_o;
  output wire [N-1:0] phmgr_mask_o;
  output wire [TABLE_W-1:0] phmgr_offset_o;
  output wire phmgr_no_phase_o;
  output wire phmgr_dvid_up_o;
  output wire phmgr_tmr_err_o;

  function [COUNT_W-1:0] popcount;
    input [N-1:0] mask;
    integer i;
    begin
      popcount = {COUNT_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        popcount = popcount + {{(COUNT_W - 1) {1'b0}}, mask[i]};
      end
    end
  endfunction

  // slot of each phase in index order, 0 outside the mask
  function [SLOT_W-1:0] index_slots;
    input [N-1:0] mask;
    integer i;
    reg [IDX_W-1:0] next;
    begin
      index_slots = {SLOT_W{1'b0}};
      next = {IDX_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (mask[i]) begin
          index_slots[i*IDX_W+:IDX_W] = next;
          next = next + 1'b1;
        end
      end
    end
  endfunction

  // first set bit after position in cyclic index order, as a one-hot mask
  function [N-1:0] first_after;
    input [N-1:0] mask;
    input [IDX_W-1:0] position;
    integer i;
    begin
      first_after = {N{1'b0}};
      for (i = N - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          first_after = {{(N - 1) {1'b0}}, 1'b1} << i;
        end
      end
      for (i = N - 1; i >= 0; i = i - 1) begin
        if (mask[i] && (i[IDX_W-1:0] > position)) begin
          first_after = {{(N - 1) {1'b0}}, 1'b1} << i;
        end
      end
    end
  endfunction

  function [IDX_W-1:0] index_of;
    input [N-1:0] onehot;
    integer i;
    begin
      index_of = {IDX_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (onehot[i]) begin
          index_of = i[IDX_W-1:0];
        end
      end
    end
  endfunction

  wire [TMR_NUM-1:0] mismatch;

  // presented set and staging
  wire [N-1:0] mask_q;
  wire [COUNT_W-1:0] count_q;
  wire [SLOT_W-1:0] slot_q;
  wire [TABLE_W-1:0] offset_q;
  wire [COUNT_W-1:0] bank_q;
  wire [STAGED_W-1:0] staged_q;
  wire staged_valid = staged_q[N];
  wire staged_fault = staged_q[N+1];
  wire [N-1:0] staged_mask = staged_q[N-1:0];
  wire [SLOT_W-1:0] staged_slot = index_slots(staged_mask);

  wire [TIMER_W-1:0] dwell_q;
  wire [TIMER_W-1:0] timer_q;
  wire [IDX_W-1:0] pointer_q;
  wire [FLAG_W-1:0] flag_q;
  wire request_q = flag_q[2];
  wire dvid_up_q = flag_q[1];
  wire no_phase_q = flag_q[0];

  // total-current filter and thresholds
  wire add_flag;
  wire drop_flag;
  wire filter_tmr_err;

  evr_phmgr_filter u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .upd_i(upd_i),
      .itot_i(itot_i),
      .count_i(count_q),
      .cfg_ph_filter_i(cfg_ph_filter_i),
      .cfg_ph_add_i(cfg_ph_add_i),
      .cfg_ph_drop_i(cfg_ph_drop_i),
      .add_o(add_flag),
      .drop_o(drop_flag),
      .tmr_err_o(filter_tmr_err)
  );

  // offsets of the staged set, or of the presented set with none staged
  wire [N-1:0] source_mask = staged_valid ? staged_mask : mask_q;
  wire [SLOT_W-1:0] source_slot = staged_valid ? staged_slot : slot_q;
  wire [COUNT_W-1:0] source_count = staged_valid ? bank_q : count_q;
  wire [TABLE_W-1:0] computed;
  wire ready;
  wire offset_tmr_err;

  evr_phmgr_offset #(
      .PHASES(N)
  ) u_offset (
      .clk(clk),
      .rst_n(rst_n),
      .mask_i(source_mask),
      .slot_i(source_slot),
      .count_i(source_count),
      .period_i(cfg_period_i),
      .offset_o(computed),
      .ready_o(ready),
      .tmr_err_o(offset_tmr_err)
  );

  // phase sets
  wire [N-1:0] healthy = cfg_installed_i & ~phase_fault_i;
  wire [N-1:0] idle = healthy & ~mask_q;
  wire [N-1:0] unhealthy = mask_q & ~healthy;
  wire [COUNT_W-1:0] healthy_count = popcount(healthy);
  wire fixed_differs = (mask_q != healthy) || (slot_q != index_slots(healthy));

  // all-in requests
  wire [EVR_REF_W-1:0] vid_value = {cfg_vid_i, {EVR_REF_FRAC_W{1'b0}}};
  wire dvid_up = regulate_i && (ref_value_i < vid_value) && (cfg_dvid_slew_i > cfg_dvid_fast_i);
  wire dvid_start = dvid_up && !dvid_up_q;
  wire request = request_q || tre_apply_i || dvid_start;

  // a set that waits for its put-off bank switch gives way to a fault, an override or an
  // all-in request, so none of them waits for the repair
  wire staged_held = staged_valid && bank_hold_i;
  wire staged_unhealthy = (staged_mask & ~healthy) != {N{1'b0}};
  wire all_in_due = (tre_active_i || request) && (staged_mask != healthy);
  wire withdraw = staged_held &&
      (staged_unhealthy || (!staged_fault && ((unhealthy != {N{1'b0}}) || all_in_due)));
  wire staged_live = staged_valid && !withdraw;

  // moves by current and rotation
  wire managed = cfg_manage_i && regulate_i;
  wire move_allowed = !tre_active_i && (dwell_q >= cfg_dwell_i);
  wire add_wanted = (add_flag || (count_q == {COUNT_W{1'b0}})) && (count_q < healthy_count);
  wire drop_wanted = drop_flag && (count_q > {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire add_move = move_allowed && add_wanted;
  wire drop_move = move_allowed && drop_wanted;
  wire [TIMER_W:0] timer_next = {1'b0, timer_q} + 1'b1;
  wire rotate_on = cfg_manage_i && cfg_rotate_i && regulate_i;

  // a swap restarts the dwell, so a due rotation waits for a wanted move to keep it from
  // being put off for good when ROTATE is shorter than DWELL
  // it also waits one PWM counter cycle after a present or swap, so that every channel kept by
  // a drop has started its raised period before it can leave
  wire [EVR_COARSE_W:0] cycle_wait = {5'd0, cfg_period_i[EVR_COARSE_W-1:4]} +
      {9'd0, |cfg_period_i[3:0]} + 1'b1;
  wire cycle_passed = dwell_q >= {{(TIMER_W - EVR_COARSE_W - 1) {1'b0}}, cycle_wait};
  wire rotate_due = rotate_on && !tre_active_i && (timer_next >= {1'b0, cfg_rotate_time_i}) &&
      cycle_passed && !add_wanted && !drop_wanted;

  // phase in the highest slot
  reg [N-1:0] last_slot;
  integer k;

  always @* begin
    last_slot = {N{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (mask_q[k] && ({{(COUNT_W - IDX_W) {1'b0}}, slot_q[k*IDX_W+:IDX_W]} + 1'b1 == count_q)) begin
        last_slot[k] = 1'b1;
      end
    end
  end

  // leaving and entering phases of an in-place change
  wire [N-1:0] fault_leave = first_after(unhealthy, LAST_PHASE);
  wire [N-1:0] fault_enter = first_after(idle, LAST_PHASE);
  wire [N-1:0] rotate_leave = first_after(mask_q, pointer_q);
  wire [N-1:0] rotate_enter = first_after(idle, index_of(rotate_leave));

  // decision at edge 0, first rule that applies
  reg do_present;
  reg do_stage;
  reg stage_fault;
  reg do_swap;
  reg do_rotate;
  reg clear_request;
  reg [N-1:0] target;
  reg [N-1:0] leave;
  reg [N-1:0] enter;

  always @* begin
    do_present = 1'b0;
    do_stage = 1'b0;
    stage_fault = unhealthy != {N{1'b0}};
    do_swap = 1'b0;
    do_rotate = 1'b0;
    clear_request = 1'b0;
    target = mask_q;
    leave = {N{1'b0}};
    enter = {N{1'b0}};
    if (staged_live) begin
      do_present = ready && !staged_held;
    end else if (!managed) begin
      do_stage = fixed_differs;
      target   = healthy;
    end else if (unhealthy != {N{1'b0}}) begin
      if (idle != {N{1'b0}}) begin
        do_swap = 1'b1;
        leave   = fault_leave;
        enter   = fault_enter;
      end else begin
        do_stage = 1'b1;
        target   = mask_q & healthy;
      end
    end else if (request) begin
      clear_request = 1'b1;
      do_stage = (mask_q != healthy);
      target = healthy;
    end else if (add_move) begin
      do_stage = 1'b1;
      target   = mask_q | fault_enter;
    end else if (drop_move) begin
      do_stage = 1'b1;
      target   = mask_q & ~last_slot;
    end else if (rotate_due) begin
      do_rotate = 1'b1;
      if ((mask_q != {N{1'b0}}) && (idle != {N{1'b0}})) begin
        do_swap = 1'b1;
        leave   = rotate_leave;
        enter   = rotate_enter;
      end
    end
  end

  // in-place change on the offsets in use
  wire [TABLE_W-1:0] offset_base = (ready && !staged_valid) ? computed : offset_q;
  reg [OFS_W-1:0] moved_offset;
  reg [IDX_W-1:0] moved_slot;
  reg [TABLE_W-1:0] swap_offset;
  reg [SLOT_W-1:0] swap_slot;

  always @* begin
    moved_offset = {OFS_W{1'b0}};
    moved_slot   = {IDX_W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (leave[k]) begin
        moved_offset = offset_base[k*OFS_W+:OFS_W];
        moved_slot   = slot_q[k*IDX_W+:IDX_W];
      end
    end
    swap_offset = offset_base;
    swap_slot   = slot_q;
    for (k = 0; k < N; k = k + 1) begin
      if (enter[k]) begin
        swap_offset[k*OFS_W+:OFS_W] = moved_offset;
        swap_slot[k*IDX_W+:IDX_W]   = moved_slot;
      end else if (leave[k]) begin
        swap_offset[k*OFS_W+:OFS_W] = {OFS_W{1'b0}};
        swap_slot[k*IDX_W+:IDX_W]   = {IDX_W{1'b0}};
      end
    end
  end

  // next state, loaded at edge 0
  wire [N-1:0] mask_d = do_present ? staged_mask : (mask_q & ~leave) | enter;
  wire [COUNT_W-1:0] count_d = do_present ? bank_q : count_q;
  wire [SLOT_W-1:0] slot_d = do_present ? staged_slot : swap_slot;
  wire [TABLE_W-1:0] offset_d = (do_present || staged_live) ? (do_present ? computed : offset_q) :
      swap_offset;
  wire [COUNT_W-1:0] bank_d = do_stage ? popcount(target) : withdraw ? count_q : bank_q;
  wire [STAGED_W-1:0] staged_d = do_stage ? {stage_fault, 1'b1, target} :
      (do_present || withdraw) ? {STAGED_W{1'b0}} : staged_q;

  // an in-place swap restarts the dwell too, because the entering phase joins Itot at 0 A
  wire [TIMER_W-1:0] dwell_d = (do_present || do_swap || !regulate_i) ? {TIMER_W{1'b0}} :
      (dwell_q == TIMER_MAX) ? TIMER_MAX : dwell_q + 1'b1;
  wire [TIMER_W-1:0] timer_d = (!rotate_on || do_rotate) ? {TIMER_W{1'b0}} :
      (timer_q == TIMER_MAX) ? TIMER_MAX : timer_next[TIMER_W-1:0];
  wire [IDX_W-1:0] pointer_d = (do_rotate && do_swap) ? index_of(leave) : pointer_q;

  // request and up flag move at edge 0, the no-phase flag every clock
  wire request_d = upd_i ? (managed && request && !clear_request) : (request_q || tre_apply_i);
  wire dvid_up_d = upd_i ? dvid_up : dvid_up_q;
  wire no_phase_d = (healthy == {N{1'b0}});

  evr_tmr_reg #(
      .WIDTH(N),
      .RESET_VALUE({N{1'b0}})
  ) u_mask (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_i),
      .d_i(mask_d),
      .q_o(mask_q),
      .mismatch_o(mismatch[0])
  );

  evr_tmr_reg #(
      .WIDTH(COUNT_W),
      .RESET_VALUE({COUNT_W{1'b0}})
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_i),
      .d_i(count_d),
      .q_o(count_q),
      .mismatch_o(mismatch[1])
  );

  evr_tmr_reg #(
      .WIDTH(SLOT_W),
      .RESET_VALUE({SLOT_W{1'b0}})
  ) u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_i),
      .d_i(slot_d),
      .q_o(slot_q),
      .mismatch_o(mismatch[2])
  );

  evr_tmr_reg #(
      .WIDTH(TABLE_W),
      .RESET_VALUE({TABLE_W{1'b0}})
  ) u_shown_offset (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_i),
      .d_i(offset_d),
      .q_o(offset_q),
      .mismatch_o(mismatch[3])
  );

  evr_tmr_reg #(
      .WIDTH(COUNT_W),
      .RESET_VALUE({COUNT_W{1'b0}})
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_i),
      .d_i(bank_d),
      .q_o(bank_q),
      .mismatch_o(mismatch[4])
  );

  evr_tmr_reg #(
      .WIDTH(STAGED_W),
      .RESET_VALUE({STAGED_W{1'b0}})
  ) u_staged (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_i),
      .d_i(staged_d),
      .q_o(staged_q),
      .mismatch_o(mismatch[5])
  );

  evr_tmr_reg #(
      .WIDTH(TIMER_W),
      .RESET_VALUE({TIMER_W{1'b0}})
  ) u_dwell (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_i),
      .d_i(dwell_d),
      .q_o(dwell_q),
      .mismatch_o(mismatch[6])
  );

  evr_tmr_reg #(
      .WIDTH(TIMER_W),
      .RESET_VALUE({TIMER_W{1'b0}})
  ) u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_i),
      .d_i(timer_d),
      .q_o(timer_q),
      .mismatch_o(mismatch[7])
  );

  evr_tmr_reg #(
      .WIDTH(IDX_W),
      .RESET_VALUE(LAST_PHASE)
  ) u_pointer (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(upd_i),
      .d_i(pointer_d),
      .q_o(pointer_q),
      .mismatch_o(mismatch[8])
  );

  evr_tmr_reg #(
      .WIDTH(FLAG_W),
      .RESET_VALUE({FLAG_W{1'b0}})
  ) u_flag (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i({request_d, dvid_up_d, no_phase_d}),
      .q_o(flag_q),
      .mismatch_o(mismatch[9])
  );

  assign mismatch[10] = filter_tmr_err;
  assign mismatch[11] = offset_tmr_err;

  reg tmr_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_err_q <= 1'b0;
    end else begin
      tmr_err_q <= |mismatch;
    end
  end

  assign phmgr_bank_o = bank_q;
  assign phmgr_count_o = count_q;
  assign phmgr_mask_o = mask_q;
  assign phmgr_offset_o = offset_q;
  assign phmgr_no_phase_o = no_phase_q;
  assign phmgr_dvid_up_o = dvid_up_q;
  assign phmgr_tmr_err_o = tmr_err_q;

endmodule
