module evr_regs_scrub_chk #(
    parameter integer PASS_WORDS = 170,
    parameter integer PASS_W = 8,
    parameter integer SET_INDEX_W = 4,
    parameter integer SETS = 10
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   restart_i,
    input wire                   jump_i,
    input wire [SET_INDEX_W-1:0] jump_set_i,
    input wire [     PASS_W-1:0] jump_index,
    input wire [     PASS_W-1:0] index_q,
    input wire                   done_q,
    input wire [SET_INDEX_W-1:0] done_set_q,
    input wire [           31:0] misr_a_q,
    input wire [           31:0] misr_b_q,
    input wire [           31:0] stored,
    input wire [       SETS-1:0] repair_a_o,
    input wire [       SETS-1:0] repair_b_o,
    input wire [       SETS-1:0] repair_sig_o,
    input wire [           31:0] repair_sig_data_o,
    input wire                   fault_o
);

  wire check = done_q && !restart_i && !jump_i;
  wire a_good = misr_a_q == stored;
  wire b_good = misr_b_q == stored;
  wire [SETS-1:0] set_bit = {{(SETS - 1) {1'b0}}, 1'b1} << done_set_q;
  wire [SETS-1:0] any_repair = repair_a_o | repair_b_o | repair_sig_o;

  // walk
  a_index_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) index_q < PASS_WORDS);

  a_restart_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) restart_i |=> index_q == 0);

  a_jump_to_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      jump_i && !restart_i |=> index_q == $past(jump_index));

  a_jump_to_bank_set :
  assert property (@(posedge clk) disable iff (!rst_n) jump_i |-> jump_set_i != 0 && jump_set_i < SETS);

  a_set_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |-> done_set_q < SETS);

  // one action per set, and only at the end of a set
  a_one_repair :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(any_repair));

  a_repair_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (repair_a_o & repair_b_o) == 0 && (repair_a_o & repair_sig_o) == 0 &&
      (repair_b_o & repair_sig_o) == 0 && !(fault_o && any_repair != 0));

  a_action_after_set :
  assert property (@(posedge clk) disable iff (!rst_n) !check |=> any_repair == 0 && !fault_o);

  // the rules of the scrub table
  a_rewrite_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && a_good && !b_good |=> repair_b_o == $past(
      set_bit
  ) && !fault_o);

  a_rewrite_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && !a_good && b_good |=> repair_a_o == $past(
      set_bit
  ) && !fault_o);

  a_rewrite_signature :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && !a_good && !b_good && misr_a_q == misr_b_q |=>
      repair_sig_o == $past(
      set_bit
  ) && repair_sig_data_o == $past(
      misr_a_q
  ));

  a_nothing_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && !a_good && !b_good && misr_a_q != misr_b_q |=> fault_o && any_repair == 0);

  a_all_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && a_good && b_good |=> any_repair == 0 && !fault_o);

endmodule

bind evr_regs_scrub evr_regs_scrub_chk #(
    .PASS_WORDS(PASS_WORDS),
    .PASS_W(PASS_W),
    .SET_INDEX_W(SET_INDEX_W),
    .SETS(EVR_SIG_SETS)
) u_scrub_chk (
    .clk(clk),
    .rst_n(rst_n),
    .restart_i(restart_i),
    .jump_i(jump_i),
    .jump_set_i(jump_set_i),
    .jump_index(jump_index),
    .index_q(index_q),
    .done_q(done_q),
    .done_set_q(done_set_q),
    .misr_a_q(misr_a_q),
    .misr_b_q(misr_b_q),
    .stored(stored),
    .repair_a_o(repair_a_o),
    .repair_b_o(repair_b_o),
    .repair_sig_o(repair_sig_o),
    .repair_sig_data_o(repair_sig_data_o),
    .fault_o(fault_o)
);
