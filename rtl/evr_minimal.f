+incdir+rtl/include
rtl/evr_rst_sync.v
rtl/evr_sync2.v
rtl/evr_tmr_copy.v
rtl/evr_tmr_reg.v
rtl/evr_regs_copy.v
rtl/evr_regs_word.v
rtl/evr_regs_sig.v
rtl/evr_regs_scrub.v
rtl/evr_regs_cfg.v
rtl/evr_regs_decode.v
rtl/evr_regs_status.v
rtl/evr_regs_fields.v
rtl/evr_regs.v
rtl/evr_adc_if_track.v
rtl/evr_adc_if_repeat.v
rtl/evr_adc_if_xchk.v
rtl/evr_adc_if_frame.v
rtl/evr_adc_if_iph.v
rtl/evr_adc_if.v
rtl/evr_ref.v
rtl/evr_recip_rom.v
rtl/evr_wguard.v
rtl/evr_pid_writer.v
rtl/evr_ff_factor.v
rtl/evr_pid_ff.v
rtl/evr_pid_out.v
rtl/evr_pid_check.v
rtl/evr_pid.v
rtl/evr_bal.v
rtl/evr_phmgr_filter.v
rtl/evr_phmgr_offset.v
rtl/evr_phmgr.v
rtl/evr_prot_hiccup.v
rtl/evr_prot_seq.v
rtl/evr_prot.v
rtl/evr_dpwm_ch.v
rtl/evr_dpwm.v
rtl/evr_ram16.v
rtl/evr_tlm_meter.v
rtl/evr_tlm_log.v
rtl/evr_tlm_counter.v
rtl/evr_tlm.v
rtl/evr_top.v
