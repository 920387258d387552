module evr_regs_cfg #(
    parameter integer HAS_RPR = 1,
    parameter integer HAS_TRE = 1
) (
    clk,
    rst_n,
    adc_upd_i,
    rpr_lock_i,
    bank_count_i,
    write_i,
    wdata_i,
    global_hit_i,
    global_index_i,
    bank_hit_i,
    bank_set_i,
    bank_word_i,
    derived_set_i,
    derived_word_i,
    refresh_i,
    land_i,
    repair_a_i,
    repair_b_i,
    repair_sig_i,
    repair_sig_data_i,
    shadow_hit_o,
    shadow_rdata_o,
    derived_rdata_o,
    copy_a_o,
    copy_b_o,
    sig_o,
    applied_global_o,
    applied_bank_o,
    next_bank_o,
    recompute_o,
    applied_mismatch_o
);

  `include "evr_formats.vh"
  `include "evr_regmap.vh"
  `include "evr_sig.vh"

  // field widths that the include does not name
  localparam integer INSTALLED_W = EVR_PHASE_CFG_MANAGE_LSB - EVR_PHASE_CFG_INSTALLED_LSB;
  localparam integer HICCUP_RETRIES_W = EVR_HICCUP_RETRIES_W;
  localparam integer PH_TIMING_W = EVR_PH_TIMING_DWELL_W;
  localparam integer PH_FILTER_W = EVR_PH_FILTER_W;
  localparam integer BAL_GAIN_W = 4;
  localparam integer DE_W = EVR_IPH_W;
  localparam integer TRE_LEVEL_W = EVR_ERR_W;
  localparam integer TRE_TIME_W = EVR_TRE_TIME_APPLY_W;
  localparam integer TRE_BLANK_W = EVR_TRE_CFG_BLANK_W;
  localparam integer RPR_GUARD_W = EVR_RPR_GUARD_GUARD_W;
  localparam integer RPR_FINE_W = EVR_RPR_CFG_FINE_W;
  localparam integer RPR_REJECT_W = EVR_RPR_CFG_REJECT_W;
  localparam integer RPR_RELOCK_W = EVR_RPR_CFG_RELOCK_W;
  localparam integer PH_THRESH_W = EVR_ITOT_W;
  localparam integer SHADOW_COEF_LOWER_LSB = 0;
  localparam integer SHADOW_COEF_UPPER_LSB = 16;
  localparam [EVR_SCOEF_W-1:0] SCOEF_MAX = {1'b0, {(EVR_SCOEF_W - 1) {1'b1}}};

  // sets and words
  localparam integer WORD_BYTES = EVR_DATA_W / 8;
  localparam integer WORD_SHIFT = $clog2(WORD_BYTES);
  localparam integer GLOBAL_WORDS = EVR_GLOBAL_WORDS;
  localparam integer GLOBAL_INDEX_W = $clog2(GLOBAL_WORDS);
  localparam integer SET_INDEX_W = $clog2(EVR_SIG_SETS);
  localparam integer BANK_SET_W = $clog2(EVR_BANK_SETS);
  localparam integer BANK_WORD_W = $clog2(EVR_BANK_STRIDE / WORD_BYTES);
  localparam integer DERIVED_WORD_W = 3;
  localparam integer DERIVED = (HAS_RPR != 0) ? EVR_DERIVED_WORDS : 0;
  localparam integer SET_WORDS = EVR_BANK_WORDS + DERIVED;
  localparam integer SET_BITS = SET_WORDS * EVR_DATA_W;
  localparam integer PASS_WORDS = GLOBAL_WORDS + EVR_BANK_SETS * SET_WORDS;
  localparam [EVR_DATA_W-1:0] DERIVED_MASK = field(
      SHADOW_COEF_LOWER_LSB, EVR_SCOEF_W
  ) | field(
      SHADOW_COEF_UPPER_LSB, EVR_SCOEF_W
  );

  input wire clk;
  input wire rst_n;
  input wire adc_upd_i;
  input wire rpr_lock_i;
  input wire [EVR_STATUS_COUNT_W-1:0] bank_count_i;

  // shadow access, decoded by the bus side
  input wire write_i;
  input wire [EVR_DATA_W-1:0] wdata_i;
  input wire global_hit_i;
  input wire [GLOBAL_INDEX_W-1:0] global_index_i;
  input wire bank_hit_i;
  input wire [BANK_SET_W-1:0] bank_set_i;
  input wire [BANK_WORD_W-1:0] bank_word_i;
  // the minimal build has no derived pairs to read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BANK_SET_W-1:0] derived_set_i;
  input wire [DERIVED_WORD_W-1:0] derived_word_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire refresh_i;
  input wire land_i;

  // scrub rewrites
  input wire [EVR_SIG_SETS-1:0] repair_a_i;
  input wire [EVR_SIG_SETS-1:0] repair_b_i;
  input wire [EVR_SIG_SETS-1:0] repair_sig_i;
  input wire [EVR_SIG_W-1:0] repair_sig_data_i;

  output wire shadow_hit_o;
  output reg [EVR_DATA_W-1:0] shadow_rdata_o;
  output wire [EVR_DATA_W-1:0] derived_rdata_o;
  output wire [PASS_WORDS*EVR_DATA_W-1:0] copy_a_o;
  output wire [PASS_WORDS*EVR_DATA_W-1:0] copy_b_o;
  output wire [EVR_SIG_SETS*EVR_SIG_W-1:0] sig_o;
  output wire [GLOBAL_WORDS*EVR_DATA_W-1:0] applied_global_o;
  output wire [SET_BITS-1:0] applied_bank_o;
  output wire [SET_BITS-1:0] next_bank_o;
  output reg recompute_o;
  output wire applied_mismatch_o;

  `include "evr_regs_tables.vh"

  // a single upset in these applied words would act beyond the next reload
  function voted_word;
    input [EVR_ADDR_W-1:0] addr;
    begin
      voted_word = addr == EVR_OV_ADDR || addr == EVR_OCP_ADDR || addr == EVR_OCP_PHASE_ADDR ||
          addr == EVR_ADC_CFG_ADDR || addr == EVR_OV_END_ADDR || addr == EVR_PHASE_CFG_ADDR;
    end
  endfunction

  // stored bits of a word, packed from bit 0 and back
  function integer stored_bits;
    input [EVR_DATA_W-1:0] mask;
    integer b;
    begin
      stored_bits = 0;
      for (b = 0; b < EVR_DATA_W; b = b + 1) begin
        stored_bits = stored_bits + mask[b];
      end
    end
  endfunction

  function [EVR_DATA_W-1:0] pack_bits;
    input [EVR_DATA_W-1:0] word;
    input [EVR_DATA_W-1:0] mask;
    integer b;
    integer n;
    begin
      pack_bits = {EVR_DATA_W{1'b0}};
      n = 0;
      for (b = 0; b < EVR_DATA_W; b = b + 1) begin
        if (mask[b]) begin
          pack_bits[n] = word[b];
          n = n + 1;
        end
      end
    end
  endfunction

  function [EVR_DATA_W-1:0] unpack_bits;
    input [EVR_DATA_W-1:0] packed_word;
    input [EVR_DATA_W-1:0] mask;
    integer b;
    integer n;
    begin
      unpack_bits = {EVR_DATA_W{1'b0}};
      n = 0;
      for (b = 0; b < EVR_DATA_W; b = b + 1) begin
        if (mask[b]) begin
          unpack_bits[b] = packed_word[n];
          n = n + 1;
        end
      end
    end
  endfunction

  localparam [EVR_SIG_SETS*EVR_SIG_W-1:0] RESET_SIGNATURES = reset_signatures(0);
  localparam [GLOBAL_WORDS*EVR_DATA_W-1:0] GLOBAL_MASKS = global_masks(0);
  localparam [EVR_BANK_WORDS*EVR_DATA_W-1:0] BANK_MASKS = bank_masks(0);

  // shadow write decode and the value it replaces
  reg [EVR_DATA_W-1:0] global_write_mask;
  reg [EVR_DATA_W-1:0] bank_write_mask;
  integer mask_word;

  always @(*) begin
    global_write_mask = 0;
    for (mask_word = 0; mask_word < GLOBAL_WORDS; mask_word = mask_word + 1) begin
      if (global_index_i == mask_word[GLOBAL_INDEX_W-1:0]) begin
        global_write_mask = GLOBAL_MASKS[mask_word*EVR_DATA_W+:EVR_DATA_W];
      end
    end
    bank_write_mask = 0;
    for (mask_word = 0; mask_word < EVR_BANK_WORDS; mask_word = mask_word + 1) begin
      if (bank_word_i == mask_word[BANK_WORD_W-1:0]) begin
        bank_write_mask = BANK_MASKS[mask_word*EVR_DATA_W+:EVR_DATA_W];
      end
    end
  end

  wire [EVR_DATA_W-1:0] write_mask = global_hit_i ? global_write_mask : bank_write_mask;
  wire [EVR_DATA_W-1:0] main_delta = (wdata_i & write_mask) ^ shadow_rdata_o;
  wire coef_word = bank_hit_i && bank_word_i < EVR_DERIVED_WORDS[BANK_WORD_W-1:0];
  wire [EVR_DATA_W-1:0] derived_delta = (HAS_RPR != 0 && coef_word) ? (shadow_coef_word(
      wdata_i[EVR_COEF_W-1:0]
  ) ^ shadow_coef_word(
      shadow_rdata_o[EVR_COEF_W-1:0]
  )) : {EVR_DATA_W{1'b0}};

  assign shadow_hit_o = (global_hit_i && |global_write_mask) || bank_hit_i;

  // global set
  wire [GLOBAL_WORDS*EVR_DATA_W-1:0] shadow_global;
  wire [GLOBAL_WORDS*EVR_DATA_W-1:0] copy_a_global;
  wire [GLOBAL_WORDS*EVR_DATA_W-1:0] copy_b_global;
  wire [GLOBAL_WORDS-1:0] applied_mismatch;

  genvar g;
  generate
    for (g = 0; g < GLOBAL_WORDS; g = g + 1) begin : g_global
      localparam [EVR_DATA_W-1:0] MASK = global_mask(global_addr(g));
      localparam [EVR_DATA_W-1:0] RESET = global_reset(global_addr(g)) & MASK;

      wire [EVR_DATA_W-1:0] copy_a;
      wire [EVR_DATA_W-1:0] copy_b;
      wire [EVR_DATA_W-1:0] applied_q;

      evr_regs_word #(
          .MASK  (MASK),
          .RESET (RESET),
          .SHADOW(1)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .write_i(write_i && global_hit_i && global_index_i == g),
          .wdata_i(wdata_i),
          .refresh_i(refresh_i),
          .land_i(land_i),
          .repair_a_i(repair_a_i[0]),
          .repair_b_i(repair_b_i[0]),
          .shadow_o(shadow_global[g*EVR_DATA_W+:EVR_DATA_W]),
          .copy_a_o(copy_a),
          .copy_b_o(copy_b)
      );

      // a word whose copies differ keeps its applied value
      if (voted_word(global_addr(g))) begin : g_voted
        localparam integer STORED = stored_bits(MASK);
        localparam [EVR_DATA_W-1:0] RESET_PACKED = pack_bits(RESET, MASK);

        wire load = adc_upd_i && copy_a == copy_b;
        /* verilator lint_off UNUSEDSIGNAL */
        wire [EVR_DATA_W-1:0] copy_packed = pack_bits(copy_a, MASK);
        /* verilator lint_on UNUSEDSIGNAL */
        wire [STORED-1:0] voted;

        evr_tmr_reg #(
            .WIDTH(STORED),
            .RESET_VALUE(RESET_PACKED[STORED-1:0])
        ) u_applied (
            .clk(clk),
            .rst_n(rst_n),
            .en_i(load),
            .d_i(copy_packed[STORED-1:0]),
            .q_o(voted),
            .mismatch_o(applied_mismatch[g])
        );

        assign applied_q = unpack_bits({{(EVR_DATA_W - STORED) {1'b0}}, voted}, MASK);
      end else begin : g_single
        reg [EVR_DATA_W-1:0] single_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            single_q <= RESET;
          end else if (adc_upd_i) begin
            if (copy_a == copy_b) begin
              single_q <= copy_a;
            end
          end
        end

        assign applied_q = single_q;
        assign applied_mismatch[g] = 1'b0;
      end

      assign copy_a_global[g*EVR_DATA_W+:EVR_DATA_W] = copy_a;
      assign copy_b_global[g*EVR_DATA_W+:EVR_DATA_W] = copy_b;
      assign applied_global_o[g*EVR_DATA_W+:EVR_DATA_W] = applied_q & MASK;
    end
  endgenerate

  assign applied_mismatch_o = |applied_mismatch;

  // bank sets, each with the derived shadow-channel pairs of its coefficients
  wire [EVR_BANK_SETS*EVR_BANK_WORDS*EVR_DATA_W-1:0] shadow_bank;
  wire [EVR_BANK_SETS*SET_BITS-1:0] copy_a_bank;
  wire [EVR_BANK_SETS*SET_BITS-1:0] copy_b_bank;

  genvar s;
  genvar w;
  generate
    for (s = 0; s < EVR_BANK_SETS; s = s + 1) begin : g_set
      for (w = 0; w < SET_WORDS; w = w + 1) begin : g_word
        localparam integer MAIN = (w < EVR_BANK_WORDS) ? w : w - EVR_BANK_WORDS;
        localparam [EVR_DATA_W-1:0] MASK = (w < EVR_BANK_WORDS) ? bank_mask(
            MAIN * WORD_BYTES
        ) : DERIVED_MASK;
        localparam [EVR_DATA_W-1:0] RESET = reset_word(s + 1, w);

        // a derived pair has no shadow word of its own
        /* verilator lint_off UNUSEDSIGNAL */
        wire [EVR_DATA_W-1:0] shadow;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [EVR_DATA_W-1:0] source;

        // a derived pair lands from the shadow word of its coefficient
        if (w < EVR_BANK_WORDS) begin : g_main
          assign source = wdata_i;
        end else begin : g_pair
          assign source = shadow_coef_word(
              shadow_bank[(s*EVR_BANK_WORDS+MAIN)*EVR_DATA_W+:EVR_COEF_W]
          );
        end

        evr_regs_word #(
            .MASK  (MASK),
            .RESET (RESET),
            .SHADOW((w < EVR_BANK_WORDS) ? 1 : 0)
        ) u_word (
            .clk(clk),
            .rst_n(rst_n),
            .write_i(write_i && bank_hit_i && bank_set_i == s && bank_word_i == w),
            .wdata_i(source),
            .refresh_i(refresh_i),
            .land_i(land_i),
            .repair_a_i(repair_a_i[s+1]),
            .repair_b_i(repair_b_i[s+1]),
            .shadow_o(shadow),
            .copy_a_o(copy_a_bank[(s*SET_WORDS+w)*EVR_DATA_W+:EVR_DATA_W]),
            .copy_b_o(copy_b_bank[(s*SET_WORDS+w)*EVR_DATA_W+:EVR_DATA_W])
        );

        if (w < EVR_BANK_WORDS) begin : g_shadow
          assign shadow_bank[(s*EVR_BANK_WORDS+w)*EVR_DATA_W+:EVR_DATA_W] = shadow;
        end
      end
    end
  endgenerate

  assign copy_a_o = {copy_a_bank, copy_a_global};
  assign copy_b_o = {copy_b_bank, copy_b_global};

  // signatures and the signature of the shadow set
  // the shadow signatures are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EVR_SIG_SETS*EVR_SIG_W-1:0] shadow_sig;
  /* verilator lint_on UNUSEDSIGNAL */
  wire shadow_write = write_i && shadow_hit_o;
  wire [SET_INDEX_W-1:0] write_set = global_hit_i ? {SET_INDEX_W{1'b0}} :
      {{(SET_INDEX_W - BANK_SET_W) {1'b0}}, bank_set_i} + 1'b1;
  wire [GLOBAL_INDEX_W-1:0] write_word = global_hit_i ? global_index_i :
      {{(GLOBAL_INDEX_W - BANK_WORD_W) {1'b0}}, bank_word_i};

  evr_regs_sig #(
      .SET_WORDS(SET_WORDS),
      .DERIVED(DERIVED),
      .RESET_SIGNATURES(RESET_SIGNATURES)
  ) u_sig (
      .clk(clk),
      .rst_n(rst_n),
      .write_i(shadow_write),
      .set_i(write_set),
      .word_i(write_word),
      .main_delta_i(main_delta),
      .derived_delta_i(derived_delta),
      .refresh_i(refresh_i),
      .land_i(land_i),
      .repair_i(repair_sig_i),
      .repair_data_i(repair_sig_data_i),
      .shadow_sig_o(shadow_sig),
      .sig_o(sig_o)
  );

  // shadow and derived reads, without reads past the end of a set
  integer read_set;
  integer read_word;

  always @(*) begin
    shadow_rdata_o = 0;
    for (read_word = 0; read_word < GLOBAL_WORDS; read_word = read_word + 1) begin
      if (global_hit_i && global_index_i == read_word[GLOBAL_INDEX_W-1:0]) begin
        shadow_rdata_o = shadow_global[read_word*EVR_DATA_W+:EVR_DATA_W];
      end
    end
    for (read_set = 0; read_set < EVR_BANK_SETS; read_set = read_set + 1) begin
      for (read_word = 0; read_word < EVR_BANK_WORDS; read_word = read_word + 1) begin
        if (bank_hit_i && bank_set_i == read_set[BANK_SET_W-1:0] &&
            bank_word_i == read_word[BANK_WORD_W-1:0]) begin
          shadow_rdata_o = shadow_bank[(read_set*EVR_BANK_WORDS+read_word)*EVR_DATA_W+:EVR_DATA_W];
        end
      end
    end
  end

  // a build without the shadow channels has no pairs to read
  generate
    if (DERIVED != 0) begin : g_pair_read
      reg [EVR_DATA_W-1:0] pair;
      integer pair_set;
      integer pair_word;

      always @(*) begin
        pair = 0;
        for (pair_set = 0; pair_set < EVR_BANK_SETS; pair_set = pair_set + 1) begin
          for (pair_word = 0; pair_word < DERIVED; pair_word = pair_word + 1) begin
            if (derived_set_i == pair_set[BANK_SET_W-1:0] &&
                derived_word_i == pair_word[DERIVED_WORD_W-1:0]) begin
              pair = copy_a_bank[(pair_set*SET_WORDS+EVR_BANK_WORDS+pair_word)*EVR_DATA_W+:EVR_DATA_W];
            end
          end
        end
      end

      assign derived_rdata_o = pair;
    end else begin : g_no_pair_read
      assign derived_rdata_o = {EVR_DATA_W{1'b0}};
    end
  endgenerate

  // update strobes at edges 1 and 2
  reg edge1_q;
  reg edge2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge1_q <= 1'b0;
      edge2_q <= 1'b0;
    end else begin
      edge1_q <= adc_upd_i;
      edge2_q <= edge1_q;
    end
  end

  // set for the next edge 0, chosen at edge 1
  reg [BANK_SET_W-1:0] select_q;
  reg [BANK_SET_W-1:0] select_count;

  always @(*) begin
    if (bank_count_i == 0) begin
      select_count = 0;
    end else if (bank_count_i > EVR_BANKS[EVR_STATUS_COUNT_W-1:0]) begin
      select_count = EVR_BANKS[BANK_SET_W-1:0] - 1'b1;
    end else begin
      select_count = bank_count_i[BANK_SET_W-1:0] - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= 0;
    end else if (edge1_q) begin
      select_q <= rpr_lock_i ? EVR_DERATED_SET[BANK_SET_W-1:0] : select_count;
    end
  end

  // selected set, copies A and B
  reg [SET_BITS-1:0] select_a;
  reg [SET_BITS-1:0] select_b;

  always @(*) begin
    select_a = 0;
    select_b = 0;
    for (read_set = 0; read_set < EVR_BANK_SETS; read_set = read_set + 1) begin
      if (select_q == read_set[BANK_SET_W-1:0]) begin
        select_a = copy_a_bank[read_set*SET_BITS+:SET_BITS];
        select_b = copy_b_bank[read_set*SET_BITS+:SET_BITS];
      end
    end
  end

  // next words at edge 2, applied bank words at edge 0
  reg [BANK_SET_W-1:0] next_set_q;
  reg [BANK_SET_W-1:0] applied_set_q;
  reg landed_q;

  generate
    for (w = 0; w < SET_WORDS; w = w + 1) begin : g_applied
      localparam [EVR_DATA_W-1:0] RESET = reset_word(1, w);

      reg  [EVR_DATA_W-1:0] next_q;
      reg  [EVR_DATA_W-1:0] applied_q;
      wire [EVR_DATA_W-1:0] copy_a = select_a[w*EVR_DATA_W+:EVR_DATA_W];
      wire [EVR_DATA_W-1:0] copy_b = select_b[w*EVR_DATA_W+:EVR_DATA_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_q <= RESET;
        end else if (edge2_q) begin
          next_q <= (copy_a == copy_b) ? copy_a : applied_q;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          applied_q <= RESET;
        end else if (adc_upd_i) begin
          applied_q <= next_q;
        end
      end

      assign next_bank_o[w*EVR_DATA_W+:EVR_DATA_W] = next_q;
      assign applied_bank_o[w*EVR_DATA_W+:EVR_DATA_W] = applied_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_set_q <= 0;
    end else if (edge2_q) begin
      next_set_q <= select_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_set_q <= 0;
    end else if (adc_upd_i) begin
      applied_set_q <= next_set_q;
    end
  end

  // recompute flag, from edge 2 to the next edge 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= 1'b0;
      recompute_o <= 1'b0;
    end else if (adc_upd_i) begin
      landed_q <= land_i;
      recompute_o <= 1'b0;
    end else if (edge2_q) begin
      recompute_o <= select_q != applied_set_q || landed_q;
    end
  end

endmodule
