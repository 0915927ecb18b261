# Checks a routed design of make pnr (syn/run_pnr.sh), run in the OpenROAD flow's environment
# (make -f $FLOW_HOME/Makefile ... run RUN_SCRIPT=<this file>): loads the final database and
# constraints with the flow's corners (CORNERS = WC BC) and the extracted parasitics, then
# prints, with the design name ITA_NAME:
#   pnr <name> cells <n> macros <m>            standard cells (fill and tap cells excluded)
#   pnr <name> unrouted_nets <n> <PASS|FAIL>   signal nets with two or more pins and no wire
#   pnr <name> <corner> setup_wns_ps <w> setup_tns_ps <t> hold_wns_ps <h> hold_tns_ps <u>
#     <PASS|FAIL>                              per corner, FAIL on any negative slack
#   pnr <name> done
# A path group without a constrained path reports no slack and fails.

source $::env(SCRIPTS_DIR)/load.tcl
set name $::env(ITA_NAME)
load_design 6_final.odb 6_1_fill.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "pnr $name error: no extracted parasitics ($spef)"
  exit 1
}
read_spef $spef
set_propagated_clock [all_clocks]

# Cells and routed nets, from the database.
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "CORE"} {
    incr cells
  } elseif {$type eq "BLOCK"} {
    incr macros
  }
}
puts "pnr $name cells $cells macros $macros"
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr $name unrouted_nets $unrouted [expr {$unrouted == 0 ? "PASS" : "FAIL"}]"

# Worst and total negative slack of one corner and check type (max: setup, min: hold).
proc slack_of {corner delay} {
  set paths [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack \
               -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  set tns 0.0
  foreach path $paths {
    set tns [expr {$tns + [get_property $path slack]}]
  }
  set worst [lindex [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack] 0]
  if {$worst eq ""} {
    return [list "none" $tns]
  }
  return [list [format "%.1f" [get_property $worst slack]] $tns]
}

foreach corner $::env(CORNERS) {
  lassign [slack_of $corner max] setup_wns setup_tns
  lassign [slack_of $corner min] hold_wns hold_tns
  set verdict PASS
  foreach wns [list $setup_wns $hold_wns] {
    if {$wns eq "none" || $wns < 0} {
      set verdict FAIL
    }
  }
  puts [format "pnr %s %s setup_wns_ps %s setup_tns_ps %.1f hold_wns_ps %s hold_tns_ps %.1f %s" \
    $name $corner $setup_wns $setup_tns $hold_wns $hold_tns $verdict]
}
puts "pnr $name done"
