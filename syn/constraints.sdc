# ============================================================================
# constraints.sdc : one 2.5 ns clock, delays on every port
# ============================================================================

set clk_period  2500
set clk_io_pct  0.2
set clk_port    [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port

# Port delays
set io_delay [expr {$clk_period * $clk_io_pct}]
set_input_delay  $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]
