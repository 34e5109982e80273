# Hold at the SRAM macro inputs at one stage of a make pnr run, for comparing the estimate of
# each stage with the extracted figure after detailed route: per macro and corner the worst
# hold paths with their launch and capture clock trees expanded and net capacitances, the
# worst hold slack at each input, and the capacitance of the macros' clock nets (their
# global-route length in the log). Runs through the flow's run target in the run folder,
# with USP_GAP_STAGE set to cts (placement estimate), grt (global-route estimate) or route
# (the final design with the parasitics the flow's final report extracted):
#   make -C build/pnr -f $FLOW_HOME/Makefile DESIGN_CONFIG=<repo>/flow/config.mk
#     REPO_ROOT=<repo> WORK_HOME=<repo>/build/pnr RUN_SCRIPT=<repo>/flow/hold_gap.tcl
#     RUN_LOG_NAME_STEM=hold_gap_<stage> USP_GAP_STAGE=<stage> run
source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(USP_GAP_STAGE)
switch $stage {
  cts { load_design 4_cts.odb 4_cts.sdc }
  grt { load_design 5_1_grt.odb 5_1_grt.sdc }
  route { load_design 6_final.odb 6_final.sdc }
  default { error "hold_gap: USP_GAP_STAGE must be cts, grt or route" }
}
set_propagated_clock [all_clocks]
switch $stage {
  cts { estimate_parasitics -placement }
  grt { estimate_parasitics -global_routing }
  route { read_spef $::env(RESULTS_DIR)/6_final.spef }
}

set rpt $::env(REPORTS_DIR)/hold_gap_$stage.rpt
proc usp_gap_line { rpt text } {
  set out [open $rpt a]
  puts $out $text
  close $out
}
file delete -force $rpt
set block [ord::get_db_block]
set macro_nets [dict create]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  set inputs {}
  foreach pin [get_pins -quiet "$name/*"] {
    if { [get_property $pin direction] == "input" } {
      lappend inputs $pin
    }
  }
  foreach corner $::env(CORNERS) {
    usp_gap_line $rpt "=== macro $name corner $corner stage $stage"
    report_checks -path_delay min -to $inputs -corner $corner \
      -format full_clock_expanded -fields {capacitance slew fanout} -digits 3 \
      -group_path_count 3 -endpoint_path_count 1 >> $rpt
  }
  dict set macro_nets [[[$inst findITerm A_CLK] getNet] getName] 1
  # worst hold slack over the corners at every constrained input, for comparing stages pin
  # by pin
  foreach pin $inputs {
    set slack [get_property $pin slack_min]
    if { $slack != "INF" && $slack < 1e29 } {
      usp_gap_line $rpt [format "pin %s hold %.3f" [get_full_name $pin] $slack]
    }
  }
}
# the nets that reach the macros' clock pins: capacitance and wire length of this stage
usp_gap_line $rpt "=== clock nets at the macros"
foreach net_name [dict keys $macro_nets] {
  report_net -digits 4 $net_name >> $rpt
  if { $stage == "grt" } {
    report_wire_length -net $net_name -global_route
  }
}
usp_gap_line $rpt "end"
puts "hold_gap: wrote $rpt"
