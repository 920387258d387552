# ps and fF, as in the ASAP7 libraries
set clock_period 3000.0

# Budgets are shares of the period. A pin of evr_top keeps the budget of
# evr_top.sdc on the unit that owns it.
set pin_groups {
  input  0.15 {adc_err_valid_i}
  input  0.20 {psel penable pwrite paddr paddr_i}
  input  0.30 {pwdata adc_err_code_i adc_vout_code_i adc_vout_valid_i adc_vin_code_i adc_vin_valid_i
               adc_iph_code_i adc_iph_tag_i adc_iph_valid_i adc_temp_code_i adc_temp_valid_i}
  output 0.20 {prdata pready pslverr}
  output 0.30 {adc_err_start_o adc_vout_start_o adc_vin_start_o adc_iph_start_o adc_iph_sel_o
               adc_temp_start_o pwm_o pwm_en_o fine_o irq_o}
}

# A net between two units arrives at its share of the period. The receiving
# unit gets that share as its input delay and the driving unit the rest as
# its output delay, so the two add up to the period and the logic on both
# sides of the net shares one clock. A net that leaves its unit from a flop,
# directly or through the voter of a triplicated register, arrives at 20%:
# the driver keeps 600 ps for the clock-to-output delay, the voter and the
# wire, and the receiver gets the rest. Every other unit port that is not a
# pin arrives at half the period. The update strobe and the override flag are
# passed on combinationally into the configuration fault, the scrub repair
# and the hand-back, so they arrive early and those three late. The next-edge
# values of the kill, the phase faults and the installed bits are taken from
# the D side of their registers and end in a few gates before the fine-code
# flops of the PWM, so they arrive last.
set default_share 0.50
set net_groups {
  0.20 {
        cfg_*_o cfg_*_i adc_cause_o adc_err_s0_o adc_iph_o adc_iph_tag_o adc_iph_vld_o adc_itot_o adc_temp_o
        adc_temp_vld_o adc_upd_s0_o adc_vin_o adc_vin_vld_o adc_vout_o adc_vout_vld_o adc_warn_o bal_end_o
        bal_off_o phmgr_bank_o phmgr_count_o phmgr_dvid_up_o phmgr_mask_o phmgr_no_phase_o phmgr_offset_o
        phmgr_tmr_err_o pid_dstate_o pid_duty_s6_o pid_integ_o pid_vld_s6_o prot_discharge_o prot_enable_o
        prot_fault_evt_o prot_fault_o prot_hiccup_count_o prot_loop_run_o prot_pgood_o
        prot_phase_fault_evt_o prot_phase_fault_o prot_ramp_o prot_regulate_o prot_run_o prot_switch_o
        prot_tmr_err_o prot_uvlo_o prot_warn_o ref_dac_o ref_tmr_err_o ref_value_o regs_commit_o regs_en_o
        regs_fault_clr_o regs_phase_fault_clr_o regs_recompute_o regs_tlm_clear_o rpr_lock_evt_o
        rpr_reject_o rpr_rollback_err_o rpr_rollback_evt_o rpr_rollback_integ_o rpr_rollback_o rpr_stop_o
        rpr_tmr_err_o rpr_violation_o tre_apply_o tre_preset_o tre_warn_o
        adc_cause_i adc_err_i adc_iph_i adc_itot_i adc_temp_i adc_vin_i adc_vout_i adc_warn_i bal_end_i
        bal_off_i bank_count_i dac_code_i dac_i err_s0_i fault_clr_i fault_evt_i iph_i iph_tag_i iph_vld_i
        itot_i phase_count_i phase_fault_clr_i phase_fault_evt_i phase_fault_i phase_mask_i phase_offset_i
        phmgr_count_i phmgr_dvid_up_i phmgr_mask_i phmgr_no_phase_i phmgr_tmr_err_i pid_dstate_i pid_duty_i
        pid_duty_s6_i pid_integ_i pid_vld_i pid_vld_s6_i prot_discharge_i prot_enable_i prot_fault_i
        prot_hiccup_count_i prot_pgood_i prot_phase_fault_i prot_run_i prot_tmr_err_i prot_uvlo_i
        prot_warn_i ramp_i ref_dac_i ref_tmr_err_i ref_value_i regs_commit_i regs_recompute_i regulate_i
        rpr_lock_evt_i rpr_reject_i rpr_rollback_err_i rpr_rollback_evt_i rpr_rollback_i
        rpr_rollback_integ_i rpr_stop_i rpr_tmr_err_i rpr_violation_i run_i sw_en_i switch_i temp_i
        temp_vld_i tlm_clear_i tre_apply_i tre_preset_i tre_warn_i upd_s0_i vin_i vin_vld_i vout_i
        vout_vld_i
  }
  0.35 {adc_upd_o upd_i adc_upd_i tre_active_o tre_active_i}
  0.65 {regs_cfg_fault_o regs_cfg_fault_i regs_scrub_repair_o scrub_repair_i tre_handback_o tre_handback_i}
  0.80 {prot_kill_next_o prot_phase_fault_next_o regs_installed_next_o kill_next_i phase_fault_next_i
        installed_next_i}
}

set min_share 0.05

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# every port first at the default share
set_input_delay -clock clk -max [expr {$default_share * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {$min_share * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {(1.0 - $default_share) * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {$min_share * $clock_period}] [all_outputs]

# nets between units, the direction by the _i or _o of the port name
foreach {share names} $net_groups {
  foreach name $names {
    set ports [concat [get_ports -quiet $name] [get_ports -quiet "$name\[*\]"]]
    if {[llength $ports] == 0} {
      continue
    }
    if {[string match *_i $name]} {
      set_input_delay -clock clk -max [expr {$share * $clock_period}] $ports
    } else {
      set_output_delay -clock clk -max [expr {(1.0 - $share) * $clock_period}] $ports
    }
  }
}

# the reset inputs of a unit come from the flops of the reset synchronizers
# in evr_top, so they arrive at 20% like any other net from a flop
set reset_ports [get_ports -quiet {rst_n bus_rst_n}]
if {[llength $reset_ports] > 0} {
  set_input_delay -clock clk -max [expr {0.20 * $clock_period}] $reset_ports
}

# pins
foreach {direction share names} $pin_groups {
  foreach name $names {
    set ports [concat [get_ports -quiet $name] [get_ports -quiet "$name\[*\]"]]
    if {[llength $ports] == 0} {
      continue
    }
    if {$direction eq "input"} {
      set_input_delay -clock clk -max [expr {$share * $clock_period}] $ports
    } else {
      set_output_delay -clock clk -max [expr {$share * $clock_period}] $ports
    }
  }
}
