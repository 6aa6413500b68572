# =============================================================================
# pk_plx.sdc : plot extractor clock and port constraints, 80 MHz
# =============================================================================

set clk_period      12.5
set in_delay_max    3.0
set in_delay_min    0.3
set out_delay_max   3.0
set out_delay_min   0.3

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# ports
set clk_port    [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay  -max $in_delay_max  -clock clk $data_inputs
set_input_delay  -min $in_delay_min  -clock clk $data_inputs
set_output_delay -max $out_delay_max -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]

# reset synchronizer
# The block's rst_n is asynchronous and is sampled by the first stage of the
# synchronizer, so only the path into that stage is false. In a unit laid out
# alone, rst_n is the synchronized reset and is timed like any other input,
# recovery and removal included.
set rst_sync_first [get_cells -quiet {u_rst_sync.rst_sync_q[0]*}]
if {[llength $rst_sync_first] > 0} {
    set_false_path -from [get_ports rst_n] -to $rst_sync_first
}
