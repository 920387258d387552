// register map: byte addresses, fields and reset values

localparam integer EVR_ADDR_W = 12;
localparam integer EVR_DATA_W = 32;

// identification
localparam [EVR_ADDR_W-1:0] EVR_ID_ADDR = 12'h000;
localparam [31:0] EVR_ID_VALUE = 32'h4556_5201;
localparam [EVR_ADDR_W-1:0] EVR_BUILD_ADDR = 12'h004;
localparam integer EVR_BUILD_PHASES_LSB = 0;
localparam integer EVR_BUILD_PHASES_W = 4;
localparam integer EVR_BUILD_HAS_RPR_LSB = 4;
localparam integer EVR_BUILD_HAS_TRE_LSB = 5;

// live control
localparam [EVR_ADDR_W-1:0] EVR_CTRL_ADDR = 12'h008;
localparam integer EVR_CTRL_EN_LSB = 0;
localparam [31:0] EVR_CTRL_RESET = 32'h0000_0000;
localparam [EVR_ADDR_W-1:0] EVR_COMMIT_ADDR = 12'h00C;
localparam integer EVR_COMMIT_GO_LSB = 0;
localparam integer EVR_COMMIT_PENDING_LSB = 0;

// status
localparam [EVR_ADDR_W-1:0] EVR_STATUS_ADDR = 12'h010;
localparam integer EVR_STATUS_RUN_LSB = 0;
localparam integer EVR_STATUS_RUN_W = 3;
localparam integer EVR_STATUS_PGOOD_LSB = 3;
localparam integer EVR_STATUS_ENABLE_LSB = 4;
localparam integer EVR_STATUS_UVLO_LSB = 5;
localparam integer EVR_STATUS_PENDING_LSB = 6;
localparam integer EVR_STATUS_LOCK_LSB = 7;
localparam integer EVR_STATUS_DISCHARGE_LSB = 8;
localparam integer EVR_STATUS_OVERRIDE_LSB = 9;
localparam integer EVR_STATUS_COUNT_LSB = 12;
localparam integer EVR_STATUS_COUNT_W = 4;
localparam integer EVR_STATUS_MASK_LSB = 16;
localparam integer EVR_STATUS_MASK_W = 8;

// latched faults, write one to clear
localparam [EVR_ADDR_W-1:0] EVR_FAULT_ADDR = 12'h014;
localparam integer EVR_FAULT_W = 11;
localparam integer EVR_FAULT_OVP_LSB = 0;
localparam integer EVR_FAULT_UVP_LSB = 1;
localparam integer EVR_FAULT_OCP_LSB = 2;
localparam integer EVR_FAULT_PHASE_OCP_LSB = 3;
localparam integer EVR_FAULT_OT_LSB = 4;
localparam integer EVR_FAULT_ADC_LSB = 5;
localparam integer EVR_FAULT_CFG_LSB = 6;
localparam integer EVR_FAULT_RPR_LSB = 7;
localparam integer EVR_FAULT_RPR_STOP_LSB = 8;
localparam integer EVR_FAULT_NO_PHASE_LSB = 9;
localparam integer EVR_FAULT_RETRY_LSB = 10;

// warnings and events, write one to clear
localparam [EVR_ADDR_W-1:0] EVR_WARN_ADDR = 12'h018;
localparam integer EVR_WARN_W = 20;
localparam integer EVR_WARN_ERR_REPEAT_LSB = 0;
localparam integer EVR_WARN_VOUT_REPEAT_LSB = 1;
localparam integer EVR_WARN_VIN_REPEAT_LSB = 2;
localparam integer EVR_WARN_IPH_REPEAT_LSB = 3;
localparam integer EVR_WARN_TEMP_REPEAT_LSB = 4;
localparam integer EVR_WARN_ERR_RAIL_LSB = 5;
localparam integer EVR_WARN_RANGE_LSB = 6;
localparam integer EVR_WARN_TAG_LSB = 7;
localparam integer EVR_WARN_OT_LSB = 8;
localparam integer EVR_WARN_UVLO_LSB = 9;
// bit 10 reserved, reads 0
localparam integer EVR_WARN_SCRUB_LSB = 11;
localparam integer EVR_WARN_VIOLATION_LSB = 12;
localparam integer EVR_WARN_REJECT_LSB = 13;
localparam integer EVR_WARN_ROLLBACK_LSB = 14;
localparam integer EVR_WARN_TMR_LSB = 15;
localparam integer EVR_WARN_TRANSIENT_LSB = 16;
localparam integer EVR_WARN_HICCUP_LSB = 17;
localparam integer EVR_WARN_STATE_LSB = 18;
localparam integer EVR_WARN_CFG_ERR_LSB = 19;

// interrupt enables
localparam [EVR_ADDR_W-1:0] EVR_IRQ_FAULT_EN_ADDR = 12'h01C;
localparam [EVR_ADDR_W-1:0] EVR_IRQ_WARN_EN_ADDR = 12'h020;

// per-phase faults, write one to clear
localparam [EVR_ADDR_W-1:0] EVR_PHASE_FAULT_ADDR = 12'h024;

// cause of the adc fault
localparam [EVR_ADDR_W-1:0] EVR_ADC_CAUSE_ADDR = 12'h028;
localparam integer EVR_ADC_CAUSE_W = 7;
localparam integer EVR_ADC_CAUSE_ERR_TMO_LSB = 0;
localparam integer EVR_ADC_CAUSE_VOUT_TMO_LSB = 1;
localparam integer EVR_ADC_CAUSE_VIN_TMO_LSB = 2;
localparam integer EVR_ADC_CAUSE_IPH_TMO_LSB = 3;
localparam integer EVR_ADC_CAUSE_TEMP_TMO_LSB = 4;
localparam integer EVR_ADC_CAUSE_TAG_LSB = 5;
localparam integer EVR_ADC_CAUSE_XCHECK_LSB = 6;

// live samples
localparam [EVR_ADDR_W-1:0] EVR_ERR_ADDR = 12'h030;
localparam [EVR_ADDR_W-1:0] EVR_VOUT_ADDR = 12'h034;
localparam [EVR_ADDR_W-1:0] EVR_VIN_ADDR = 12'h038;
localparam [EVR_ADDR_W-1:0] EVR_IOUT_ADDR = 12'h03C;
localparam [EVR_ADDR_W-1:0] EVR_TEMP_ADDR = 12'h040;
localparam [EVR_ADDR_W-1:0] EVR_DAC_ADDR = 12'h044;
localparam [EVR_ADDR_W-1:0] EVR_DUTY_ADDR = 12'h048;
localparam [EVR_ADDR_W-1:0] EVR_REF_ADDR = 12'h04C;
localparam [EVR_ADDR_W-1:0] EVR_IPH_ADDR = 12'h050;
localparam [EVR_ADDR_W-1:0] EVR_HICCUP_COUNT_ADDR = 12'h070;

// telemetry
localparam [EVR_ADDR_W-1:0] EVR_TLM_CTRL_ADDR = 12'h080;
localparam integer EVR_TLM_CTRL_WINDOW_LSB = 0;
localparam integer EVR_TLM_CTRL_WINDOW_W = 4;
localparam integer EVR_TLM_CTRL_CLEAR_LSB = 8;
localparam [31:0] EVR_TLM_CTRL_RESET = 32'h0000_0008;
localparam [EVR_ADDR_W-1:0] EVR_VOUT_AVG_ADDR = 12'h084;
localparam [EVR_ADDR_W-1:0] EVR_IOUT_AVG_ADDR = 12'h088;
localparam [EVR_ADDR_W-1:0] EVR_POUT_AVG_ADDR = 12'h08C;
localparam [EVR_ADDR_W-1:0] EVR_VOUT_PEAK_ADDR = 12'h090;
localparam [EVR_ADDR_W-1:0] EVR_IOUT_PEAK_ADDR = 12'h094;
localparam [EVR_ADDR_W-1:0] EVR_POUT_PEAK_ADDR = 12'h098;
localparam [EVR_ADDR_W-1:0] EVR_ENERGY_LO_ADDR = 12'h09C;
localparam [EVR_ADDR_W-1:0] EVR_ENERGY_HI_ADDR = 12'h0A0;
localparam [EVR_ADDR_W-1:0] EVR_TIMESTAMP_ADDR = 12'h0A4;
localparam [EVR_ADDR_W-1:0] EVR_LOG_STATUS_ADDR = 12'h0A8;
localparam [EVR_ADDR_W-1:0] EVR_UPSET_PROT_ADDR = 12'h0AC;
localparam [EVR_ADDR_W-1:0] EVR_UPSET_PHMGR_ADDR = 12'h0B0;
localparam [EVR_ADDR_W-1:0] EVR_UPSET_RPR_ADDR = 12'h0B4;
localparam [EVR_ADDR_W-1:0] EVR_SCRUB_REPAIRS_ADDR = 12'h0B8;
localparam [EVR_ADDR_W-1:0] EVR_VIOLATIONS_ADDR = 12'h0BC;
localparam [EVR_ADDR_W-1:0] EVR_REJECTIONS_ADDR = 12'h0C0;
localparam [EVR_ADDR_W-1:0] EVR_ROLLBACKS_ADDR = 12'h0C4;
localparam [EVR_ADDR_W-1:0] EVR_LOCKS_ADDR = 12'h0C8;
localparam [EVR_ADDR_W-1:0] EVR_LOG_BASE_ADDR = 12'hC00;
localparam integer EVR_LOG_ENTRIES = 16;
localparam integer EVR_LOG_STRIDE = 8;

// committed global set
localparam [EVR_ADDR_W-1:0] EVR_CFG_BASE_ADDR = 12'h100;
localparam [EVR_ADDR_W-1:0] EVR_CFG_LAST_ADDR = 12'h7FC;

localparam [EVR_ADDR_W-1:0] EVR_VID_ADDR = 12'h100;
localparam [31:0] EVR_VID_RESET = 32'd1500;
localparam [EVR_ADDR_W-1:0] EVR_DVID_SLEW_ADDR = 12'h104;
localparam [31:0] EVR_DVID_SLEW_RESET = 32'd62915;
localparam [EVR_ADDR_W-1:0] EVR_SS_SLEW_ADDR = 12'h108;
localparam [31:0] EVR_SS_SLEW_RESET = 32'd31457;
localparam [EVR_ADDR_W-1:0] EVR_SD_SLEW_ADDR = 12'h10C;
localparam [31:0] EVR_SD_SLEW_RESET = 32'd31457;
localparam [EVR_ADDR_W-1:0] EVR_LOADLINE_ADDR = 12'h110;
localparam [31:0] EVR_LOADLINE_RESET = 32'd0;
localparam [EVR_ADDR_W-1:0] EVR_PWM_PERIOD_ADDR = 12'h114;
localparam integer EVR_PWM_PERIOD_IND_LSB = 16;
localparam integer EVR_PWM_PERIOD_IND_W = 10;
localparam [31:0] EVR_PWM_PERIOD_RESET = {6'd0, 10'd100, 7'd0, 9'd416};
localparam [EVR_ADDR_W-1:0] EVR_PWM_MIN_ADDR = 12'h118;
localparam integer EVR_PWM_MIN_MIN_ON_LSB = 0;
localparam integer EVR_PWM_MIN_MIN_OFF_LSB = 8;
localparam [31:0] EVR_PWM_MIN_RESET = 32'h0000_0A0A;
localparam [EVR_ADDR_W-1:0] EVR_DUTY_LIMIT_ADDR = 12'h11C;
localparam integer EVR_DUTY_LIMIT_DMIN_LSB = 0;
localparam integer EVR_DUTY_LIMIT_DMAX_LSB = 16;
localparam [31:0] EVR_DUTY_LIMIT_RESET = {16'd51968, 16'd0};
localparam [EVR_ADDR_W-1:0] EVR_FF_ADDR = 12'h120;
localparam integer EVR_FF_VIN_NOM_LSB = 0;
localparam integer EVR_FF_EN_LSB = 16;
localparam [31:0] EVR_FF_RESET = 32'h0001_0258;
localparam [EVR_ADDR_W-1:0] EVR_OV_ADDR = 12'h124;
localparam integer EVR_OV_LIMIT_LSB = 0;
localparam integer EVR_OV_COUNT_LSB = 16;
localparam integer EVR_COUNT_W = 4;
localparam [31:0] EVR_OV_RESET = {12'd0, 4'd2, 4'd0, 12'd1800};
localparam [EVR_ADDR_W-1:0] EVR_OV_END_ADDR = 12'h128;
localparam [31:0] EVR_OV_END_RESET = 32'd200;
localparam [EVR_ADDR_W-1:0] EVR_UV_ADDR = 12'h12C;
localparam integer EVR_UV_LIMIT_LSB = 0;
localparam integer EVR_UV_COUNT_LSB = 16;
localparam [31:0] EVR_UV_RESET = {12'd0, 4'd2, 4'd0, 12'd1200};
localparam [EVR_ADDR_W-1:0] EVR_OCP_ADDR = 12'h130;
localparam integer EVR_OCP_LIMIT_LSB = 0;
localparam integer EVR_OCP_COUNT_LSB = 16;
localparam [31:0] EVR_OCP_RESET = {12'd0, 4'd2, 3'd0, 13'd3200};
localparam [EVR_ADDR_W-1:0] EVR_OCP_PHASE_ADDR = 12'h134;
localparam integer EVR_OCP_PHASE_LIMIT_LSB = 0;
localparam integer EVR_OCP_PHASE_COUNT_LSB = 16;
localparam integer EVR_OCP_PHASE_CBC_LSB = 20;
localparam [31:0] EVR_OCP_PHASE_RESET = {2'd0, 10'd360, 4'd3, 6'd0, 10'd440};
localparam [EVR_ADDR_W-1:0] EVR_OCP_NEG_ADDR = 12'h138;
localparam [31:0] EVR_OCP_NEG_RESET = 32'd200;
localparam [EVR_ADDR_W-1:0] EVR_OT_ADDR = 12'h13C;
localparam integer EVR_OT_LIMIT_LSB = 0;
localparam integer EVR_OT_WARN_LSB = 16;
localparam integer EVR_OT_COUNT_LSB = 28;
localparam [31:0] EVR_OT_RESET = {4'd2, 2'd0, 10'd620, 6'd0, 10'd660};
localparam [EVR_ADDR_W-1:0] EVR_UVLO_ADDR = 12'h140;
localparam integer EVR_UVLO_OFF_LSB = 0;
localparam integer EVR_UVLO_ON_LSB = 16;
localparam integer EVR_UVLO_COUNT_LSB = 28;
localparam [31:0] EVR_UVLO_RESET = {4'd2, 2'd0, 10'd450, 6'd0, 10'd400};
localparam [EVR_ADDR_W-1:0] EVR_PGOOD_ADDR = 12'h144;
localparam integer EVR_PGOOD_WINDOW_LSB = 0;
localparam integer EVR_PGOOD_WINDOW_W = 12;
localparam integer EVR_PGOOD_DELAY_LSB = 16;
localparam integer EVR_PGOOD_DELAY_W = 12;
localparam [31:0] EVR_PGOOD_RESET = {4'd0, 12'd104, 4'd0, 12'd60};
localparam [EVR_ADDR_W-1:0] EVR_ADC_CFG_ADDR = 12'h148;
localparam integer EVR_ADC_CFG_TIMEOUT_LSB = 0;
localparam integer EVR_ADC_CFG_TAG_LIMIT_LSB = 8;
localparam integer EVR_ADC_CFG_XCHK_TOL_LSB = 12;
localparam integer EVR_ADC_CFG_XCHK_TOL_W = 8;
localparam integer EVR_ADC_CFG_XCHK_COUNT_LSB = 24;
localparam [31:0] EVR_ADC_CFG_RESET = {4'd0, 4'd8, 4'd0, 8'd8, 4'd4, 3'd0, 5'd12};
localparam [EVR_ADDR_W-1:0] EVR_ADC_REPEAT_ADDR = 12'h14C;
localparam integer EVR_ADC_REPEAT_W = 16;
localparam [31:0] EVR_ADC_REPEAT_RESET = 32'd1024;
localparam [EVR_ADDR_W-1:0] EVR_FAULT_MODE_ADDR = 12'h150;
localparam [31:0] EVR_FAULT_MODE_RESET = 32'd0;
localparam [EVR_ADDR_W-1:0] EVR_HICCUP_ADDR = 12'h154;
localparam integer EVR_HICCUP_WAIT_LSB = 0;
localparam integer EVR_HICCUP_WAIT_W = 16;
localparam integer EVR_HICCUP_RETRIES_LSB = 16;
localparam [31:0] EVR_HICCUP_RESET = {12'd0, 4'd3, 16'd20833};
localparam [EVR_ADDR_W-1:0] EVR_INTEG_START_ADDR = 12'h158;
localparam [31:0] EVR_INTEG_START_RESET = 32'd0;
localparam [EVR_ADDR_W-1:0] EVR_PHASE_CFG_ADDR = 12'h15C;
localparam integer EVR_PHASE_CFG_INSTALLED_LSB = 0;
localparam integer EVR_PHASE_CFG_MANAGE_LSB = 8;
localparam integer EVR_PHASE_CFG_ROTATE_LSB = 9;
localparam integer EVR_PHASE_CFG_BALANCE_LSB = 10;
localparam integer EVR_PHASE_CFG_DIODE_LSB = 11;
localparam [31:0] EVR_PHASE_CFG_RESET = 32'h0000_04FF;
localparam [EVR_ADDR_W-1:0] EVR_PH_TIMING_ADDR = 12'h160;
localparam integer EVR_PH_TIMING_DWELL_LSB = 0;
localparam integer EVR_PH_TIMING_ROTATE_LSB = 16;
localparam [31:0] EVR_PH_TIMING_RESET = {16'd20833, 16'd2083};
localparam [EVR_ADDR_W-1:0] EVR_PH_FILTER_ADDR = 12'h164;
localparam [31:0] EVR_PH_FILTER_RESET = 32'd4;
localparam [EVR_ADDR_W-1:0] EVR_DVID_FAST_ADDR = 12'h168;
localparam [31:0] EVR_DVID_FAST_RESET = 32'd125829;
localparam [EVR_ADDR_W-1:0] EVR_BAL_ADDR = 12'h16C;
localparam integer EVR_BAL_LIMIT_LSB = 0;
localparam integer EVR_BAL_LIMIT_W = 6;
localparam integer EVR_BAL_GAIN_LSB = 8;
localparam integer EVR_BAL_IGAIN_LSB = 16;
localparam [31:0] EVR_BAL_RESET = {12'd0, 4'd10, 4'd0, 4'd8, 2'd0, 6'd61};
localparam [EVR_ADDR_W-1:0] EVR_DE_ADDR = 12'h170;
localparam [31:0] EVR_DE_RESET = 32'd0;
localparam [EVR_ADDR_W-1:0] EVR_TRE_APPLY_ADDR = 12'h174;
localparam integer EVR_TRE_APPLY_LEVEL_LSB = 0;
localparam integer EVR_TRE_APPLY_SLOPE_LSB = 16;
localparam integer EVR_TRE_APPLY_LAG_LSB = 9;
localparam [31:0] EVR_TRE_APPLY_RESET = {7'd0, 9'd24, 7'd16, 9'd20};
localparam [EVR_ADDR_W-1:0] EVR_TRE_RELEASE_ADDR = 12'h178;
localparam integer EVR_TRE_RELEASE_LEVEL_LSB = 0;
localparam integer EVR_TRE_RELEASE_SLOPE_LSB = 16;
localparam [31:0] EVR_TRE_RELEASE_RESET = {7'd0, 9'd24, 7'd0, 9'd40};
localparam [EVR_ADDR_W-1:0] EVR_TRE_EXIT_ADDR = 12'h17C;
localparam integer EVR_TRE_EXIT_APPLY_LSB = 0;
localparam integer EVR_TRE_EXIT_RELEASE_LSB = 16;
localparam [31:0] EVR_TRE_EXIT_RESET = {7'd0, 9'd8, 7'd0, 9'd8};
localparam [EVR_ADDR_W-1:0] EVR_TRE_TIME_ADDR = 12'h180;
localparam integer EVR_TRE_TIME_APPLY_LSB = 0;
localparam integer EVR_TRE_TIME_RELEASE_LSB = 16;
localparam [31:0] EVR_TRE_TIME_RESET = {4'd0, 12'd100, 4'd0, 12'd80};
localparam [EVR_ADDR_W-1:0] EVR_TRE_CFG_ADDR = 12'h184;
localparam integer EVR_TRE_CFG_BLANK_LSB = 0;
localparam integer EVR_TRE_CFG_EN_LSB = 16;
localparam integer EVR_TRE_CFG_GAIN_LSB = 24;
localparam [31:0] EVR_TRE_CFG_RESET = {8'd5, 12'd0, 12'd64};
localparam [EVR_ADDR_W-1:0] EVR_RPR_GUARD_ADDR = 12'h188;
localparam integer EVR_RPR_GUARD_GUARD_LSB = 0;
localparam integer EVR_RPR_GUARD_WIDTH_LSB = 16;
localparam [31:0] EVR_RPR_GUARD_RESET = {16'd3072, 16'd64};
localparam [EVR_ADDR_W-1:0] EVR_RPR_CFG_ADDR = 12'h18C;
localparam integer EVR_RPR_CFG_FINE_LSB = 0;
localparam integer EVR_RPR_CFG_REJECT_LSB = 8;
localparam integer EVR_RPR_CFG_RELOCK_LSB = 16;
localparam integer EVR_RPR_CFG_EN_LSB = 31;
localparam [31:0] EVR_RPR_CFG_RESET = {1'b1, 3'd0, 12'd1024, 8'd4, 8'd16};
localparam [EVR_ADDR_W-1:0] EVR_PH_THRESH_ADDR = 12'h190;
localparam integer EVR_PH_THRESH_ADD_LSB = 0;
localparam integer EVR_PH_THRESH_DROP_LSB = 16;

// coefficient banks, bank b serves b + 1 active phases, set 8 is the derated set
// reset words of each set in evr_bank_resets.vh
localparam integer EVR_BANKS = 8;
localparam integer EVR_BANK_SETS = 9;
localparam integer EVR_DERATED_SET = 8;
localparam [EVR_ADDR_W-1:0] EVR_BANK_BASE_ADDR = 12'h400;
localparam integer EVR_BANK_STRIDE = 64;
localparam integer EVR_BANK_WORDS = 9;
localparam integer EVR_BANK_KP_OFS = 0;
localparam integer EVR_BANK_KI_OFS = 4;
localparam integer EVR_BANK_KD_OFS = 8;
localparam integer EVR_BANK_ALPHA_OFS = 12;
localparam integer EVR_BANK_KAW_OFS = 16;
localparam integer EVR_BANK_IMAX_OFS = 20;
localparam integer EVR_BANK_IMIN_OFS = 24;
localparam integer EVR_BANK_UMAX_OFS = 28;
localparam integer EVR_BANK_UMIN_OFS = 32;

// shadow-channel coefficients derived at commit, read only
localparam [EVR_ADDR_W-1:0] EVR_SHADOW_COEF_ADDR = 12'h700;

// phase thresholds: word n - 1 holds the add and drop levels for n active phases
localparam integer EVR_PH_THRESH_WORDS = 8;
localparam integer EVR_PH_THRESH_ADD_STEP = 240;
localparam integer EVR_PH_THRESH_HYST = 80;

// field widths of the applied outputs
localparam integer EVR_HICCUP_COUNT_W = 4;
localparam integer EVR_HICCUP_RETRIES_W = 4;
localparam integer EVR_PH_TIMING_DWELL_W = 16;
localparam integer EVR_PH_TIMING_ROTATE_W = 16;
localparam integer EVR_TRE_TIME_APPLY_W = 12;
localparam integer EVR_TRE_TIME_RELEASE_W = 12;
localparam integer EVR_TRE_CFG_BLANK_W = 12;
localparam integer EVR_TRE_APPLY_LAG_W = 7;
localparam integer EVR_RPR_GUARD_GUARD_W = 16;
localparam integer EVR_RPR_GUARD_WIDTH_W = 16;
localparam integer EVR_RPR_CFG_FINE_W = 8;
localparam integer EVR_RPR_CFG_REJECT_W = 8;
localparam integer EVR_RPR_CFG_RELOCK_W = 12;
