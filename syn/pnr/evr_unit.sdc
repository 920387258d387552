# ps and fF, as in the ASAP7 libraries
set clock_period 3000.0

# port budgets, as in evr_top.sdc
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]
set apb_input_max [expr {0.20 * $clock_period}]
set apb_output_max [expr {0.20 * $clock_period}]
set err_valid_max [expr {0.15 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# inputs
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs

# outputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The bus ports and the error strobe keep the tighter budgets of the top, on
# the unit that owns them. Other units lack these ports, so each group is
# looked up by name first.
set apb_inputs [get_ports -quiet {psel penable pwrite paddr[*]}]
set apb_outputs [get_ports -quiet {prdata[*] pready pslverr}]
set err_valid [get_ports -quiet adc_err_valid_i]
if {[llength $apb_inputs] > 0} {
  set_input_delay -clock clk -max $apb_input_max $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -clock clk -max $apb_output_max $apb_outputs
}
if {[llength $err_valid] > 0} {
  set_input_delay -clock clk -max $err_valid_max $err_valid
}
