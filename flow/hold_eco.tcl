# Post-route hold repair (POST_DETAIL_ROUTE_TCL of config.mk): hold at the SRAM macro inputs
# is judged on extracted parasitics of the routed design, repaired with delay buffers, and only
# the nets the repair touched are routed again (incremental global route, detailed route of
# those nets; the flow's antenna check follows).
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

proc usp_eco_place { inst } {
  return [concat [$inst getLocation] [$inst getOrient] [[$inst getMaster] getName]]
}

proc usp_eco_locations { block } {
  set where [dict create]
  foreach inst [$block getInsts] {
    dict set where [$inst getName] [usp_eco_place $inst]
  }
  return $where
}

# Nets (by name) whose wires may cross one of the given cells, found through 50 um bins.
proc usp_eco_nets_over { block cells } {
  set bin [expr { 50 * [$block getDbUnitsPerMicron] }]
  set pad [expr { 5 * [$block getDbUnitsPerMicron] }]
  set boxes [dict create]
  foreach inst $cells {
    set box [$inst getBBox]
    set rect [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    for { set bx [expr { [$box xMin] / $bin }] } { $bx <= [$box xMax] / $bin } { incr bx } {
      for { set by [expr { [$box yMin] / $bin }] } { $by <= [$box yMax] / $bin } { incr by } {
        dict lappend boxes "$bx,$by" $rect
      }
    }
  }
  set near [dict create]
  foreach net [$block getNets] {
    set wire [$net getWire]
    if { $wire == "NULL" } {
      continue
    }
    # the terminal box of the net, widened by 5 um for wires that leave it
    set rect [$net getTermBBox]
    set x0 [expr { [$rect xMin] - $pad }]
    set y0 [expr { [$rect yMin] - $pad }]
    set x1 [expr { [$rect xMax] + $pad }]
    set y1 [expr { [$rect yMax] + $pad }]
    set hit 0
    for { set bx [expr { $x0 / $bin }] } { !$hit && $bx <= $x1 / $bin } { incr bx } {
      for { set by [expr { $y0 / $bin }] } { !$hit && $by <= $y1 / $bin } { incr by } {
        if { ![dict exists $boxes "$bx,$by"] } {
          continue
        }
        foreach cell [dict get $boxes "$bx,$by"] {
          lassign $cell c0 d0 c1 d1
          if { $c0 <= $x1 && $x0 <= $c1 && $d0 <= $y1 && $y0 <= $d1 } {
            set hit 1
            break
          }
        }
      }
    }
    if { $hit } {
      dict set near [$net getName] 1
    }
  }
  return $near
}

set usp_eco_margin 0.1
if { [env_var_exists_and_non_empty USP_HOLD_ECO_MARGIN] } {
  set usp_eco_margin $::env(USP_HOLD_ECO_MARGIN)
}
set usp_eco_passes 2
set block [ord::get_db_block]
if { ![info exists all_args] } {
  set usp_eco_standalone 1
  # Standalone run: the detailed-route arguments of detail_route.tcl without the report step.
  set all_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt \
    -output_maze $::env(RESULTS_DIR)/maze.log -verbose 1]
}

if { ![info exists usp_eco_standalone] } {
  orfs_write_db $::env(RESULTS_DIR)/5_2_route_pre_eco.odb
}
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
  set cells_changed {}
  set new_cells 0
  set moved_cells 0
  foreach inst [$block getInsts] {
    set name [$inst getName]
    set here [usp_eco_place $inst]
    if { [dict exists $before $name] } {
      if { [dict get $before $name] == $here } {
        continue
      }
      incr moved_cells
    } else {
      incr new_cells
    }
    lappend cells_changed $inst
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if { $net != "NULL" && [$net getSigType] in {SIGNAL CLOCK} } {
        dict set touched [$net getName] $net
      }
    }
  }
  # The touched nets and the nets whose wires may cross a new or moved cell lose their wires
  # and keep their route guides; all other nets keep their wires and lose their guides, so
  # the router lays only the former (a full re-route would double the run time).
  set near [usp_eco_nets_over $block $cells_changed]
  set kept 0
  foreach net [$block getNets] {
    set name [$net getName]
    set wire [$net getWire]
    if { $wire == "NULL" } {
      continue
    }
    if { [dict exists $touched $name] || [dict exists $near $name] } {
      odb::dbWire_destroy $wire
    } else {
      $net clearGuides
      incr kept
    }
  }
  puts "hold_eco: pass $pass, $new_cells new cells, $moved_cells moved or resized,\
    [dict size $touched] nets to route again, [dict size $near] over changed cells,\
    $kept kept as routed"
  if { [dict size $touched] == 0 } {
    break
  }
  # at most 30 router iterations for the touched nets; a violation left is reported
  set eco_args $all_args
  set end_iter [lsearch -exact $eco_args -droute_end_iter]
  if { $end_iter >= 0 } {
    set eco_args [lreplace $eco_args $end_iter [expr { $end_iter + 1 }]]
  }
  detailed_route {*}$eco_args -droute_end_iter 30
  estimate_parasitics -global_routing
  usp_eco_extract eco_$pass
  puts [format "hold_eco: after pass %d, worst hold %.3f ns, worst setup %.3f ns" \
    $pass [usp_eco_worst min] [usp_eco_worst max]]
}
