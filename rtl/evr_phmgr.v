module evr_phmgr #(
    parameter integer PHASES = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                upd_i,
    input  wire [  PHASES-1:0] cfg_installed_i,
    input  wire [         8:0] cfg_period_i,
    input  wire [  PHASES-1:0] phase_fault_i,
    output wire [  PHASES-1:0] phmgr_mask_o,
    output wire [         3:0] phmgr_count_o,
    output wire [PHASES*9-1:0] phmgr_offset_o,
    output wire                phmgr_tmr_err_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"

  localparam integer N = PHASES;
  localparam integer COUNT_W = EVR_STATUS_COUNT_W;
  localparam integer OFS_W = EVR_COARSE_W;
  localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam integer ACC_W = EVR_COARSE_W + EVR_INVN_W;
  localparam integer TMR_NUM = 7;
  localparam integer LAST_PHASE = N - 1;

  // offset pass stages
  localparam integer STAGE_W = 2;
  localparam [STAGE_W-1:0] STAGE_IDLE = 2'd0;
  localparam [STAGE_W-1:0] STAGE_LOOKUP = 2'd1;
  localparam [STAGE_W-1:0] STAGE_SCALE = 2'd2;
  localparam [STAGE_W-1:0] STAGE_WALK = 2'd3;

  // ceil(65536 / n), entry 0 unused
  function [EVR_INVN_W-1:0] inverse;
    input [COUNT_W-1:0] count;
    begin
      case (count)
        4'd1: inverse = 17'd65536;
        4'd2: inverse = 17'd32768;
        4'd3: inverse = 17'd21846;
        4'd4: inverse = 17'd16384;
        4'd5: inverse = 17'd13108;
        4'd6: inverse = 17'd10923;
        4'd7: inverse = 17'd9363;
        4'd8: inverse = 17'd8192;
        default: inverse = {EVR_INVN_W{1'b0}};
      endcase
    end
  endfunction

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

  // target set, the phases that may switch
  wire [N-1:0] target_mask = cfg_installed_i & ~phase_fault_i;

  // snapshot of the target that the pass works on
  localparam integer SNAP_W = 1 + N + COUNT_W + EVR_COARSE_W;
  wire [SNAP_W-1:0] snap_q;
  wire [SNAP_W-1:0] snap_d;
  wire snap_valid_q = snap_q[SNAP_W-1];
  wire [N-1:0] snap_mask_q = snap_q[COUNT_W+EVR_COARSE_W+:N];
  wire [COUNT_W-1:0] snap_count_q = snap_q[EVR_COARSE_W+:COUNT_W];
  wire [EVR_COARSE_W-1:0] snap_period_q = snap_q[EVR_COARSE_W-1:0];

  wire restart = !snap_valid_q || (target_mask != snap_mask_q) || (cfg_period_i != snap_period_q);

  assign snap_d = restart ? {1'b1, target_mask, popcount(target_mask), cfg_period_i} : snap_q;

  // pass control: stage, ready flag, phase index
  localparam integer CTRL_W = STAGE_W + 1 + IDX_W;
  wire [CTRL_W-1:0] ctrl_q;
  reg [CTRL_W-1:0] ctrl_d;
  wire [STAGE_W-1:0] stage_q = ctrl_q[IDX_W+1+:STAGE_W];
  wire ready_q = ctrl_q[IDX_W];
  wire [IDX_W-1:0] index_q = ctrl_q[IDX_W-1:0];

  always @* begin
    ctrl_d = ctrl_q;
    if (restart) begin
      ctrl_d = {STAGE_LOOKUP, 1'b0, {IDX_W{1'b0}}};
    end else begin
      case (stage_q)
        STAGE_LOOKUP: begin
          ctrl_d[IDX_W+1+:STAGE_W] = STAGE_SCALE;
        end
        STAGE_SCALE: begin
          ctrl_d[IDX_W+1+:STAGE_W] = STAGE_WALK;
        end
        STAGE_WALK: begin
          if (index_q == LAST_PHASE[IDX_W-1:0]) begin
            ctrl_d = {STAGE_IDLE, 1'b1, {IDX_W{1'b0}}};
          end else begin
            ctrl_d[IDX_W-1:0] = index_q + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // 1/count, then period times 1/count
  wire [EVR_INVN_W-1:0] inverse_q;
  wire [EVR_INVN_W-1:0] inverse_d = (stage_q == STAGE_LOOKUP) ? inverse(snap_count_q) : inverse_q;
  wire [ACC_W-1:0] step_q;
  wire [ACC_W-1:0] step_product = {{EVR_INVN_W{1'b0}}, snap_period_q} *
      {{EVR_COARSE_W{1'b0}}, inverse_q};
  wire [ACC_W-1:0] step_d = (stage_q == STAGE_SCALE) ? step_product : step_q;

  // walk the phases in index order, slot s sits at s times the step
  wire [ACC_W-1:0] angle_q;
  reg [ACC_W-1:0] angle_d;
  wire [N*OFS_W-1:0] work_q;
  reg [N*OFS_W-1:0] work_d;
  wire walk_active = snap_mask_q[index_q];
  integer k;

  always @* begin
    angle_d = angle_q;
    work_d  = work_q;
    if (stage_q == STAGE_SCALE) begin
      angle_d = {ACC_W{1'b0}};
    end else if (stage_q == STAGE_WALK) begin
      for (k = 0; k < N; k = k + 1) begin
        if (index_q == k[IDX_W-1:0]) begin
          work_d[k*OFS_W+:OFS_W] = walk_active ? angle_q[EVR_INVN_FRAC+:OFS_W] : {OFS_W{1'b0}};
        end
      end
      if (walk_active) begin
        angle_d = angle_q + step_q;
      end
    end
  end

  // presented set, loaded at an update boundary once a pass is complete
  localparam integer OUT_W = N + COUNT_W + N * OFS_W;
  wire [  OUT_W-1:0] out_q;
  wire [  OUT_W-1:0] out_d = (upd_i && ready_q) ? {snap_mask_q, snap_count_q, work_q} : out_q;

  // state registers
  wire [TMR_NUM-1:0] mismatch;

  evr_tmr_reg #(
      .WIDTH(SNAP_W),
      .RESET_VALUE({SNAP_W{1'b0}})
  ) u_snap (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(snap_d),
      .q_o(snap_q),
      .mismatch_o(mismatch[0])
  );

  evr_tmr_reg #(
      .WIDTH(CTRL_W),
      .RESET_VALUE({CTRL_W{1'b0}})
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(ctrl_d),
      .q_o(ctrl_q),
      .mismatch_o(mismatch[1])
  );

  evr_tmr_reg #(
      .WIDTH(EVR_INVN_W),
      .RESET_VALUE({EVR_INVN_W{1'b0}})
  ) u_inverse (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(inverse_d),
      .q_o(inverse_q),
      .mismatch_o(mismatch[2])
  );

  evr_tmr_reg #(
      .WIDTH(ACC_W),
      .RESET_VALUE({ACC_W{1'b0}})
  ) u_step (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(step_d),
      .q_o(step_q),
      .mismatch_o(mismatch[3])
  );

  evr_tmr_reg #(
      .WIDTH(ACC_W),
      .RESET_VALUE({ACC_W{1'b0}})
  ) u_angle (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(angle_d),
      .q_o(angle_q),
      .mismatch_o(mismatch[4])
  );

  evr_tmr_reg #(
      .WIDTH(N * OFS_W),
      .RESET_VALUE({(N * OFS_W) {1'b0}})
  ) u_work (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(work_d),
      .q_o(work_q),
      .mismatch_o(mismatch[5])
  );

  evr_tmr_reg #(
      .WIDTH(OUT_W),
      .RESET_VALUE({OUT_W{1'b0}})
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(out_d),
      .q_o(out_q),
      .mismatch_o(mismatch[6])
  );

  reg tmr_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_err_q <= 1'b0;
    end else begin
      tmr_err_q <= |mismatch;
    end
  end

  assign phmgr_mask_o = out_q[COUNT_W+N*OFS_W+:N];
  assign phmgr_count_o = out_q[N*OFS_W+:COUNT_W];
  assign phmgr_offset_o = out_q[N*OFS_W-1:0];
  assign phmgr_tmr_err_o = tmr_err_q;

endmodule
