module evr_prot_seq (
    clk,
    rst_n,
    enable_i,
    uvlo_i,
    latch_i,
    hiccup_i,
    wait_end_i,
    ref_at_target_i,
    ref_at_zero_i,
    run_o,
    run_next_o,
    ramp_o,
    running_o,
    regulate_o,
    tmr_err_o
);

  `include "evr_states.vh"

  // sequencer outputs, registered together with the run state
  localparam integer SEQ_W = EVR_RAMP_W + 2;
  localparam integer SEQ_RUNNING = EVR_RAMP_W;
  localparam integer SEQ_REGULATE = EVR_RAMP_W + 1;

  input wire clk;
  input wire rst_n;
  input wire enable_i;
  input wire uvlo_i;
  input wire latch_i;
  input wire hiccup_i;
  input wire wait_end_i;
  input wire ref_at_target_i;
  input wire ref_at_zero_i;
  output wire [EVR_RUN_W-1:0] run_o;
  output reg [EVR_RUN_W-1:0] run_next_o;
  output wire [EVR_RAMP_W-1:0] ramp_o;
  output wire running_o;
  output wire regulate_o;
  output wire tmr_err_o;

  wire [EVR_RUN_W-1:0] run_q;
  wire [SEQ_W-1:0] seq_q;
  reg [SEQ_W-1:0] seq_d;
  wire [1:0] mismatch;

  // the fault bits first
  always @* begin
    run_next_o = run_q;
    if (latch_i) begin
      run_next_o = EVR_RUN_FAULT;
    end else if (hiccup_i) begin
      run_next_o = EVR_RUN_HICCUP;
    end else if (wait_end_i) begin
      run_next_o = (enable_i && !uvlo_i) ? EVR_RUN_SOFT_START : EVR_RUN_OFF;
    end else begin
      case (run_q)
        EVR_RUN_OFF: begin
          if (enable_i && !uvlo_i) begin
            run_next_o = EVR_RUN_SOFT_START;
          end
        end
        EVR_RUN_SOFT_START: begin
          if (uvlo_i) begin
            run_next_o = EVR_RUN_OFF;
          end else if (!enable_i) begin
            run_next_o = EVR_RUN_SOFT_STOP;
          end else if (ref_at_target_i) begin
            run_next_o = EVR_RUN_REGULATE;
          end
        end
        EVR_RUN_REGULATE: begin
          if (uvlo_i) begin
            run_next_o = EVR_RUN_OFF;
          end else if (!enable_i) begin
            run_next_o = EVR_RUN_SOFT_STOP;
          end
        end
        EVR_RUN_SOFT_STOP: begin
          if (uvlo_i || ref_at_zero_i) begin
            run_next_o = EVR_RUN_OFF;
          end
        end
        default: begin
          run_next_o = EVR_RUN_OFF;
        end
      endcase
    end
  end

  always @* begin
    seq_d = {SEQ_W{1'b0}};
    case (run_next_o)
      EVR_RUN_SOFT_START: begin
        seq_d[EVR_RAMP_W-1:0] = EVR_RAMP_START;
        seq_d[SEQ_RUNNING] = 1'b1;
      end
      EVR_RUN_REGULATE: begin
        seq_d[EVR_RAMP_W-1:0] = EVR_RAMP_TRACK;
        seq_d[SEQ_RUNNING] = 1'b1;
        seq_d[SEQ_REGULATE] = 1'b1;
      end
      EVR_RUN_SOFT_STOP: begin
        seq_d[EVR_RAMP_W-1:0] = EVR_RAMP_STOP;
        seq_d[SEQ_RUNNING] = 1'b1;
      end
      default: begin
        seq_d[EVR_RAMP_W-1:0] = EVR_RAMP_ZERO;
      end
    endcase
  end

  evr_tmr_reg #(
      .WIDTH(EVR_RUN_W),
      .RESET_VALUE(EVR_RUN_OFF)
  ) u_run (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(run_next_o),
      .q_o(run_q),
      .mismatch_o(mismatch[0])
  );

  evr_tmr_reg #(
      .WIDTH(SEQ_W),
      .RESET_VALUE({SEQ_W{1'b0}})
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(seq_d),
      .q_o(seq_q),
      .mismatch_o(mismatch[1])
  );

  assign run_o = run_q;
  assign ramp_o = seq_q[EVR_RAMP_W-1:0];
  assign running_o = seq_q[SEQ_RUNNING];
  assign regulate_o = seq_q[SEQ_REGULATE];
  assign tmr_err_o = |mismatch;

endmodule
