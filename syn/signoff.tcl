# ---------------------------------------------------------------------------
# signoff.tcl : routed layout figures after the final report
# ---------------------------------------------------------------------------
# Runs as POST_FINAL_REPORT_TCL, with the routed design and its extracted
# parasitics loaded. Each line of signoff.txt holds one name and one number.

set figures {}

# ===========================================================================
# Setup and hold per corner
# ===========================================================================
foreach corner $::env(CORNERS) {
  lappend figures [format "setup_slack_%s %.2f" $corner [worst_slack -max -corner $corner]]
  lappend figures [format "hold_slack_%s %.2f" $corner [worst_slack -min -corner $corner]]
}

# ===========================================================================
# Cells and area
# ===========================================================================
# Fill, tap and end cells are left out, as they hold no logic.
set block [ord::get_db_block]
set units [[$block getTech] getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
}
lappend figures "cells $cells"
lappend figures [format "area %.1f" $area]

# ===========================================================================
# Signal nets without wires
# ===========================================================================
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
lappend figures "unrouted_nets $unrouted"

# ===========================================================================
# Violations left by the detailed router
# ===========================================================================
# The router writes its last violations into the DRC report, where an empty
# file means none, and counts them in the metrics of its step. The larger
# count stands, and with neither source the figure is left out.
set violations {}
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  lappend violations [regexp -all -line {^\s*violation type} [read $channel]]
  close $channel
}
set metrics_file $::env(LOG_DIR)/5_2_route.json
if {[file exists $metrics_file]} {
  set channel [open $metrics_file r]
  if {[regexp {"detailedroute__route__drc_errors"\s*:\s*([0-9]+)} [read $channel] -> count]} {
    lappend violations $count
  }
  close $channel
}
if {[llength $violations] > 0} {
  lappend figures "router_violations [tcl::mathfunc::max {*}$violations]"
}

# ===========================================================================
# Timing models per corner
# ===========================================================================
# The check of the paths between units reads these, one Liberty cell of
# the routed unit a corner, with its clock tree delays inside.
foreach corner $::env(CORNERS) {
  write_timing_model -corner $corner -library_name $::env(DESIGN_NAME)_$corner \
    $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_$corner.lib
}

set channel [open $::env(REPORTS_DIR)/signoff.txt w]
puts $channel [join $figures "\n"]
close $channel
