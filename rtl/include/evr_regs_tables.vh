// masks, reset values and reset signatures of the configuration sets, for evr_regs_cfg

`include "evr_bank_resets.vh"

// the tables below are evaluated at elaboration only, so they take no line coverage
/* verilator coverage_off */
function integer byte_offset;
  input [EVR_ADDR_W-1:0] base;
  input [EVR_ADDR_W-1:0] addr;
  reg [EVR_ADDR_W-1:0] distance;
  begin
    distance = addr - base;
    byte_offset = 0;
    byte_offset[EVR_ADDR_W-1:0] = distance;
  end
endfunction

function [EVR_ADDR_W-1:0] address_of;
  input [EVR_ADDR_W-1:0] base;
  input [EVR_ADDR_W-1:0] offset;
  begin
    address_of = base + offset;
  end
endfunction

function [EVR_DATA_W-1:0] field;
  input integer lsb;
  input integer width;
  begin
    field = ({EVR_DATA_W{1'b1}} >> (EVR_DATA_W - width)) << lsb;
  end
endfunction

// stored bits of each global word
function [EVR_DATA_W-1:0] global_mask;
  input [EVR_ADDR_W-1:0] addr;
  begin
    if (addr >= EVR_PH_THRESH_ADDR) begin
      global_mask = field(EVR_PH_THRESH_ADD_LSB, PH_THRESH_W) |
          field(EVR_PH_THRESH_DROP_LSB, PH_THRESH_W);
    end else begin
      case (addr)
        EVR_VID_ADDR: global_mask = field(0, EVR_DAC_W);
        EVR_DVID_SLEW_ADDR: global_mask = field(0, EVR_SLEW_W);
        EVR_SS_SLEW_ADDR: global_mask = field(0, EVR_SLEW_W);
        EVR_SD_SLEW_ADDR: global_mask = field(0, EVR_SLEW_W);
        EVR_LOADLINE_ADDR: global_mask = field(0, EVR_LL_W);
        EVR_PWM_PERIOD_ADDR:
        global_mask = field(0, EVR_COARSE_W) | field(EVR_PWM_PERIOD_IND_LSB, EVR_PWM_PERIOD_IND_W);
        EVR_PWM_MIN_ADDR:
        global_mask = field(EVR_PWM_MIN_MIN_ON_LSB, EVR_MINTIME_W) |
            field(EVR_PWM_MIN_MIN_OFF_LSB, EVR_MINTIME_W);
        EVR_DUTY_LIMIT_ADDR:
        global_mask = field(EVR_DUTY_LIMIT_DMIN_LSB, EVR_DUTY_W) |
            field(EVR_DUTY_LIMIT_DMAX_LSB, EVR_DUTY_W);
        EVR_FF_ADDR: global_mask = field(EVR_FF_VIN_NOM_LSB, EVR_VIN_W) | field(EVR_FF_EN_LSB, 1);
        EVR_OV_ADDR:
        global_mask = field(EVR_OV_LIMIT_LSB, EVR_VOUT_W) | field(EVR_OV_COUNT_LSB, EVR_COUNT_W);
        EVR_OV_END_ADDR: global_mask = field(0, EVR_VOUT_W);
        EVR_UV_ADDR:
        global_mask = field(EVR_UV_LIMIT_LSB, EVR_VOUT_W) | field(EVR_UV_COUNT_LSB, EVR_COUNT_W);
        EVR_OCP_ADDR:
        global_mask = field(EVR_OCP_LIMIT_LSB, EVR_ITOT_W) | field(EVR_OCP_COUNT_LSB, EVR_COUNT_W);
        EVR_OCP_PHASE_ADDR:
        global_mask = field(EVR_OCP_PHASE_LIMIT_LSB, EVR_IPH_W) |
            field(EVR_OCP_PHASE_COUNT_LSB, EVR_COUNT_W) | field(EVR_OCP_PHASE_CBC_LSB, EVR_IPH_W);
        EVR_OCP_NEG_ADDR: global_mask = field(0, EVR_IPH_W);
        EVR_OT_ADDR:
        global_mask = field(EVR_OT_LIMIT_LSB, EVR_TEMP_W) | field(EVR_OT_WARN_LSB, EVR_TEMP_W) |
            field(EVR_OT_COUNT_LSB, EVR_COUNT_W);
        EVR_UVLO_ADDR:
        global_mask = field(EVR_UVLO_OFF_LSB, EVR_VIN_W) | field(EVR_UVLO_ON_LSB, EVR_VIN_W) |
            field(EVR_UVLO_COUNT_LSB, EVR_COUNT_W);
        EVR_PGOOD_ADDR:
        global_mask = field(EVR_PGOOD_WINDOW_LSB, EVR_PGOOD_WINDOW_W) |
            field(EVR_PGOOD_DELAY_LSB, EVR_PGOOD_DELAY_W);
        EVR_ADC_CFG_ADDR:
        global_mask = field(EVR_ADC_CFG_TIMEOUT_LSB, EVR_TIMEOUT_W) |
            field(EVR_ADC_CFG_TAG_LIMIT_LSB, EVR_COUNT_W) |
            field(EVR_ADC_CFG_XCHK_TOL_LSB, EVR_ADC_CFG_XCHK_TOL_W) |
            field(EVR_ADC_CFG_XCHK_COUNT_LSB, EVR_COUNT_W);
        EVR_ADC_REPEAT_ADDR: global_mask = field(0, EVR_ADC_REPEAT_W);
        EVR_FAULT_MODE_ADDR:
        global_mask = field(EVR_FAULT_OVP_LSB, 1) | field(EVR_FAULT_UVP_LSB, 1) |
            field(EVR_FAULT_OCP_LSB, 1) | field(EVR_FAULT_OT_LSB, 1);
        EVR_HICCUP_ADDR:
        global_mask = field(EVR_HICCUP_WAIT_LSB, EVR_HICCUP_WAIT_W) |
            field(EVR_HICCUP_RETRIES_LSB, HICCUP_RETRIES_W);
        EVR_INTEG_START_ADDR: global_mask = field(0, EVR_LIMIT_W);
        EVR_PHASE_CFG_ADDR:
        global_mask = field(EVR_PHASE_CFG_INSTALLED_LSB, INSTALLED_W) |
            field(EVR_PHASE_CFG_MANAGE_LSB, 1) | field(EVR_PHASE_CFG_ROTATE_LSB, 1) |
            field(EVR_PHASE_CFG_BALANCE_LSB, 1) | field(EVR_PHASE_CFG_DIODE_LSB, 1);
        EVR_PH_TIMING_ADDR:
        global_mask = field(EVR_PH_TIMING_DWELL_LSB, PH_TIMING_W) |
            field(EVR_PH_TIMING_ROTATE_LSB, PH_TIMING_W);
        EVR_PH_FILTER_ADDR: global_mask = field(0, PH_FILTER_W);
        EVR_DVID_FAST_ADDR: global_mask = field(0, EVR_SLEW_W);
        EVR_BAL_ADDR:
        global_mask = field(EVR_BAL_LIMIT_LSB, EVR_BAL_LIMIT_W) |
            field(EVR_BAL_GAIN_LSB, BAL_GAIN_W) | field(EVR_BAL_IGAIN_LSB, BAL_GAIN_W);
        EVR_DE_ADDR: global_mask = field(0, DE_W);
        EVR_TRE_APPLY_ADDR:
        global_mask = (HAS_TRE != 0) ? (field(EVR_TRE_APPLY_LEVEL_LSB, TRE_LEVEL_W) |
                                        field(EVR_TRE_APPLY_LAG_LSB, EVR_TRE_APPLY_LAG_W) |
                                        field(EVR_TRE_APPLY_SLOPE_LSB, TRE_LEVEL_W)) : 0;
        EVR_TRE_RELEASE_ADDR:
        global_mask = (HAS_TRE != 0) ?
            (field(EVR_TRE_RELEASE_LEVEL_LSB, TRE_LEVEL_W) |
             field(EVR_TRE_RELEASE_SLOPE_LSB, TRE_LEVEL_W)) : 0;
        EVR_TRE_EXIT_ADDR:
        global_mask = (HAS_TRE != 0) ? (field(EVR_TRE_EXIT_APPLY_LSB, TRE_LEVEL_W) |
                                        field(EVR_TRE_EXIT_RELEASE_LSB, TRE_LEVEL_W)) : 0;
        EVR_TRE_TIME_ADDR:
        global_mask = (HAS_TRE != 0) ? (field(EVR_TRE_TIME_APPLY_LSB, TRE_TIME_W) |
                                        field(EVR_TRE_TIME_RELEASE_LSB, TRE_TIME_W)) : 0;
        EVR_TRE_CFG_ADDR:
        global_mask = (HAS_TRE != 0) ?
            (field(EVR_TRE_CFG_BLANK_LSB, TRE_BLANK_W) | field(EVR_TRE_CFG_EN_LSB, 1) |
             field(EVR_TRE_CFG_GAIN_LSB, EVR_TRE_GAIN_W)) : 0;
        EVR_RPR_GUARD_ADDR:
        global_mask = (HAS_RPR != 0) ? (field(EVR_RPR_GUARD_GUARD_LSB, RPR_GUARD_W) |
                                        field(EVR_RPR_GUARD_WIDTH_LSB, RPR_GUARD_W)) : 0;
        EVR_RPR_CFG_ADDR:
        global_mask = (HAS_RPR != 0) ?
            (field(EVR_RPR_CFG_FINE_LSB, RPR_FINE_W) | field(EVR_RPR_CFG_REJECT_LSB, RPR_REJECT_W) |
             field(EVR_RPR_CFG_RELOCK_LSB, RPR_RELOCK_W) | field(EVR_RPR_CFG_EN_LSB, 1)) : 0;
        default: global_mask = 0;
      endcase
    end
  end
endfunction

function [EVR_DATA_W-1:0] global_reset;
  input [EVR_ADDR_W-1:0] addr;
  integer count;
  integer drop;
  begin
    if (addr >= EVR_PH_THRESH_ADDR) begin
      count = (byte_offset(EVR_PH_THRESH_ADDR, addr) >> WORD_SHIFT) + 1;
      drop  = EVR_PH_THRESH_ADD_STEP * (count - 1) - EVR_PH_THRESH_HYST;
      if (drop < 0) begin
        drop = 0;
      end
      global_reset = (field(EVR_PH_THRESH_ADD_LSB, PH_THRESH_W) &
                      ((EVR_PH_THRESH_ADD_STEP * count) << EVR_PH_THRESH_ADD_LSB)) |
          (field(EVR_PH_THRESH_DROP_LSB, PH_THRESH_W) & (drop << EVR_PH_THRESH_DROP_LSB));
    end else begin
      case (addr)
        EVR_VID_ADDR: global_reset = EVR_VID_RESET;
        EVR_DVID_SLEW_ADDR: global_reset = EVR_DVID_SLEW_RESET;
        EVR_SS_SLEW_ADDR: global_reset = EVR_SS_SLEW_RESET;
        EVR_SD_SLEW_ADDR: global_reset = EVR_SD_SLEW_RESET;
        EVR_LOADLINE_ADDR: global_reset = EVR_LOADLINE_RESET;
        EVR_PWM_PERIOD_ADDR: global_reset = EVR_PWM_PERIOD_RESET;
        EVR_PWM_MIN_ADDR: global_reset = EVR_PWM_MIN_RESET;
        EVR_DUTY_LIMIT_ADDR: global_reset = EVR_DUTY_LIMIT_RESET;
        EVR_FF_ADDR: global_reset = EVR_FF_RESET;
        EVR_OV_ADDR: global_reset = EVR_OV_RESET;
        EVR_OV_END_ADDR: global_reset = EVR_OV_END_RESET;
        EVR_UV_ADDR: global_reset = EVR_UV_RESET;
        EVR_OCP_ADDR: global_reset = EVR_OCP_RESET;
        EVR_OCP_PHASE_ADDR: global_reset = EVR_OCP_PHASE_RESET;
        EVR_OCP_NEG_ADDR: global_reset = EVR_OCP_NEG_RESET;
        EVR_OT_ADDR: global_reset = EVR_OT_RESET;
        EVR_UVLO_ADDR: global_reset = EVR_UVLO_RESET;
        EVR_PGOOD_ADDR: global_reset = EVR_PGOOD_RESET;
        EVR_ADC_CFG_ADDR: global_reset = EVR_ADC_CFG_RESET;
        EVR_ADC_REPEAT_ADDR: global_reset = EVR_ADC_REPEAT_RESET;
        EVR_FAULT_MODE_ADDR: global_reset = EVR_FAULT_MODE_RESET;
        EVR_HICCUP_ADDR: global_reset = EVR_HICCUP_RESET;
        EVR_INTEG_START_ADDR: global_reset = EVR_INTEG_START_RESET;
        EVR_PHASE_CFG_ADDR: global_reset = EVR_PHASE_CFG_RESET;
        EVR_PH_TIMING_ADDR: global_reset = EVR_PH_TIMING_RESET;
        EVR_PH_FILTER_ADDR: global_reset = EVR_PH_FILTER_RESET;
        EVR_DVID_FAST_ADDR: global_reset = EVR_DVID_FAST_RESET;
        EVR_BAL_ADDR: global_reset = EVR_BAL_RESET;
        EVR_DE_ADDR: global_reset = EVR_DE_RESET;
        EVR_TRE_APPLY_ADDR: global_reset = EVR_TRE_APPLY_RESET;
        EVR_TRE_RELEASE_ADDR: global_reset = EVR_TRE_RELEASE_RESET;
        EVR_TRE_EXIT_ADDR: global_reset = EVR_TRE_EXIT_RESET;
        EVR_TRE_TIME_ADDR: global_reset = EVR_TRE_TIME_RESET;
        EVR_TRE_CFG_ADDR: global_reset = EVR_TRE_CFG_RESET;
        EVR_RPR_GUARD_ADDR: global_reset = EVR_RPR_GUARD_RESET;
        EVR_RPR_CFG_ADDR: global_reset = EVR_RPR_CFG_RESET;
        default: global_reset = 0;
      endcase
    end
  end
endfunction

// stored bits and reset value of each bank word
function [EVR_DATA_W-1:0] bank_mask;
  input integer offset;
  begin
    if (offset == EVR_BANK_UMAX_OFS || offset == EVR_BANK_UMIN_OFS) begin
      bank_mask = field(0, EVR_CMD_W);
    end else if (offset == EVR_BANK_IMAX_OFS || offset == EVR_BANK_IMIN_OFS) begin
      bank_mask = field(0, EVR_LIMIT_W);
    end else begin
      bank_mask = field(0, EVR_COEF_W);
    end
  end
endfunction

function [EVR_DATA_W-1:0] bank_reset;
  input integer bank_set;
  input integer offset;
  begin
    case (offset)
      EVR_BANK_KP_OFS: bank_reset = EVR_BANK_KP_RESETS[bank_set*EVR_DATA_W+:EVR_DATA_W];
      EVR_BANK_KI_OFS: bank_reset = EVR_BANK_KI_RESETS[bank_set*EVR_DATA_W+:EVR_DATA_W];
      EVR_BANK_KD_OFS: bank_reset = EVR_BANK_KD_RESETS[bank_set*EVR_DATA_W+:EVR_DATA_W];
      EVR_BANK_ALPHA_OFS: bank_reset = EVR_BANK_ALPHA_RESETS[bank_set*EVR_DATA_W+:EVR_DATA_W];
      EVR_BANK_KAW_OFS: bank_reset = EVR_BANK_KAW_RESETS[bank_set*EVR_DATA_W+:EVR_DATA_W];
      EVR_BANK_IMAX_OFS: bank_reset = EVR_BANK_IMAX_RESETS[bank_set*EVR_DATA_W+:EVR_DATA_W];
      EVR_BANK_IMIN_OFS: bank_reset = EVR_BANK_IMIN_RESETS[bank_set*EVR_DATA_W+:EVR_DATA_W];
      EVR_BANK_UMAX_OFS: bank_reset = EVR_BANK_UMAX_RESETS[bank_set*EVR_DATA_W+:EVR_DATA_W];
      default: bank_reset = EVR_BANK_UMIN_RESETS[bank_set*EVR_DATA_W+:EVR_DATA_W];
    endcase
  end
endfunction

// shadow-channel pair of a main coefficient: the lower channel rounds down, the upper rounds
// up and saturates at the largest code
function [EVR_DATA_W-1:0] shadow_coef_word;
  input [EVR_COEF_W-1:0] main;
  reg [EVR_SCOEF_W-1:0] lower;
  reg [EVR_SCOEF_W-1:0] upper;
  begin
    lower = main[EVR_COEF_W-1-:EVR_SCOEF_W];
    upper = lower;
    if (|main[EVR_COEF_W-EVR_SCOEF_W-1:0] && lower != SCOEF_MAX) begin
      upper = lower + 1'b1;
    end
    shadow_coef_word = 0;
    shadow_coef_word[SHADOW_COEF_LOWER_LSB+:EVR_SCOEF_W] = lower;
    shadow_coef_word[SHADOW_COEF_UPPER_LSB+:EVR_SCOEF_W] = upper;
  end
endfunction

// these tables take the low bits of integer arithmetic
/* verilator lint_off UNUSEDSIGNAL */

// the word of a global index
function [EVR_ADDR_W-1:0] global_addr;
  input integer index;
  begin
    global_addr = address_of(EVR_CFG_BASE_ADDR, index[EVR_ADDR_W-1:0] << WORD_SHIFT);
  end
endfunction

// the words of a set as they stand after reset, in signature order
function [EVR_DATA_W-1:0] reset_word;
  input integer set;
  input integer word;
  reg [EVR_DATA_W-1:0] main;
  begin
    if (set == 0) begin
      reset_word = global_reset(global_addr(word)) & global_mask(global_addr(word));
    end else if (word < EVR_BANK_WORDS) begin
      reset_word = bank_reset(set - 1, word * WORD_BYTES) & bank_mask(word * WORD_BYTES);
    end else begin
      main = bank_reset(set - 1, (word - EVR_BANK_WORDS) * WORD_BYTES);
      reset_word = shadow_coef_word(main[EVR_COEF_W-1:0]);
    end
  end
endfunction

/* verilator lint_on UNUSEDSIGNAL */

function [EVR_SIG_SETS*EVR_SIG_W-1:0] reset_signatures;
  input integer unused;
  integer set;
  integer word;
  reg [EVR_SIG_W-1:0] state;
  begin
    reset_signatures = 0;
    for (set = 0; set < EVR_SIG_SETS; set = set + 1) begin
      state = EVR_SIG_SEED;
      for (word = 0; word < ((set == 0) ? GLOBAL_WORDS : SET_WORDS); word = word + 1) begin
        state = sig_step(state, reset_word(set, word));
      end
      reset_signatures[set*EVR_SIG_W+:EVR_SIG_W] = state;
    end
  end
endfunction

function [GLOBAL_WORDS*EVR_DATA_W-1:0] global_masks;
  input integer unused;
  integer index;
  begin
    global_masks = 0;
    for (index = 0; index < GLOBAL_WORDS; index = index + 1) begin
      global_masks[index*EVR_DATA_W+:EVR_DATA_W] = global_mask(global_addr(index));
    end
  end
endfunction

function [EVR_BANK_WORDS*EVR_DATA_W-1:0] bank_masks;
  input integer unused;
  integer index;
  begin
    bank_masks = 0;
    for (index = 0; index < EVR_BANK_WORDS; index = index + 1) begin
      bank_masks[index*EVR_DATA_W+:EVR_DATA_W] = bank_mask(index * WORD_BYTES);
    end
  end
endfunction
/* verilator coverage_on */
