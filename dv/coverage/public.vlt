`verilator_config

// the coverage build makes the bench's top module public with --public-depth 1 and, below it,
// only the registers and nets that the tests read or deposit into by hierarchical name
public_flat_rw -module "evr_tmr_copy" -var "q"
public_flat_rw -module "evr_tmr_reg" -var "mismatch_o"
public_flat_rw -module "evr_regs_copy" -var "q"
public_flat_rw -module "evr_regs_word" -var "shadow_q"
public_flat_rw -module "evr_regs_cfg" -var "applied_q"
public_flat_rw -module "evr_rpr_vote" -var "bound_lo"
public_flat_rw -module "evr_rpr_vote" -var "bound_up"
public_flat_rw -module "evr_rpr_chan" -var "integ"
public_flat_rw -module "evr_rpr_chan" -var "dstate"
public_flat_rw -module "evr_rpr_chan" -var "saterr"
public_flat_rw -module "evr_rpr_chan" -var "duty_o"
public_flat_rw -module "evr_rpr_chan" -var "err_s0"
public_flat_rw -module "evr_rpr_chan" -var "err_kd_s0"
public_flat_rw -module "evr_rpr_chan" -var "vin_s0"
public_flat_rw -module "evr_rpr_chan" -var "run_s0"
public_flat_rw -module "evr_rpr_chan" -var "hold_s0"
public_flat_rw -module "evr_rpr_chan" -var "err_vote_s2"
public_flat_rw -module "evr_rpr_step" -var "handback_s0"
public_flat_rw -module "evr_adc_if" -var "err_s0_q"
public_flat_rw -module "evr_adc_if" -var "vin_q"
public_flat_rw -module "evr_tlm_meter" -var "energy_q"
public_flat_rw -module "evr_tlm_counter" -var "count_q"
public_flat_rw -module "evr_regs_cfg" -var "single_q"
public_flat_rw -module "evr_dpwm" -var "bal_off_i"
public_flat_rw -module "evr_dpwm" -var "bal_end_i"
public_flat_rw -module "evr_dpwm" -var "tre_allon_i"
public_flat_rw -module "evr_dpwm" -var "tre_alloff_i"
public_flat_rw -module "evr_dpwm" -var "switch_i"
public_flat_rw -module "evr_pid" -var "*"
public_flat_rw -module "evr_pid_writer" -var "*"
public_flat_rw -module "evr_wguard" -var "*"
public_flat_rw -module "evr_pid_ff" -var "*"
public_flat_rw -module "evr_ff_factor" -var "*"
public_flat_rw -module "evr_pid_out" -var "*"
public_flat_rw -module "evr_pid_check" -var "*"
public_flat_rw -module "evr_regs_word" -var "parity_q"
public_flat_rw -module "evr_regs_scrub" -var "index_q"
public_flat_rw -module "evr_regs_cfg" -var "applied_set_q"
public_flat_rw -module "evr_phmgr_chk" -var "dwell_seen"
