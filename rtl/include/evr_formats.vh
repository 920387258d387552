// numeric formats shared by every unit

// sample widths
localparam integer EVR_ERR_W = 9;
localparam integer EVR_VOUT_W = 12;
localparam integer EVR_VIN_W = 10;
localparam integer EVR_IPH_W = 10;
localparam integer EVR_ITOT_W = 13;
localparam integer EVR_TEMP_W = 10;
localparam integer EVR_TAG_W = 3;
localparam integer EVR_DAC_W = 12;

// error code rails
localparam integer EVR_ERR_MAX = 255;
localparam integer EVR_ERR_MIN = -256;

// frame timing
localparam integer EVR_FRAME_W = 4;
localparam integer EVR_FRAME_LEN = 16;
localparam integer EVR_TIMEOUT_W = 5;

// reference, 12 integer bits of DAC code and 16 fraction bits
localparam integer EVR_REF_FRAC_W = 16;
localparam integer EVR_REF_W = EVR_DAC_W + EVR_REF_FRAC_W;
localparam integer EVR_SLEW_W = 18;
localparam integer EVR_LL_W = 9;
localparam integer EVR_LL_SHIFT = 12;

// duty word: coarse, fine, dither
localparam integer EVR_DUTY_W = 16;
localparam integer EVR_COARSE_W = 9;
localparam integer EVR_FINE_W = 5;
localparam integer EVR_DITHER_W = 2;
localparam integer EVR_MINTIME_W = 8;

// main compensator
localparam integer EVR_COEF_W = 18;
localparam integer EVR_KP_FRAC = 6;
localparam integer EVR_KI_FRAC = 14;
// integral step of a marked update, as a right shift
localparam integer EVR_GUARD_SHIFT = 3;
// error beyond which an unmatched error clears the guard, in codes
localparam integer EVR_GUARD_BAND = 32;
// updates after a ramp that a ramp guard waits for an error of its sign, as
// a count width: the guard ends on the 128th
localparam integer EVR_GUARD_WAIT_W = 7;
// guard state word: ramp active, sign, seen and wait, hand-back active and sign
localparam integer EVR_GUARD_WORD_W = EVR_GUARD_WAIT_W + 5;
localparam integer EVR_KD_FRAC = 6;
localparam integer EVR_ALPHA_FRAC = 17;
localparam integer EVR_KAW_FRAC = 14;
localparam integer EVR_ACC_FRAC = 16;
localparam integer EVR_INTEG_W = 36;
localparam integer EVR_DSTATE_W = 34;
localparam integer EVR_SUM_W = 38;
localparam integer EVR_SATERR_W = 18;
localparam integer EVR_LIMIT_W = 18;
localparam integer EVR_CMD_W = 16;

// feed-forward factor, 2 integer and 14 fraction bits
localparam integer EVR_FF_W = 16;
localparam integer EVR_FF_FRAC = 14;
localparam integer EVR_FF_ONE = 16384;
localparam integer EVR_RECIP_W = 19;
localparam integer EVR_RECIP_FRAC = 24;
localparam integer EVR_RECIP_VMIN = 64;

// shadow compensator
localparam integer EVR_SCOEF_W = 10;
localparam integer EVR_SINTEG_W = 20;

// phase angles, 1/N in 16 fraction bits
localparam integer EVR_INVN_W = 17;
localparam integer EVR_INVN_FRAC = 16;

// phase manager
localparam integer EVR_PH_COUNT_W = 4;
localparam integer EVR_PH_LEVELS = 8;
localparam integer EVR_PH_TIMER_W = 16;
localparam integer EVR_PH_FILTER_W = 4;
localparam integer EVR_PH_FILT_FRAC = 15;
localparam integer EVR_PH_FILT_W = EVR_ITOT_W + EVR_PH_FILT_FRAC;
// transient engine: override time, blanking, preset gain, sample count
localparam integer EVR_TRE_TIME_W = 12;
localparam integer EVR_TRE_BLANK_W = 12;
localparam integer EVR_TRE_LAG_W = 7;
localparam integer EVR_TRE_GAIN_W = 8;
localparam integer EVR_TRE_COUNT_W = 9;
localparam integer EVR_TRE_COUNT_MAX = 256;
localparam integer EVR_TRE_RECIP_W = 17;
localparam integer EVR_TRE_RECIP_FRAC = 16;
localparam integer EVR_TRE_GAIN_SHIFT = 8;
