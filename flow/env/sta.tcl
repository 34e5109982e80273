# Pre-placement timing of the synthesized env_top at the slow corner (1.08 V, 125 C): data
# pins only, since the reset tree is not buffered before placement. Env: NETLIST, LIBERTY.
read_liberty $::env(LIBERTY)
read_verilog $::env(NETLIST)
link_design env_top
read_sdc [file join [file dirname [info script]] constraint.sdc]
# register D pins (the asynchronous reset pins are left out) and the output ports
set endpoints [all_outputs]
foreach pin [all_registers -data_pins] {
  if {[get_property $pin lib_pin_name] ne "RESET_B"} {
    lappend endpoints $pin
  }
}
puts "== worst setup path (slow corner, data pins)"
report_checks -path_delay max -to $endpoints -format full -digits 3
puts "== worst hold path (slow corner, data pins)"
report_checks -path_delay min -to $endpoints -format full -digits 3
puts "== endpoints with negative setup slack (at most 20)"
report_checks -path_delay max -to $endpoints -slack_max 0 -group_path_count 20 \
    -endpoint_path_count 1 -format end
set worst ""
foreach path [find_timing_paths -path_delay max -to $endpoints] {
  set slack [get_property $path slack]
  if {$worst eq "" || $slack < $worst} {
    set worst $slack
  }
}
if {$worst eq ""} {
  error "env-sta: no timing path to a data pin"
}
puts [format "env-sta: worst setup slack %.3f ns (slow corner, data pins)" $worst]
if {$worst < 0} {
  error "env-sta: negative setup slack"
}
