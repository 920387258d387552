# ps and fF, as in the ASAP7 libraries
set clock_period 3000.0

# port budgets
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

# The APB access phase is decoded combinationally from paddr, psel, penable and
# pwrite to prdata and pslverr. The bus and the block share the clock, so the
# bus side gets 20% each way and the read decode keeps 60% of the period.
set apb_input_max [expr {0.20 * $clock_period}]
set apb_output_max [expr {0.20 * $clock_period}]

# adc_err_valid_i is taken combinationally into the error tracker and from
# there into the edge-0 load enables of every unit. The converter interface
# must launch it from a flop next to the block, so it gets 15%.
set err_valid_max [expr {0.15 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set apb_inputs [get_ports {psel penable pwrite paddr[*]}]
set apb_outputs [get_ports {prdata[*] pready pslverr}]
set async_inputs [get_ports {rst_n presetn en_pin_i}]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# inputs
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_input_delay -clock clk -max $apb_input_max $apb_inputs
set_input_delay -clock clk -max $err_valid_max [get_ports adc_err_valid_i]

# outputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
set_output_delay -clock clk -max $apb_output_max $apb_outputs

# Both resets assert asynchronously and are released through synchronizers,
# and the enable pin is synchronized too, so none of them has a timed path from
# the port.
set_false_path -from $async_inputs

# The synchronized core reset reaches every clear and set pin through one net
# that stays unbuffered until placement. A timing run before placement sets
# UNBUFFERED_RESET=1 in its environment to leave recovery and removal untimed.
# Synthesis leaves that net to layout by itself and must not get the exception,
# because a constraint on every register also stops equal registers from being
# joined.
if {[info exists ::env(UNBUFFERED_RESET)] && $::env(UNBUFFERED_RESET) == 1} {
  set_false_path -to [all_registers -async_pins]
}
