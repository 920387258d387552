module evr_pid_check #(
    parameter integer GROUP_N = 1,
    parameter integer OTHER_N = 1,
    parameter [GROUP_N-1:0] RESET_PARITY = {GROUP_N{1'b0}}
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [GROUP_N-1:0] write_i,
    input  wire [GROUP_N-1:0] parity_next_i,
    input  wire [GROUP_N-1:0] parity_seen_i,
    input  wire [OTHER_N-1:0] other_bad_i,
    input  wire               report_i,
    output reg                state_err_o
);

  localparam integer BAD_N = GROUP_N + OTHER_N;

  // one parity bit per group, loaded with the group's registers
  reg [GROUP_N-1:0] parity;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity <= RESET_PARITY;
    end else begin
      parity <= (parity & ~write_i) | (parity_next_i & write_i);
    end
  end

  wire [BAD_N-1:0] group_bad = {other_bad_i, parity_seen_i ^ parity};

  // one pulse per update, with the command strobe, for a group mismatch that
  // has appeared since the last one. Each group is followed on its own, so a
  // group that stays wrong does not hide an upset in another.
  reg [BAD_N-1:0] group_bad_q;
  reg state_err_pend;
  wire state_err_new = |(group_bad & ~group_bad_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_bad_q <= {BAD_N{1'b0}};
      state_err_pend <= 1'b0;
      state_err_o <= 1'b0;
    end else begin
      group_bad_q <= group_bad;
      if (report_i) begin
        state_err_pend <= 1'b0;
        state_err_o <= state_err_pend || state_err_new;
      end else begin
        state_err_pend <= state_err_pend || state_err_new;
        state_err_o <= 1'b0;
      end
    end
  end

endmodule
