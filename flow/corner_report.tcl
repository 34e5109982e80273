# Sign-off figures per corner after the final report (POST_FINAL_REPORT_TCL of config.mk),
# on the extracted parasitics the final report read: worst setup and hold slack per corner, the
# same for paths from the inputs and to the outputs, unrouted signal nets, cells and area.
# flow/report_pnr.py reads it.
set usp_rpt $::env(REPORTS_DIR)/6_usp_signoff.rpt
set usp_out [open $usp_rpt w]

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  if { $scene == "NULL" } {
    error "corner_report: no scene $corner"
  }
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    if { $slack > 1e29 } {
      error "corner_report: no constrained $check path at corner $corner"
    }
    puts $usp_out [format "slack %s %s %.3f" $corner $check [expr { $slack * 1e9 }]]
  }
  # Port paths apart (their minimum delays of the SDC): inputs to flops and macros, and flops
  # to outputs; rst_n is a false path and has none.
  set usp_inputs [all_inputs -no_clocks]
  foreach {ports dir} [list $usp_inputs from [all_outputs] to] {
    foreach {check min_max} {setup max hold min} {
      set paths [find_timing_paths -$dir $ports -path_delay $min_max -scenes $scene \
        -group_path_count 1 -sort_by_slack]
      if { [llength $paths] == 0 } {
        error "corner_report: no $check path $dir the ports at corner $corner"
      }
      # a path's slack property is in the SDC's unit (ns)
      set slack [get_property [lindex $paths 0] slack]
      puts $usp_out [format "slack %s %s_%s %.3f" $corner [expr { $dir == "from" ? "in" : "out" }] \
        $check $slack]
    }
  }
}

# Every input and output port carries an external delay (check_setup is 1 when none lacks one).
if { [check_setup -no_input_delay -no_output_delay] } {
  puts $usp_out "port_delays complete"
} else {
  puts $usp_out "port_delays missing"
}

set block [ord::get_db_block]
set unrouted 0
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach net [$block getNets] {
  if { [$net getSigType] != "SIGNAL" && [$net getSigType] != "CLOCK" } {
    continue
  }
  if { [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  # physical-only cells (fill, well taps, end caps) are not counted
  set type [$master getType]
  if { [$master isFiller] || $type == "CORE_SPACER" || $type == "CORE_WELLTAP" ||
    [string match "ENDCAP*" $type] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set die [$block getDieArea]
puts $usp_out "unrouted $unrouted"
puts $usp_out "cells $cells"
puts $usp_out "macros $macros"
puts $usp_out [format "area %.0f" $area]
puts $usp_out [format "die %.1f %.1f" [expr { double([$die dx]) / $dbu }] \
  [expr { double([$die dy]) / $dbu }]]
puts $usp_out "end"
close $usp_out
puts "corner_report: wrote $usp_rpt"
