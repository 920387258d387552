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
    installed_next_o,
    applied_bank_o,
    next_bank_o,
    recompute_o,
    bank_hold_o,
    scrub_jump_o,
    scrub_jump_set_o,
    parity_err_o,
    min_time_err_o,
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
  output wire [INSTALLED_W-1:0] installed_next_o;
  output wire [SET_BITS-1:0] applied_bank_o;
  output wire [SET_BITS-1:0] next_bank_o;
  output wire recompute_o;
  output wire bank_hold_o;
  output wire scrub_jump_o;
  output wire [SET_INDEX_W-1:0] scrub_jump_set_o;
  output wire parity_err_o;
  output wire min_time_err_o;
  output wire applied_mismatch_o;

  `include "evr_regs_tables.vh"

  // a single upset in these applied words would act beyond the next reload, or
  // reach the main compensator and the shadow channels alike
  function voted_word;
    input [EVR_ADDR_W-1:0] addr;
    begin
      voted_word = addr == EVR_OV_ADDR || addr == EVR_OCP_ADDR || addr == EVR_OCP_PHASE_ADDR ||
          addr == EVR_ADC_CFG_ADDR || addr == EVR_OV_END_ADDR || addr == EVR_PHASE_CFG_ADDR ||
          addr == EVR_FF_ADDR || addr == EVR_DUTY_LIMIT_ADDR || addr == EVR_INTEG_START_ADDR;
    end
  endfunction

  // bank words that both compensators read
  function voted_bank_word;
    input integer word;
    begin
      voted_bank_word = word * WORD_BYTES == EVR_BANK_IMAX_OFS ||
          word * WORD_BYTES == EVR_BANK_IMIN_OFS || word * WORD_BYTES == EVR_BANK_UMAX_OFS ||
          word * WORD_BYTES == EVR_BANK_UMIN_OFS;
    end
  endfunction

  // bit position of a global word in the flat set
  function integer global_bit;
    input [EVR_ADDR_W-1:0] addr;
    reg [EVR_ADDR_W-1:0] distance;
    begin
      distance = addr - EVR_CFG_BASE_ADDR;
      global_bit = 0;
      global_bit[EVR_ADDR_W-1:0] = distance;
      global_bit = global_bit * 8;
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
  wire [GLOBAL_WORDS-1:0] global_parity_err;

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
          .parity_err_o(global_parity_err[g]),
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

        // installed bits at the next edge, for the PWM
        if (global_addr(g) == EVR_PHASE_CFG_ADDR) begin : g_installed
          assign installed_next_o = load ? copy_a[EVR_PHASE_CFG_INSTALLED_LSB+:INSTALLED_W] :
              applied_q[EVR_PHASE_CFG_INSTALLED_LSB+:INSTALLED_W];
        end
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


  // bank sets, each with the derived shadow-channel pairs of its coefficients
  wire [EVR_BANK_SETS*EVR_BANK_WORDS*EVR_DATA_W-1:0] shadow_bank;
  wire [EVR_BANK_SETS*SET_BITS-1:0] copy_a_bank;
  wire [EVR_BANK_SETS*SET_BITS-1:0] copy_b_bank;
  wire [EVR_BANK_SETS*SET_WORDS-1:0] bank_parity_err;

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
            .parity_err_o(bank_parity_err[s*SET_WORDS+w]),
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
  assign parity_err_o = |global_parity_err || |bank_parity_err;

  // minimum times of the shadow set against its period, as the pwm acts on them
  localparam integer PERIOD_MIN = 32;
  localparam [EVR_MINTIME_W-1:0] MINTIME_ONE = 1;
  localparam integer PERIOD_BIT = global_bit(EVR_PWM_PERIOD_ADDR);
  localparam integer PWM_MIN_BIT = global_bit(EVR_PWM_MIN_ADDR);

  wire [EVR_COARSE_W-1:0] shadow_period = shadow_global[PERIOD_BIT+:EVR_COARSE_W];
  wire [EVR_MINTIME_W-1:0] shadow_min_on =
      shadow_global[PWM_MIN_BIT+EVR_PWM_MIN_MIN_ON_LSB+:EVR_MINTIME_W];
  wire [EVR_MINTIME_W-1:0] shadow_min_off =
      shadow_global[PWM_MIN_BIT+EVR_PWM_MIN_MIN_OFF_LSB+:EVR_MINTIME_W];
  wire [EVR_COARSE_W-1:0] period_used = (shadow_period < PERIOD_MIN[EVR_COARSE_W-1:0]) ?
      PERIOD_MIN[EVR_COARSE_W-1:0] : shadow_period;
  wire [EVR_MINTIME_W-1:0] min_on_used = (shadow_min_on == 0) ? MINTIME_ONE : shadow_min_on;
  wire [EVR_MINTIME_W-1:0] min_off_used = (shadow_min_off == 0) ? MINTIME_ONE : shadow_min_off;
  wire [EVR_COARSE_W-1:0] min_sum = {1'b0, min_on_used} + {1'b0, min_off_used};

  assign min_time_err_o = min_sum > period_used;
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

  // bank state, triplicated because the compensators and the phase manager follow it
  localparam integer STATE_W = 5 + 4 * BANK_SET_W;
  localparam integer EDGE1 = 0;
  localparam integer EDGE2 = 1;
  localparam integer LANDED = 2;
  localparam integer RECOMPUTE = 3;
  localparam integer SELECT = 4;
  localparam integer NEXT_SET = SELECT + BANK_SET_W;
  localparam integer APPLIED_SET = NEXT_SET + BANK_SET_W;
  localparam integer HOLD = APPLIED_SET + BANK_SET_W;
  localparam integer LAST_SELECT = HOLD + 1;

  wire [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_d;
  wire state_mismatch;

  wire edge1_q = state_q[EDGE1];
  wire edge2_q = state_q[EDGE2];
  wire landed_q = state_q[LANDED];
  wire [BANK_SET_W-1:0] select_q = state_q[SELECT+:BANK_SET_W];
  wire [BANK_SET_W-1:0] next_set_q = state_q[NEXT_SET+:BANK_SET_W];
  wire [BANK_SET_W-1:0] applied_set_q = state_q[APPLIED_SET+:BANK_SET_W];
  wire [BANK_SET_W-1:0] last_select_q = state_q[LAST_SELECT+:BANK_SET_W];
  wire hold_q = state_q[HOLD];

  assign recompute_o = state_q[RECOMPUTE];
  assign bank_hold_o = state_q[HOLD];

  // set for the next edge 0, chosen at edge 1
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

  // a set with a differing word is not switched to until the scrubber repairs it
  wire select_clean = select_a == select_b;
  wire put_off = !select_clean && (select_q != applied_set_q);

  // send the scrubber to a set that a switch waits for, once per put-off set
  assign scrub_jump_o = edge2_q && !adc_upd_i && put_off && !(hold_q && (last_select_q == select_q));
  assign scrub_jump_set_o = {{(SET_INDEX_W - BANK_SET_W) {1'b0}}, select_q} + 1'b1;

  always @(*) begin
    state_d = state_q;
    state_d[EDGE1] = adc_upd_i;
    state_d[EDGE2] = edge1_q;
    if (edge1_q) begin
      state_d[SELECT+:BANK_SET_W] = rpr_lock_i ? EVR_DERATED_SET[BANK_SET_W-1:0] : select_count;
    end
    if (adc_upd_i) begin
      state_d[APPLIED_SET+:BANK_SET_W] = next_set_q;
      state_d[RECOMPUTE] = 1'b0;
      if (land_i) begin
        state_d[LANDED] = 1'b1;
      end
    end else if (edge2_q) begin
      state_d[NEXT_SET+:BANK_SET_W] = select_clean ? select_q : applied_set_q;
      state_d[RECOMPUTE] = select_clean && (select_q != applied_set_q || landed_q);
      state_d[HOLD] = put_off;
      state_d[LAST_SELECT+:BANK_SET_W] = select_q;
      if (select_clean) begin
        state_d[LANDED] = 1'b0;
      end
    end
  end

  evr_tmr_reg #(
      .WIDTH(STATE_W),
      .RESET_VALUE({STATE_W{1'b0}})
  ) u_bank_state (
      .clk(clk),
      .rst_n(rst_n),
      .en_i(1'b1),
      .d_i(state_d),
      .q_o(state_q),
      .mismatch_o(state_mismatch)
  );

  // next words at edge 2, applied bank words at edge 0
  wire [SET_WORDS-1:0] bank_mismatch;

  generate
    for (w = 0; w < SET_WORDS; w = w + 1) begin : g_applied
      localparam [EVR_DATA_W-1:0] RESET = reset_word(1, w);

      wire [EVR_DATA_W-1:0] next_q;
      wire [EVR_DATA_W-1:0] applied_q;
      wire [EVR_DATA_W-1:0] copy_a = select_a[w*EVR_DATA_W+:EVR_DATA_W];
      wire [EVR_DATA_W-1:0] next_d = select_clean ? copy_a : applied_q;

      if (w < EVR_BANK_WORDS && voted_bank_word(w)) begin : g_voted
        localparam [EVR_DATA_W-1:0] MASK = bank_mask(w * WORD_BYTES);
        localparam integer STORED = stored_bits(MASK);
        localparam [EVR_DATA_W-1:0] RESET_PACKED = pack_bits(RESET, MASK);

        /* verilator lint_off UNUSEDSIGNAL */
        wire [EVR_DATA_W-1:0] next_packed = pack_bits(next_d, MASK);
        wire [EVR_DATA_W-1:0] applied_packed = pack_bits(next_q, MASK);
        /* verilator lint_on UNUSEDSIGNAL */
        wire [STORED-1:0] next_voted;
        wire [STORED-1:0] applied_voted;
        wire next_mismatch;
        wire voted_mismatch;

        evr_tmr_reg #(
            .WIDTH(STORED),
            .RESET_VALUE(RESET_PACKED[STORED-1:0])
        ) u_next (
            .clk(clk),
            .rst_n(rst_n),
            .en_i(edge2_q),
            .d_i(next_packed[STORED-1:0]),
            .q_o(next_voted),
            .mismatch_o(next_mismatch)
        );

        evr_tmr_reg #(
            .WIDTH(STORED),
            .RESET_VALUE(RESET_PACKED[STORED-1:0])
        ) u_applied (
            .clk(clk),
            .rst_n(rst_n),
            .en_i(adc_upd_i),
            .d_i(applied_packed[STORED-1:0]),
            .q_o(applied_voted),
            .mismatch_o(voted_mismatch)
        );

        assign next_q = unpack_bits({{(EVR_DATA_W - STORED) {1'b0}}, next_voted}, MASK);
        assign applied_q = unpack_bits({{(EVR_DATA_W - STORED) {1'b0}}, applied_voted}, MASK);
        assign bank_mismatch[w] = next_mismatch || voted_mismatch;
      end else begin : g_single
        reg [EVR_DATA_W-1:0] next_single_q;
        reg [EVR_DATA_W-1:0] applied_single_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            next_single_q <= RESET;
          end else if (edge2_q) begin
            next_single_q <= next_d;
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            applied_single_q <= RESET;
          end else if (adc_upd_i) begin
            applied_single_q <= next_single_q;
          end
        end

        assign next_q = next_single_q;
        assign applied_q = applied_single_q;
        assign bank_mismatch[w] = 1'b0;
      end

      assign next_bank_o[w*EVR_DATA_W+:EVR_DATA_W] = next_q;
      assign applied_bank_o[w*EVR_DATA_W+:EVR_DATA_W] = applied_q;
    end
  endgenerate

  assign applied_mismatch_o = |applied_mismatch || |bank_mismatch || state_mismatch;

endmodule
