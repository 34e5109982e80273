# usp_top timing: one 80 MHz clock for the datapath and the AXI master.
# Neighbours register on both sides, on the same clock: ports carry a maximum and a minimum delay.
current_design usp_top
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]
# Maximum: 30 % of the period for the neighbour's clock-to-output and wiring (setup checks).
set io_delay_max [expr {0.3 * $clk_period}]
# Minimum input delay: the neighbour's shortest clock-to-output is not known here, so 0 ns;
# hold at every input path is then checked and repaired with no credit from outside.
set in_delay_min 0.0
# Minimum output delay: minus the receiving flop's hold time, taken as 0.35 ns, above the
# largest hold constraint of the SG13G2 flops in the slow and fast Liberty files (0.31 ns).
set out_delay_min -0.35
# rst_n is asynchronous and released through usp_rst_sync: its path to the synchronizer is
# not a functional timing path (the synchronizer exists for it).
set_false_path -from [get_ports rst_n]
set_input_delay  -max $io_delay_max  -clock clk [all_inputs -no_clocks]
set_input_delay  -min $in_delay_min  -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_delay_max  -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]
set_load 0.02 [all_outputs]
