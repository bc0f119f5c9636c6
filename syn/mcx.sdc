# Maceio-IPsec timing constraints

# Times in picoseconds, as the ASAP7 libraries give them
set clock_period 2353
set clock_port clk

# Port budgets
set input_delay_max [expr {0.20 * $clock_period}]
set input_delay_min [expr {0.02 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min 0

# Single engine clock, virtual on a block without registers
set clock_sources [get_ports -quiet $clock_port]
if {[llength $clock_sources] > 0} {
  create_clock -name clk -period $clock_period $clock_sources
} else {
  create_clock -name clk -period $clock_period
}
set_clock_uncertainty 50 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

# Data inputs and outputs
set data_inputs [delete_from_list [all_inputs] $clock_sources]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
