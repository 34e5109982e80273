# env_top timing: one 80 MHz clock. Inputs and outputs carry 30 % of the period as external
# delay; every input is synchronous to clk except rst_n.
current_design env_top
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]
set io_delay [expr {0.3 * $clk_period}]
# rst_n is asynchronous and released through env_rst_sync: its path to the synchronizer is
# not a functional timing path (the synchronizer exists for it).
set_false_path -from [get_ports rst_n]
set_input_delay  $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]
set_load 0.02 [all_outputs]
