# Post-route hold repair (POST_DETAIL_ROUTE_TCL of config.mk): hold at the SRAM macro inputs
# is judged on extracted parasitics of the routed design, repaired with delay buffers, and only
# the nets the repair touched are routed again (incremental global route, detailed route).
# Sourced inside the flow's detail_route.tcl; also runs alone on 5_2_route_pre_eco.odb.

proc usp_eco_extract { tag } {
  # Extracted RC for every routed net; nets the resizer changes are estimated by global route.
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(RESULTS_DIR)/5_2_route_$tag.spef
  write_spef $spef
  read_spef $spef
}

proc usp_eco_worst { min_max } {
  # Worst slack over all corners (ns); a design with no constrained path is an error.
  set slack [sta::worst_slack_cmd $min_max]
  if { $slack > 1e29 } {
    error "hold_eco: no constrained $min_max path"
  }
  return [expr { $slack * 1e9 }]
}

proc usp_eco_locations { block } {
  set where [dict create]
  foreach inst [$block getInsts] {
    dict set where [$inst getName] [concat [$inst getLocation] [$inst getOrient]]
  }
  return $where
}

set usp_eco_margin 0.1
if { [env_var_exists_and_non_empty USP_HOLD_ECO_MARGIN] } {
  set usp_eco_margin $::env(USP_HOLD_ECO_MARGIN)
}
set usp_eco_passes 2
set block [ord::get_db_block]
if { ![info exists all_args] } {
  # Standalone run: the detailed-route arguments of detail_route.tcl without the report step.
  set all_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt \
    -output_maze $::env(RESULTS_DIR)/maze.log -verbose 1]
}

orfs_write_db $::env(RESULTS_DIR)/5_2_route_pre_eco.odb
set_propagated_clock [all_clocks]
estimate_parasitics -global_routing
usp_eco_extract pre_eco
puts [format "hold_eco: before repair, worst hold %.3f ns, worst setup %.3f ns" \
  [usp_eco_worst min] [usp_eco_worst max]]

# The first pass repairs to the margin; a further pass only runs on a violation left after
# re-route and extraction (each pass routes the design again).
for { set pass 1 } { $pass <= $usp_eco_passes } { incr pass } {
  set worst_hold [usp_eco_worst min]
  if { $worst_hold >= $usp_eco_margin || ($pass > 1 && $worst_hold >= 0) } {
    break
  }
  set before [usp_eco_locations $block]
  global_route -start_incremental
  repair_timing -hold -hold_margin $usp_eco_margin -verbose
  # legalize the new buffers and move as few placed cells as possible
  detailed_placement -incremental
  check_placement -verbose
  global_route -end_incremental \
    -congestion_report_file $::env(REPORTS_DIR)/congestion_hold_eco_$pass.rpt

  # Nets of new or moved cells lose their detailed wires; the router lays them again.
  set touched [dict create]
  set new_cells 0
  set moved_cells 0
  foreach inst [$block getInsts] {
    set name [$inst getName]
    set here [concat [$inst getLocation] [$inst getOrient]]
    if { [dict exists $before $name] } {
      if { [dict get $before $name] == $here } {
        continue
      }
      incr moved_cells
    } else {
      incr new_cells
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if { $net != "NULL" && [$net getSigType] == "SIGNAL" } {
        dict set touched [$net getName] $net
      }
    }
  }
  dict for {name net} $touched {
    set wire [$net getWire]
    if { $wire != "NULL" } {
      odb::dbWire_destroy $wire
    }
  }
  puts "hold_eco: pass $pass, $new_cells new cells, $moved_cells moved, [dict size $touched]\
    nets to route again"
  if { [dict size $touched] == 0 } {
    break
  }
  detailed_route {*}$all_args
  if { [repair_antennas] } {
    detailed_route {*}$all_args
  }
  estimate_parasitics -global_routing
  usp_eco_extract eco_$pass
  puts [format "hold_eco: after pass %d, worst hold %.3f ns, worst setup %.3f ns" \
    $pass [usp_eco_worst min] [usp_eco_worst max]]
}
