rtl/sva/evr_tmr_reg_chk.sv
rtl/sva/evr_prot_chk.sv
rtl/sva/evr_phmgr_chk.sv
rtl/sva/evr_adc_if_chk.sv
rtl/sva/evr_adc_if_track_chk.sv
rtl/sva/evr_ref_chk.sv
rtl/sva/evr_pid_chk.sv
rtl/sva/evr_rpr_chk.sv
rtl/sva/evr_rpr_chan_chk.sv
rtl/sva/evr_regs_chk.sv
rtl/sva/evr_regs_word_chk.sv
rtl/sva/evr_regs_cfg_chk.sv
rtl/sva/evr_regs_sig_chk.sv
rtl/sva/evr_regs_scrub_chk.sv
rtl/sva/evr_dpwm_chk.sv
rtl/sva/evr_dpwm_ch_chk.sv
rtl/sva/evr_bal_chk.sv
rtl/sva/evr_tre_chk.sv
rtl/sva/evr_tlm_chk.sv
rtl/sva/evr_tlm_meter_chk.sv
rtl/sva/evr_tlm_log_chk.sv
rtl/sva/evr_tlm_counter_chk.sv
