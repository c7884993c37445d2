# Core clock constraints (ASAP7 time unit is ps)
set clk_period 2500
set clock_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clock_port
set_clock_uncertainty 50 [get_clocks core_clock]

# Port delays
set inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -max [expr {0.4 * $clk_period}] -clock core_clock $inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock core_clock $inputs
set_output_delay -max [expr {0.4 * $clk_period}] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]

# Test mode is static in operation and only opens the clock gates for scan
set test_mode [get_ports -quiet i_test_mode]
if {[llength $test_mode] > 0} {
  set_false_path -from $test_mode
}
