module evr_phmgr_chk #(
    parameter integer PHASES = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire                upd_i,
    input wire                regulate_i,
    input wire                cfg_manage_i,
    input wire [        15:0] cfg_dwell_i,
    input wire [         8:0] cfg_period_i,
    input wire                tre_active_i,
    input wire                bank_hold_i,
    input wire                staged_fault,
    input wire [  PHASES-1:0] staged_mask,
    input wire                withdraw,
    input wire [  PHASES-1:0] healthy,
    input wire                request,
    input wire                ready,
    input wire [  PHASES-1:0] source_mask,
    input wire [PHASES*9-1:0] computed,
    input wire                do_swap,
    input wire [  PHASES-1:0] leave,
    input wire [  PHASES-1:0] enter,
    input wire [         3:0] phmgr_bank_o,
    input wire [  PHASES-1:0] phmgr_mask_o,
    input wire [         3:0] phmgr_count_o,
    input wire [PHASES*9-1:0] phmgr_offset_o,
    input wire                phmgr_no_phase_o
);

  `include "evr_formats.vh"

  localparam integer N = PHASES;
  localparam integer OFS_W = EVR_COARSE_W;
  localparam integer TIMER_W = EVR_PH_TIMER_W;
  localparam integer STALE_W = 5;
  localparam [TIMER_W-1:0] TIMER_MAX = {TIMER_W{1'b1}};

  wire managed = cfg_manage_i && regulate_i;

  // updates in REGULATE since the presented set last changed, in place or not
  reg [TIMER_W-1:0] dwell_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_seen <= {TIMER_W{1'b0}};
    end else if (!$stable(phmgr_count_o) || !$stable(phmgr_mask_o)) begin
      dwell_seen <= (upd_i && regulate_i) ? {{(TIMER_W - 1) {1'b0}}, 1'b1} : {TIMER_W{1'b0}};
    end else if (upd_i) begin
      dwell_seen <= !regulate_i ? {TIMER_W{1'b0}} :
          (dwell_seen == TIMER_MAX) ? TIMER_MAX : dwell_seen + 1'b1;
    end
  end

  // outputs change only at edge 0
  a_mask_at_update :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(phmgr_mask_o) |-> $past(upd_i));
  a_count_at_update :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(phmgr_count_o) |-> $past(upd_i));
  a_offset_at_update :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(phmgr_offset_o) |-> $past(upd_i));
  a_bank_at_update :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(phmgr_bank_o) |-> $past(upd_i));

  a_count_popcount :
  assert property (@(posedge clk) disable iff (!rst_n) phmgr_count_o == $countones(phmgr_mask_o));
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (phmgr_count_o <= N) && (phmgr_bank_o <= N));

  // the count moves only to the announced bank, one announce at a time
  a_count_follows_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$stable(phmgr_count_o) |-> (phmgr_count_o == $past(phmgr_bank_o)));
  a_announce_from_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$stable(phmgr_bank_o) |-> $past((phmgr_bank_o == phmgr_count_o) || withdraw));
  a_present_next_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(upd_i && ready && !bank_hold_i && (phmgr_bank_o != phmgr_count_o)) |->
      (phmgr_count_o == $past(phmgr_bank_o)));

  // count and bank land on one update, a fault removal included
  a_count_with_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$stable(phmgr_count_o) |-> $past(!bank_hold_i));

  // a waiting set gives way to a faulted phase, an override or an all-in request
  wire waiting_unhealthy = ((staged_mask & ~healthy) != 0) ||
      (!staged_fault && ((phmgr_mask_o & ~healthy) != 0));
  wire waiting_all_in = !staged_fault && (tre_active_i || request) && (staged_mask != healthy);

  a_withdraw_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      withdraw |-> (bank_hold_i && (waiting_unhealthy || waiting_all_in)));
  a_withdraw_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && bank_hold_i && (phmgr_bank_o != phmgr_count_o) &&
       (waiting_unhealthy || waiting_all_in)) |-> withdraw);

  // a move by current only after the dwell and outside an override
  a_move_after_dwell :
  assert property (@(posedge clk) disable iff (!rst_n)
      ($past(upd_i && managed && ((phmgr_mask_o & ~healthy) == 0) && !request) &&
       !$stable(phmgr_bank_o)) |-> $past((dwell_seen >= cfg_dwell_i) && !tre_active_i));
  a_move_one_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      ($past(upd_i && managed && ((phmgr_mask_o & ~healthy) == 0) && !request) &&
       !$stable(phmgr_bank_o)) |->
      ((phmgr_bank_o == $past(phmgr_count_o) + 1'b1) || (phmgr_bank_o + 1'b1 == $past(phmgr_count_o))));

  // an in-place change swaps one active phase for one idle healthy phase
  a_swap_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_i && do_swap) |-> ($onehot(leave) && $onehot(enter) && ((leave & ~phmgr_mask_o) == 0) &&
                              ((enter & (phmgr_mask_o | ~healthy)) == 0)));
  a_swap_keeps_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(upd_i && do_swap) |-> ($stable(phmgr_count_o) && (phmgr_bank_o == phmgr_count_o)));

  a_no_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> (phmgr_no_phase_o == $past(healthy == 0)));

  genvar k;
  generate
    for (k = 0; k < N; k = k + 1) begin : g_phase
      wire [OFS_W-1:0] offset = phmgr_offset_o[k*OFS_W+:OFS_W];
      wire [OFS_W-1:0] next_offset = computed[k*OFS_W+:OFS_W];

      // edges 0 at which the phase stayed active while not healthy
      reg [STALE_W-1:0] stale;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stale <= {STALE_W{1'b0}};
        end else if (!phmgr_mask_o[k] || healthy[k]) begin
          stale <= {STALE_W{1'b0}};
        end else if (upd_i && (stale != {STALE_W{1'b1}})) begin
          stale <= stale + 1'b1;
        end
      end

      a_idle_offset_zero :
      assert property (@(posedge clk) disable iff (!rst_n) !phmgr_mask_o[k] |-> (offset == 0));
      a_ready_offset_in_period :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ready && source_mask[k] && (cfg_period_i != 0)) |-> (next_offset < cfg_period_i));
      // Faulted phases are replaced one per edge 0, and a staged set can wait a few edges for
      // its offsets when updates come closer than three clocks, so the bound is N + 6.
      a_unhealthy_removed :
      assert property (@(posedge clk) disable iff (!rst_n) stale <= N + 6);
    end
  endgenerate

endmodule

bind evr_phmgr evr_phmgr_chk #(
    .PHASES(PHASES)
) u_phmgr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_i(upd_i),
    .regulate_i(regulate_i),
    .cfg_manage_i(cfg_manage_i),
    .cfg_dwell_i(cfg_dwell_i),
    .cfg_period_i(cfg_period_i),
    .tre_active_i(tre_active_i),
    .bank_hold_i(bank_hold_i),
    .staged_fault(staged_fault),
    .staged_mask(staged_mask),
    .withdraw(withdraw),
    .healthy(healthy),
    .request(request),
    .ready(ready),
    .source_mask(source_mask),
    .computed(computed),
    .do_swap(do_swap),
    .leave(leave),
    .enter(enter),
    .phmgr_bank_o(phmgr_bank_o),
    .phmgr_mask_o(phmgr_mask_o),
    .phmgr_count_o(phmgr_count_o),
    .phmgr_offset_o(phmgr_offset_o),
    .phmgr_no_phase_o(phmgr_no_phase_o)
);
