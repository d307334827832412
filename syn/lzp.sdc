# =============================================================================
# lzp.sdc : clock and port constraints, 384 MHz
# =============================================================================

set clk_period     2604
set port_max_share 0.30
set port_min_delay 20

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -clock clk -max [expr {$port_max_share * $clk_period}] $data_inputs
set_input_delay  -clock clk -min $port_min_delay                          $data_inputs
set_output_delay -clock clk -max [expr {$port_max_share * $clk_period}] [all_outputs]
set_output_delay -clock clk -min $port_min_delay                          [all_outputs]

# The reset is asserted asynchronously and released synchronously by the
# integrator, and its tree is only built in layout, so before placement its
# recovery and removal are left out.
set_false_path -from [get_ports rst_ni]
