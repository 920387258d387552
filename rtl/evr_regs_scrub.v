module evr_regs_scrub #(
    parameter integer SET_WORDS = 14
) (
    clk,
    rst_n,
    restart_i,
    jump_i,
    jump_set_i,
    copy_a_i,
    copy_b_i,
    sig_i,
    repair_a_o,
    repair_b_o,
    repair_sig_o,
    repair_sig_data_o,
    repair_o,
    fault_o
);

  `include "evr_regmap.vh"
  `include "evr_sig.vh"

  localparam integer PASS_WORDS = EVR_GLOBAL_WORDS + EVR_BANK_SETS * SET_WORDS;
  localparam integer PASS_W = $clog2(PASS_WORDS);
  localparam integer SET_INDEX_W = $clog2(EVR_SIG_SETS);
  localparam integer WORD_INDEX_W = $clog2(EVR_GLOBAL_WORDS);

  input wire clk;
  input wire rst_n;
  input wire restart_i;
  input wire jump_i;
  input wire [SET_INDEX_W-1:0] jump_set_i;
  input wire [PASS_WORDS*EVR_DATA_W-1:0] copy_a_i;
  input wire [PASS_WORDS*EVR_DATA_W-1:0] copy_b_i;
  input wire [EVR_SIG_SETS*EVR_SIG_W-1:0] sig_i;
  output reg [EVR_SIG_SETS-1:0] repair_a_o;
  output reg [EVR_SIG_SETS-1:0] repair_b_o;
  output reg [EVR_SIG_SETS-1:0] repair_sig_o;
  output reg [EVR_SIG_W-1:0] repair_sig_data_o;
  output wire repair_o;
  output reg fault_o;

  // walk position
  reg [PASS_W-1:0] index_q;
  reg [SET_INDEX_W-1:0] set_q;
  reg [WORD_INDEX_W-1:0] word_q;
  wire [WORD_INDEX_W-1:0] last_word = (set_q == 0) ? EVR_GLOBAL_WORDS[WORD_INDEX_W-1:0] - 1'b1 :
      SET_WORDS[WORD_INDEX_W-1:0] - 1'b1;
  wire set_end = word_q == last_word;
  wire pass_end = set_end && set_q == EVR_SIG_SETS[SET_INDEX_W-1:0] - 1'b1;

  // a restart or a jump drops the words in flight
  wire flush = restart_i || jump_i;

  // first word of the set to jump to
  reg [PASS_W-1:0] jump_index;
  integer start_set;

  always @(*) begin
    jump_index = 0;
    for (start_set = 1; start_set < EVR_SIG_SETS; start_set = start_set + 1) begin
      if (jump_set_i == start_set[SET_INDEX_W-1:0]) begin
        jump_index = EVR_GLOBAL_WORDS[PASS_W-1:0] +
            (start_set[PASS_W-1:0] - 1'b1) * SET_WORDS[PASS_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= 0;
      set_q   <= 0;
      word_q  <= 0;
    end else if (restart_i) begin
      index_q <= 0;
      set_q   <= 0;
      word_q  <= 0;
    end else if (jump_i) begin
      index_q <= jump_index;
      set_q   <= jump_set_i;
      word_q  <= 0;
    end else if (pass_end) begin
      index_q <= 0;
      set_q   <= 0;
      word_q  <= 0;
    end else if (set_end) begin
      index_q <= index_q + 1'b1;
      set_q   <= set_q + 1'b1;
      word_q  <= 0;
    end else begin
      index_q <= index_q + 1'b1;
      word_q  <= word_q + 1'b1;
    end
  end

  // read stage
  reg read_q;
  reg read_first_q;
  reg read_last_q;
  reg [SET_INDEX_W-1:0] read_set_q;
  reg [EVR_DATA_W-1:0] read_a_q;
  reg [EVR_DATA_W-1:0] read_b_q;
  reg [EVR_DATA_W-1:0] word_a;
  reg [EVR_DATA_W-1:0] word_b;
  integer pass_word;

  always @(*) begin
    word_a = 0;
    word_b = 0;
    for (pass_word = 0; pass_word < PASS_WORDS; pass_word = pass_word + 1) begin
      if (index_q == pass_word[PASS_W-1:0]) begin
        word_a = copy_a_i[pass_word*EVR_DATA_W+:EVR_DATA_W];
        word_b = copy_b_i[pass_word*EVR_DATA_W+:EVR_DATA_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      read_first_q <= 1'b0;
      read_last_q <= 1'b0;
      read_set_q <= 0;
      read_a_q <= 0;
      read_b_q <= 0;
    end else begin
      read_q <= !flush;
      read_first_q <= word_q == 0;
      read_last_q <= set_end;
      read_set_q <= set_q;
      read_a_q <= word_a;
      read_b_q <= word_b;
    end
  end

  // compaction stage
  reg done_q;
  reg [SET_INDEX_W-1:0] done_set_q;
  reg [EVR_SIG_W-1:0] misr_a_q;
  reg [EVR_SIG_W-1:0] misr_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      done_set_q <= 0;
      misr_a_q <= EVR_SIG_SEED;
      misr_b_q <= EVR_SIG_SEED;
    end else begin
      done_q <= read_q && read_last_q && !flush;
      done_set_q <= read_set_q;
      misr_a_q <= sig_step(read_first_q ? EVR_SIG_SEED : misr_a_q, read_a_q);
      misr_b_q <= sig_step(read_first_q ? EVR_SIG_SEED : misr_b_q, read_b_q);
    end
  end

  // decision against the stored signature
  reg [EVR_SIG_W-1:0] stored;
  integer set;

  always @(*) begin
    stored = 0;
    for (set = 0; set < EVR_SIG_SETS; set = set + 1) begin
      if (done_set_q == set[SET_INDEX_W-1:0]) begin
        stored = sig_i[set*EVR_SIG_W+:EVR_SIG_W];
      end
    end
  end

  wire a_good = misr_a_q == stored;
  wire b_good = misr_b_q == stored;
  wire copies_equal = misr_a_q == misr_b_q;
  wire [EVR_SIG_SETS-1:0] done_set = {{(EVR_SIG_SETS - 1) {1'b0}}, done_q && !flush} << done_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_a_o <= 0;
      repair_b_o <= 0;
      repair_sig_o <= 0;
      repair_sig_data_o <= 0;
      fault_o <= 1'b0;
    end else begin
      repair_a_o <= (!a_good && b_good) ? done_set : {EVR_SIG_SETS{1'b0}};
      repair_b_o <= (a_good && !b_good) ? done_set : {EVR_SIG_SETS{1'b0}};
      repair_sig_o <= (!a_good && !b_good && copies_equal) ? done_set : {EVR_SIG_SETS{1'b0}};
      repair_sig_data_o <= misr_a_q;
      fault_o <= done_q && !flush && !a_good && !b_good && !copies_equal;
    end
  end

  assign repair_o = |(repair_a_o | repair_b_o | repair_sig_o);

endmodule
