module evr_regs_sig #(
    parameter integer SET_WORDS = 14,
    parameter integer DERIVED = 5,
    parameter [319:0] RESET_SIGNATURES = 320'd0
) (
    clk,
    rst_n,
    write_i,
    set_i,
    word_i,
    main_delta_i,
    derived_delta_i,
    refresh_i,
    land_i,
    repair_i,
    repair_data_i,
    shadow_sig_o,
    sig_o
);

  `include "evr_regmap.vh"
  `include "evr_sig.vh"

  localparam integer SET_INDEX_W = $clog2(EVR_SIG_SETS);
  localparam integer WORD_INDEX_W = $clog2(EVR_GLOBAL_WORDS);
  localparam integer SHIFT_W = $clog2(EVR_GLOBAL_WORDS);

  input wire clk;
  input wire rst_n;
  input wire write_i;
  input wire [SET_INDEX_W-1:0] set_i;
  input wire [WORD_INDEX_W-1:0] word_i;
  input wire [EVR_DATA_W-1:0] main_delta_i;
  input wire [EVR_DATA_W-1:0] derived_delta_i;
  input wire refresh_i;
  input wire land_i;
  input wire [EVR_SIG_SETS-1:0] repair_i;
  input wire [EVR_SIG_W-1:0] repair_data_i;
  output wire [EVR_SIG_SETS*EVR_SIG_W-1:0] shadow_sig_o;
  output wire [EVR_SIG_SETS*EVR_SIG_W-1:0] sig_o;

  // A shadow write changes the signature of its set by the change of the word, advanced by the
  // number of words that follow it in the set. A derived pair sits EVR_BANK_WORDS words after its
  // coefficient, so both changes are folded into one term at the position of the pair.
  reg [SHIFT_W-1:0] shift;
  reg [EVR_SIG_W-1:0] term;
  wire pair_word;

  generate
    if (DERIVED != 0) begin : g_pairs
      assign pair_word = word_i < DERIVED[WORD_INDEX_W-1:0];
    end else begin : g_no_pairs
      assign pair_word = 1'b0;
    end
  endgenerate

  always @(*) begin
    if (set_i == 0) begin
      shift = EVR_GLOBAL_WORDS[SHIFT_W-1:0] - 1'b1 - word_i[SHIFT_W-1:0];
      term  = main_delta_i;
    end else if (pair_word) begin
      shift = DERIVED[SHIFT_W-1:0] - 1'b1 - word_i[SHIFT_W-1:0];
      term  = sig_advance(main_delta_i, EVR_BANK_WORDS) ^ derived_delta_i;
    end else begin
      shift = SET_WORDS[SHIFT_W-1:0] - 1'b1 - word_i[SHIFT_W-1:0];
      term  = main_delta_i;
    end
  end

  // change registered at the write edge
  reg change_q;
  reg [SET_INDEX_W-1:0] change_set_q;
  reg [SHIFT_W-1:0] change_shift_q;
  reg [EVR_SIG_W-1:0] change_term_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_q <= 1'b0;
      change_set_q <= 0;
      change_shift_q <= 0;
      change_term_q <= 0;
    end else begin
      change_q <= write_i;
      if (write_i) begin
        change_set_q   <= set_i;
        change_shift_q <= shift;
        change_term_q  <= term;
      end
    end
  end

  // advance by the shift, one power of two per step, in two clocks
  // Six steps in series do not fit one clock, so the low three bits of the shift are applied in
  // the clock after the write and the high three in the next. A write is at least two clocks
  // ahead of the landing it can join, and refresh waits for the landing, so the shadow signature
  // is complete when either reads it.
  localparam integer SHIFT_LO_W = SHIFT_W / 2;
  localparam integer SHIFT_HI_W = SHIFT_W - SHIFT_LO_W;

  reg [EVR_SIG_W-1:0] advanced_lo;
  reg [EVR_SIG_W-1:0] advanced;
  integer stage;

  always @(*) begin
    advanced_lo = change_term_q;
    for (stage = 0; stage < SHIFT_LO_W; stage = stage + 1) begin
      if (change_shift_q[stage]) begin
        advanced_lo = sig_advance(advanced_lo, 1 << stage);
      end
    end
  end

  reg partial_q;
  reg [SET_INDEX_W-1:0] partial_set_q;
  reg [SHIFT_HI_W-1:0] partial_shift_q;
  reg [EVR_SIG_W-1:0] partial_term_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= 1'b0;
      partial_set_q <= 0;
      partial_shift_q <= 0;
      partial_term_q <= 0;
    end else begin
      partial_q <= change_q;
      if (change_q) begin
        partial_set_q   <= change_set_q;
        partial_shift_q <= change_shift_q[SHIFT_W-1:SHIFT_LO_W];
        partial_term_q  <= advanced_lo;
      end
    end
  end

  always @(*) begin
    advanced = partial_term_q;
    for (stage = 0; stage < SHIFT_HI_W; stage = stage + 1) begin
      if (partial_shift_q[stage]) begin
        advanced = sig_advance(advanced, 1 << (stage + SHIFT_LO_W));
      end
    end
  end

  // shadow and stored signature of each set
  genvar s;
  generate
    for (s = 0; s < EVR_SIG_SETS; s = s + 1) begin : g_set
      localparam [EVR_SIG_W-1:0] RESET = RESET_SIGNATURES[s*EVR_SIG_W+:EVR_SIG_W];

      reg  [EVR_SIG_W-1:0] shadow_q;
      wire [EVR_SIG_W-1:0] stored;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q <= RESET;
        end else if (refresh_i) begin
          shadow_q <= stored;
        end else if (partial_q && partial_set_q == s) begin
          shadow_q <= shadow_q ^ advanced;
        end
      end

      (* keep_hierarchy = "yes" *)
      evr_regs_copy #(
          .WIDTH(EVR_SIG_W),
          .RESET_VALUE(RESET)
      ) u_sig (
          .clk(clk),
          .rst_n(rst_n),
          .load_i(land_i || repair_i[s]),
          .d_i(land_i ? shadow_q : repair_data_i),
          .q(stored)
      );

      assign shadow_sig_o[s*EVR_SIG_W+:EVR_SIG_W] = shadow_q;
      assign sig_o[s*EVR_SIG_W+:EVR_SIG_W] = stored;
    end
  endgenerate

endmodule
