# Maceio-IPsec timing constraints

# Times in picoseconds, as the ASAP7 libraries give them
set clock_period 2353
set clock_port clk

# Clock-tree delay from the clock port to the registers of a block
set clock_insertion 60

# Clock uncertainty of setup and of hold
set setup_uncertainty 50
set hold_uncertainty 10

# Port budgets
set input_delay_max [expr {0.20 * $clock_period}]
set input_delay_min [expr {0.02 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min 0

# Engine clock, ideal with the expected tree delay until the clock tree is built
set clock_sources [get_ports -quiet $clock_port]
if {[llength $clock_sources] > 0} {
  create_clock -name clk -period $clock_period $clock_sources
  set_clock_latency $clock_insertion [get_clocks clk]
  set_clock_transition 20 [get_clocks clk]
}

# Port clock for the registers of the neighbouring units, which sit behind a clock tree as well.
# Its delay is a source latency, because the layout sets every clock propagated after the clock
# tree and an ideal latency on a virtual clock would then be dropped.
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks clk_ports]

# Clock uncertainty, smaller for hold because jitter does not enter a same-edge hold check
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# Data inputs and outputs
set data_inputs [delete_from_list [all_inputs] $clock_sources]
set_input_delay -max $input_delay_max -clock clk_ports $data_inputs
set_input_delay -min $input_delay_min -clock clk_ports $data_inputs
set_output_delay -max $output_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $output_delay_min -clock clk_ports [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
