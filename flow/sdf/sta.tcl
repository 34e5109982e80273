# Pre-placement timing of the synthesized sdf_top, ideal clocks: setup at the slow corner
# (1.08 V, 125 C) and hold of the port paths at the fast corner (1.32 V, -40 C); data pins
# only, since the reset tree is not buffered before placement. Env: NETLIST, LIBERTY (slow),
# LIBERTY_FAST.
define_corners slow fast
read_liberty -corner slow $::env(LIBERTY)
read_liberty -corner fast $::env(LIBERTY_FAST)
read_verilog $::env(NETLIST)
link_design sdf_top
read_sdc [file join [file dirname [info script]] constraint.sdc]
# register D pins (the asynchronous reset pins are left out) and the output ports
set endpoints [all_outputs]
foreach pin [all_registers -data_pins] {
  if {[get_property $pin lib_pin_name] ne "RESET_B"} {
    lappend endpoints $pin
  }
}
puts "== worst setup path (slow corner, data pins)"
report_checks -path_delay max -to $endpoints -scenes slow -format full -digits 3
puts "== worst hold path (slow corner, data pins)"
report_checks -path_delay min -to $endpoints -scenes slow -format full -digits 3
puts "== endpoints with negative setup slack (at most 20)"
report_checks -path_delay max -to $endpoints -scenes slow -slack_max 0 -group_path_count 20 \
    -endpoint_path_count 1 -format end
set worst ""
foreach path [find_timing_paths -path_delay max -to $endpoints -scenes slow] {
  set slack [get_property $path slack]
  if {$worst eq "" || $slack < $worst} {
    set worst $slack
  }
}
if {$worst eq ""} {
  error "sdf-sta: no timing path to a data pin"
}
# Hold of the port paths with their minimum delays, at the fast corner. Before placement there
# is no wire, clock tree or hold buffer: a miss here is expected and is repaired in layout.
set hold_worst {}
foreach {dir ports what} [list from [all_inputs -no_clocks] "from the inputs" \
    to [all_outputs] "to the outputs"] {
  puts "== worst hold path $what (fast corner, ideal clocks)"
  report_checks -path_delay min -$dir $ports -scenes fast -format full -digits 3
  set paths [find_timing_paths -path_delay min -$dir $ports -scenes fast -sort_by_slack]
  if {[llength $paths] == 0} {
    error "sdf-sta: no hold path $what"
  }
  lappend hold_worst $what [get_property [lindex $paths 0] slack]
}
# Skew bound of external mode (constraint.sdc): for each channel the paths of sdf_mclk_in[c] and
# sdf_mdat[c] to their first synchronizer flops, latest at the slow corner and earliest at the
# fast corner; delay from the pin (the input delay taken off) and the slack of the bound.
proc sdf_pin_path {port pin min_max scene} {
  set paths [find_timing_paths -path_delay $min_max -from [get_ports $port] -to $pin \
      -scenes $scene]
  if {[llength $paths] != 1} {
    error "sdf-sta: no $min_max path from $port to its first synchronizer flop"
  }
  set path [lindex $paths 0]
  set points [get_property $path points]
  set delay [expr {[get_property [lindex $points end] arrival] \
      - [get_property [lindex $points 0] arrival]}]
  return [list $delay [get_property $path slack]]
}
puts "== skew bound, channel 0: clock path at its maximum (slow corner)"
report_checks -path_delay max -from [get_ports {sdf_mclk_in[0]}] -scenes slow -format full \
    -digits 3
puts "== skew bound, channel 0: data path at its minimum (fast corner)"
report_checks -path_delay min -from [get_ports {sdf_mdat[0]}] -scenes fast -format full -digits 3
puts "== skew bound paths, pin to first synchronizer flop (ns; max slow corner, min fast corner)"
set skew_worst {max "" min ""}
foreach {port lsb} {sdf_mclk_in 8 sdf_mdat 0} {
  for {set c 0} {$c < 8} {incr c} {
    set pin [get_pins -quiet "u_sync.sync_meta_q\[[expr {$lsb + $c}]\]*/D"]
    if {[llength $pin] != 1} {
      error "sdf-sta: no single first synchronizer flop for ${port}\[$c\]"
    }
    set line [format "%-14s" "${port}\[$c\]"]
    foreach {min_max scene} {max slow min fast} {
      lassign [sdf_pin_path "${port}\[$c\]" $pin $min_max $scene] delay slack
      append line [format "  %s %6.3f slack %6.3f" $min_max $delay $slack]
      set w [dict get $skew_worst $min_max]
      if {$w eq "" || $slack < $w} {
        dict set skew_worst $min_max $slack
      }
    }
    puts $line
  }
}
puts [format "sdf-sta: worst setup slack %.3f ns (slow corner, data pins)" $worst]
foreach {what slack} $hold_worst {
  puts [format "sdf-sta: worst hold slack %s %.3f ns (fast corner, ideal clocks, before %s)" \
      $what $slack placement]
}
puts [format "sdf-sta: worst skew bound slack %.3f ns max (slow), %.3f ns min (fast corner, %s)" \
    [dict get $skew_worst max] [dict get $skew_worst min] "ideal clocks, before placement"]
if {$worst < 0} {
  error "sdf-sta: negative setup slack"
}
