module evr_regs_cfg_chk #(
    parameter integer GLOBAL_WORDS = 44,
    parameter integer SET_WORDS = 14,
    parameter integer BANK_WORDS = 9,
    parameter integer BANK_SETS = 9,
    parameter integer SETS = 10
) (
    input wire                                             clk,
    input wire                                             rst_n,
    input wire                                             adc_upd_i,
    input wire                                             write_i,
    input wire                                             refresh_i,
    input wire                                             land_i,
    input wire                                             edge2_q,
    input wire                                             recompute_o,
    input wire                                             bank_hold_o,
    input wire                                             scrub_jump_o,
    input wire [                                      3:0] scrub_jump_set_o,
    input wire [                                      3:0] select_q,
    input wire [                                      3:0] applied_set_q,
    input wire [(GLOBAL_WORDS+BANK_SETS*SET_WORDS)*32-1:0] copy_a_o,
    input wire [(GLOBAL_WORDS+BANK_SETS*SET_WORDS)*32-1:0] copy_b_o,
    input wire [                      GLOBAL_WORDS*32-1:0] shadow_global,
    input wire [              BANK_SETS*BANK_WORDS*32-1:0] shadow_bank,
    input wire [                      GLOBAL_WORDS*32-1:0] applied_global_o,
    input wire [                         SET_WORDS*32-1:0] applied_bank_o,
    input wire [                         SET_WORDS*32-1:0] next_bank_o,
    input wire [                         SET_WORDS*32-1:0] select_a,
    input wire [                         SET_WORDS*32-1:0] select_b,
    input wire [                              SETS*32-1:0] sig_o,
    input wire [                              SETS*32-1:0] shadow_sig,
    input wire [                                 SETS-1:0] repair_a_i,
    input wire [                                 SETS-1:0] repair_b_i,
    input wire [                                 SETS-1:0] repair_sig_i,
    input wire [                                     31:0] repair_sig_data_i
);

  localparam integer PASS_BITS = (GLOBAL_WORDS + BANK_SETS * SET_WORDS) * 32;
  localparam integer GLOBAL_BITS = GLOBAL_WORDS * 32;
  localparam integer SET_BITS = SET_WORDS * 32;
  localparam integer MAIN_BITS = BANK_WORDS * 32;

  // Deposited upsets: the copies, shadow words and applied words are compared at the falling
  // edge after the edge that loads them, from values held at that edge, so a deposit made after
  // a falling edge is only seen once the next rising edge had the chance to correct it.
  reg loaded_q;
  reg bank_loaded_q;
  reg next_loaded_q;
  reg clean_q;
  reg [GLOBAL_BITS-1:0] global_a_q;
  reg [GLOBAL_BITS-1:0] global_b_q;
  reg [GLOBAL_BITS-1:0] global_applied_q;
  reg [SET_BITS-1:0] next_q;
  reg [SET_BITS-1:0] select_a_q;
  reg [SET_BITS-1:0] select_b_q;
  reg [SET_BITS-1:0] bank_applied_q;
  reg [3:0] select_seen_q;
  reg [3:0] applied_set_seen_q;
  reg hold_seen_q;

  always @(posedge clk) begin
    loaded_q <= rst_n && adc_upd_i;
    bank_loaded_q <= rst_n && adc_upd_i;
    next_loaded_q <= rst_n && edge2_q;
    clean_q <= rst_n && refresh_i && !write_i && !land_i;
    global_a_q <= copy_a_o[GLOBAL_BITS-1:0];
    global_b_q <= copy_b_o[GLOBAL_BITS-1:0];
    global_applied_q <= applied_global_o;
    next_q <= next_bank_o;
    select_a_q <= select_a;
    select_b_q <= select_b;
    bank_applied_q <= applied_bank_o;
    select_seen_q <= select_q;
    applied_set_seen_q <= applied_set_q;
    hold_seen_q <= bank_hold_o;
  end

  genvar w;
  generate
    for (w = 0; w < GLOBAL_WORDS; w = w + 1) begin : g_global
      wire [31:0] copy_a = global_a_q[w*32+:32];
      wire [31:0] copy_b = global_b_q[w*32+:32];
      wire [31:0] kept = global_applied_q[w*32+:32];

      // applied word: copy A where the copies agree, its old value where they differ
      a_applied_rule :
      assert property (@(negedge clk) disable iff (!rst_n)
          loaded_q |-> applied_global_o[w*32+:32] == ((copy_a == copy_b) ? copy_a : kept));

      // a clean shadow word follows copy A where the copies agree
      a_clean_refresh :
      assert property (@(negedge clk) disable iff (!rst_n)
          clean_q && copy_a == copy_b |-> shadow_global[w*32+:32] == copy_a);
    end

  endgenerate

  // next words: the selected set where every word of it agrees, else the applied set whole
  a_next_rule :
  assert property (@(negedge clk) disable iff (!rst_n)
      next_loaded_q |-> next_bank_o == ((select_a_q == select_b_q) ? select_a_q : bank_applied_q));

  a_recompute_from_clean_set :
  assert property (@(negedge clk) disable iff (!rst_n)
      next_loaded_q && select_a_q != select_b_q |-> !recompute_o);

  // a switch is held only while the selected set, not the applied one, has differing copies
  a_hold_rule :
  assert property (@(negedge clk) disable iff (!rst_n)
      next_loaded_q |-> bank_hold_o == (select_a_q != select_b_q &&
                                        select_seen_q != applied_set_seen_q));

  a_switch_unless_held :
  assert property (@(negedge clk) disable iff (!rst_n)
      bank_loaded_q && !hold_seen_q |-> applied_set_q == select_seen_q);

  // a put-off switch sends the scrubber to the selected set when the hold is new or its set is
  wire put_off = select_a != select_b && select_q != applied_set_q;

  a_jump_at_new_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge2_q && !adc_upd_i && put_off && !bank_hold_o |-> scrub_jump_o);

  a_jump_only_put_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_jump_o |-> edge2_q && put_off && scrub_jump_set_o == select_q + 4'd1);

  a_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !edge2_q |=> $stable(bank_hold_o));

  a_bank_from_next :
  assert property (@(negedge clk) disable iff (!rst_n) bank_loaded_q |-> applied_bank_o == next_q);

  a_global_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !adc_upd_i |=> $stable(applied_global_o));

  a_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !adc_upd_i |=> $stable(
      applied_bank_o
  ));

  // a landing loads both copies and the signatures from the shadow side
  a_landing_copies_equal :
  assert property (@(posedge clk) disable iff (!rst_n) land_i |=> copy_a_o == copy_b_o);

  a_landing_global :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_i |=> copy_a_o[GLOBAL_BITS-1:0] == $past(
      shadow_global
  ));

  a_landing_signatures :
  assert property (@(posedge clk) disable iff (!rst_n) land_i |=> sig_o == $past(shadow_sig));

  genvar s;
  generate
    for (s = 0; s < BANK_SETS; s = s + 1) begin : g_landing
      localparam integer FIRST = GLOBAL_BITS + s * SET_BITS;

      a_landing_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          land_i |=> copy_a_o[FIRST+:MAIN_BITS] == $past(
          shadow_bank[s*MAIN_BITS+:MAIN_BITS]
      ));
    end

    // scrub rewrites of a whole set
    for (s = 0; s < SETS; s = s + 1) begin : g_repair
      localparam integer FIRST = (s == 0) ? 0 : GLOBAL_BITS + (s - 1) * SET_BITS;
      localparam integer BITS = (s == 0) ? GLOBAL_BITS : SET_BITS;

      a_repair_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          repair_a_i[s] && !land_i |=> copy_a_o[FIRST+:BITS] == $past(
          copy_b_o[FIRST+:BITS]
      ));

      a_repair_b :
      assert property (@(posedge clk) disable iff (!rst_n)
          repair_b_i[s] && !land_i |=> copy_b_o[FIRST+:BITS] == $past(
          copy_a_o[FIRST+:BITS]
      ));

      a_repair_sig :
      assert property (@(posedge clk) disable iff (!rst_n)
          repair_sig_i[s] && !land_i |=> sig_o[s*32+:32] == $past(
          repair_sig_data_i
      ));
    end
  endgenerate

endmodule

bind evr_regs_cfg evr_regs_cfg_chk #(
    .GLOBAL_WORDS(GLOBAL_WORDS),
    .SET_WORDS(SET_WORDS),
    .BANK_WORDS(EVR_BANK_WORDS),
    .BANK_SETS(EVR_BANK_SETS),
    .SETS(EVR_SIG_SETS)
) u_cfg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adc_upd_i(adc_upd_i),
    .write_i(write_i),
    .refresh_i(refresh_i),
    .land_i(land_i),
    .edge2_q(edge2_q),
    .recompute_o(recompute_o),
    .bank_hold_o(bank_hold_o),
    .scrub_jump_o(scrub_jump_o),
    .scrub_jump_set_o(scrub_jump_set_o),
    .select_q(select_q),
    .applied_set_q(applied_set_q),
    .copy_a_o(copy_a_o),
    .copy_b_o(copy_b_o),
    .shadow_global(shadow_global),
    .shadow_bank(shadow_bank),
    .applied_global_o(applied_global_o),
    .applied_bank_o(applied_bank_o),
    .next_bank_o(next_bank_o),
    .select_a(select_a),
    .select_b(select_b),
    .sig_o(sig_o),
    .shadow_sig(shadow_sig),
    .repair_a_i(repair_a_i),
    .repair_b_i(repair_b_i),
    .repair_sig_i(repair_sig_i),
    .repair_sig_data_i(repair_sig_data_i)
);
