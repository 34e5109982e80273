# Hold margin at the SRAM macro inputs only (POST_GLOBAL_ROUTE_TCL of config.mk): the
# global-route estimate of hold at these inputs is more optimistic than the extracted figure
# after detailed route, so their checks are repaired to a larger margin before detailed route,
# which then routes the delay cells in its one pass. All other endpoints keep the flow's margin.
# Sourced inside the flow's global_route.tcl, after its own repair and antenna steps.

# Extra hold margin (ns) at the macros' clock pins; the flow's HOLD_SLACK_MARGIN comes on top.
set usp_hm_extra 0.4
if { [env_var_exists_and_non_empty USP_MACRO_HOLD_MARGIN] } {
  set usp_hm_extra $::env(USP_MACRO_HOLD_MARGIN)
}
set usp_hm_margin 0.0
if { [env_var_exists_and_non_empty HOLD_SLACK_MARGIN] } {
  set usp_hm_margin $::env(HOLD_SLACK_MARGIN)
}
# Clock uncertainty of the constraint file: a pin's own uncertainty replaces the clock's in
# the checks captured at that pin, so the pin value is the clock's plus the extra margin.
set usp_hm_clock_unc 0.25

proc usp_hm_macro_clock_pins { } {
  set pins {}
  set macros 0
  foreach inst [[ord::get_db_block] getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }
    incr macros
    set pin [get_pins -quiet "[$inst getName]/A_CLK"]
    if { [llength $pin] != 1 } {
      error "hold_macro: macro [$inst getName] has no clock pin A_CLK"
    }
    lappend pins $pin
  }
  if { $macros == 0 } {
    error "hold_macro: no macro in the design"
  }
  return $pins
}

# Worst hold slack (ns) over all corners of the checks captured at the given clock pins:
# the data pins of the macros are found through their timing arcs from A_CLK.
proc usp_hm_worst_macro_hold { } {
  set worst 1e30
  set count 0
  foreach inst [[ord::get_db_block] getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }
    foreach pin [get_pins -quiet "[$inst getName]/*"] {
      if { [get_property $pin direction] != "input" } {
        continue
      }
      set slack [get_property $pin slack_min]
      if { $slack == "INF" || $slack > 1e29 } {
        continue
      }
      incr count
      if { $slack < $worst } {
        set worst $slack
      }
    }
  }
  if { $count == 0 } {
    error "hold_macro: no constrained macro input"
  }
  return [list $worst $count]
}

proc usp_hm_report { tag } {
  lassign [usp_hm_worst_macro_hold] macro_worst macro_count
  puts [format "hold_macro: %s, worst hold at %d macro inputs %.3f ns, worst hold %.3f ns,\
    worst setup %.3f ns" $tag $macro_count $macro_worst \
    [expr { [sta::worst_slack_cmd min] * 1e9 }] [expr { [sta::worst_slack_cmd max] * 1e9 }]]
}

set usp_hm_pins [usp_hm_macro_clock_pins]
estimate_parasitics -global_routing
usp_hm_report "before macro repair, true checks"
set_clock_uncertainty -hold [expr { $usp_hm_clock_unc + $usp_hm_extra }] $usp_hm_pins
usp_hm_report [format "before macro repair, with %.2f ns extra at the macros" $usp_hm_extra]

global_route -start_incremental
log_cmd repair_timing -hold -hold_margin $usp_hm_margin -max_buffer_percent 40 -verbose
# legalize the delay cells, then route the nets they changed
log_cmd detailed_placement
check_placement -verbose
log_cmd global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_hold_macro.rpt
estimate_parasitics -global_routing
usp_hm_report [format "after macro repair, with %.2f ns extra at the macros" $usp_hm_extra]

# The margin is for the repair only: later steps and the sign-off figures use the true checks.
unset_clock_uncertainty -hold $usp_hm_pins
usp_hm_report "after macro repair, true checks"
