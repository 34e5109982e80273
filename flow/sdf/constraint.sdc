# sdf_top timing: one 80 MHz clock. Every input and output carries 30 % of the period as
# external delay (the sigma-delta front end's neighbours register on both sides).
current_design sdf_top
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]
set io_delay [expr {0.3 * $clk_period}]
# rst_n is asynchronous and released through sdf_rst_sync: its path to the synchronizer is
# not a functional timing path (the synchronizer exists for it).
set_false_path -from [get_ports rst_n]
set_input_delay  $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]
# sdf_mdat, sdf_mclk_in and sdf_sync_in have no phase relation to clk: each ends at the first
# flop of its two-flop synchronizer (sdf_sync), which absorbs a setup or hold miss there as
# metastability. They keep the 30 % input delay of every port, so that their pins reach the
# first flop within one period and a channel's clock and data pins are timed alike.
set_input_delay  $io_delay -clock clk [get_ports {sdf_mdat[*] sdf_mclk_in[*] sdf_sync_in}]
set_load 0.02 [all_outputs]
