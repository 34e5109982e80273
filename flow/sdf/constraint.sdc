# sdf_top timing: one 80 MHz clock. The APB pins and sdf_out_ready are synchronous to clk and
# every output is a flop output read on clk: ports carry a maximum and a minimum delay.
current_design sdf_top
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]
# Maximum: 30 % of the period for the neighbour's clock-to-output and wiring (setup checks).
set io_delay_max [expr {0.3 * $clk_period}]
# Minimum input delay: the neighbours' shortest clock-to-output is not known here, and the
# modulator pins have no phase relation to clk, so 0 ns; hold at every input path is then
# checked and repaired with no credit from outside.
set in_delay_min 0.0
# Minimum output delay: minus the receiving flop's hold time, taken as 0.35 ns, above the
# largest hold constraint of the SG13G2 flops in the slow and fast Liberty files (0.31 ns).
set out_delay_min -0.35
# Hold repair needs nothing more: the flow's repair_timing (CTS and global route) repairs hold
# to config.mk's HOLD_SLACK_MARGIN (0.1 ns) at every constrained endpoint, the input paths, the
# outputs and the minimum path delays below included, after the ports are buffered at global
# placement.
# rst_n is asynchronous and released through sdf_rst_sync: its path to the synchronizer is
# not a functional timing path (the synchronizer exists for it).
set_false_path -from [get_ports rst_n]
set_input_delay  -max $io_delay_max  -clock clk [all_inputs -no_clocks]
set_input_delay  -min $in_delay_min  -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_delay_max  -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]
set_load 0.02 [all_outputs]
# sdf_mdat, sdf_mclk_in and sdf_sync_in have no phase relation to clk: each ends at the first
# flop of its two-flop synchronizer (sdf_sync, u_sync.sync_meta_q[16:0]), which absorbs a setup
# or hold miss there as metastability. sdf_sync_in keeps the port delays, which bring it to its
# first flop within one period.
# External mode (sigma-delta front end specification, 4.2) takes channel c's bit from the data
# first flop one edge before the edge at which the clock first flop sees the active level: right
# while the clock pin's path is not longer than the data pin's by more than the modulator's data
# hold time. Both paths of each channel are bounded from the pin: at most sync_path_max (slow
# corner; the flop's setup, clock uncertainty and clock latency counted as in a setup check) and
# at least sync_path_min (fast corner; hold, uncertainty and latency as in a hold check). The
# clock path (its flop's clock latency taken off, its setup added) then exceeds the data path
# (latency and hold taken off) by at most sync_path_max - sync_path_min less the uncertainty of
# both checks, 2.5 - 0 - 2 x 0.25 = 2.0 ns: the data hold time the specification assumes.
# The window leaves room for the hold repair of both paths and the spread of the slow and fast
# corners. Manchester mode (data pin alone) and internal mode (sample at a set delay after the
# block's own clock edge, the round trip covered by CLK.SDLY) pair no two pins and need no bound.
set sync_path_max 2.5
set sync_path_min 0.0
# OpenSTA counts a path delay from the start point's input delay: the bounds add it. A pattern
# that matches no flop, or more than one, stops the read (a bound on nothing checks nothing).
foreach {sync_port sync_lsb} {sdf_mdat 0 sdf_mclk_in 8} {
  for {set sync_c 0} {$sync_c < 8} {incr sync_c} {
    set sync_bit [expr {$sync_lsb + $sync_c}]
    set sync_d [get_pins -quiet "u_sync.sync_meta_q\[$sync_bit\]*/D"]
    if {[llength $sync_d] != 1} {
      error "constraint.sdc: [llength $sync_d] flops match u_sync.sync_meta_q\[$sync_bit\]\
          (first synchronizer flop of ${sync_port}\[$sync_c\]), not one"
    }
    set sync_pin [get_ports "${sync_port}\[$sync_c\]"]
    set_max_delay [expr {$io_delay_max + $sync_path_max}] -from $sync_pin -to $sync_d
    set_min_delay [expr {$in_delay_min + $sync_path_min}] -from $sync_pin -to $sync_d
  }
}
