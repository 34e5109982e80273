# bea_top timing: one 80 MHz clock. Every input except rst_n, the tap's observed AXI signals
# included, is synchronous to clk and every output is a flop output read on clk: ports carry a
# maximum and a minimum delay.
current_design bea_top
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]
# Maximum: 30 % of the period for the neighbour's clock-to-output and wiring (setup checks).
set io_delay_max [expr {0.3 * $clk_period}]
# Minimum input delay: the neighbours' shortest clock-to-output is not known here, so 0 ns; hold
# at every input path is then checked and repaired with no credit from outside.
set in_delay_min 0.0
# Minimum output delay: minus the receiving flop's hold time, taken as 0.35 ns, above the
# largest hold constraint of the SG13G2 flops in the slow and fast Liberty files (0.31 ns).
set out_delay_min -0.35
# Hold repair needs nothing more: config.mk runs the flow to synthesis only, and in a layout the
# flow's repair_timing (CTS and global route) repairs hold at every constrained endpoint, input
# paths and outputs included, after the ports are buffered at global placement.
# rst_n is asynchronous and released through bea_rst_sync: its path to the synchronizer is
# not a functional timing path (the synchronizer exists for it).
set_false_path -from [get_ports rst_n]
set_input_delay  -max $io_delay_max  -clock clk [all_inputs -no_clocks]
set_input_delay  -min $in_delay_min  -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_delay_max  -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]
set_load 0.02 [all_outputs]
