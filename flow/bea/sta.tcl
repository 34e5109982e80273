# Pre-placement timing of the synthesized bea_top, ideal clocks: setup at the slow corner
# (1.08 V, 125 C) and hold of the port paths at the fast corner (1.32 V, -40 C); data pins
# only, since the reset tree is not buffered before placement. Env: NETLIST, LIBERTY (slow),
# LIBERTY_FAST.
define_corners slow fast
read_liberty -corner slow $::env(LIBERTY)
read_liberty -corner fast $::env(LIBERTY_FAST)
read_verilog $::env(NETLIST)
link_design bea_top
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
  error "bea-sta: no timing path to a data pin"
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
    error "bea-sta: no hold path $what"
  }
  lappend hold_worst $what [get_property [lindex $paths 0] slack]
}
puts [format "bea-sta: worst setup slack %.3f ns (slow corner, data pins)" $worst]
foreach {what slack} $hold_worst {
  puts [format "bea-sta: worst hold slack %s %.3f ns (fast corner, ideal clocks, before %s)" \
      $what $slack placement]
}
if {$worst < 0} {
  error "bea-sta: negative setup slack"
}
