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
# sides of the net shares one clock. Every unit port that is neither a pin
# nor listed here arrives at half the period. Nets that a unit passes on
# combinationally arrive early on the way in and late on the way out: the
# update strobe into the configuration fault, the scrub repair and the
# hand-back, the override flag into the same two, the presented mask into
# the low-side enables, VID into the at-target flag, and the commit flag
# into the lock.
set default_share 0.50
set net_groups {
  0.35 {adc_upd_o upd_i adc_upd_i tre_active_o tre_active_i phmgr_mask_o phase_mask_i phmgr_mask_i
        cfg_vid_o cfg_vid_i regs_commit_o regs_commit_i}
  0.65 {regs_cfg_fault_o regs_cfg_fault_i regs_scrub_repair_o scrub_repair_i tre_handback_o tre_handback_i
        prot_lowside_o lowside_i ref_at_target_o ref_at_target_i rpr_lock_o rpr_lock_i}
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
