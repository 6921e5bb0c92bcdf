# ---------------------------------------------------------------------------
# synth.tcl : gatesyn run with netlist, area and timing reports
# ---------------------------------------------------------------------------
# gatesyn tools/synth.tcl TOP FILELIST SDC OUT_DIR THREADS DONT_USE LIBERTY..
# The first Liberty file sets the units, so macro libraries come last. The
# run exits 1 when a report lacks a section, or when the setup slack of the
# layout estimate or of any path group (register and port paths) is negative.

lassign $argv top file_list sdc out_dir threads dont_use
set libraries [lrange $argv 6 end]

if {[llength $libraries] == 0} {
  puts stderr "synth.tcl: no Liberty file given"
  exit 1
}

file mkdir $out_dir
set netlist_file  $out_dir/$top.v
set area_file     $out_dir/$top.area.rpt
set timing_file   $out_dir/$top.timing.rpt
set estimate_file $out_dir/$top.estimate.rpt
set summary_file  $out_dir/$top.summary.txt
foreach stale [list $netlist_file $area_file $timing_file $estimate_file $summary_file] {
  file delete -force $stale
}

# ===========================================================================
# Libraries and settings
# ===========================================================================
foreach library $libraries {
  read_liberty $library
}
foreach pattern $dont_use {
  set_dont_use $pattern
}
set_thread_count $threads

# Registers keep their written sense, so equivalence checks can pair them.
set_design_rules -same_polarity

# ===========================================================================
# Sources
# ===========================================================================
set includes {}
set defines  {}
set sources  {}
set channel [open $file_list r]
foreach line [split [read $channel] "\n"] {
  regsub {//.*$} $line {} line
  foreach word [regexp -all -inline {\S+} $line] {
    if {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
      foreach folder [split [string trimright $folders +] +] {
        lappend includes $folder
      }
    } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
      foreach name [split [string trimright $names +] +] {
        lappend defines $name
      }
    } elseif {[string match {[-+]*} $word]} {
      puts stderr "synth.tcl: $file_list: option $word is not taken, give a flat list"
      exit 1
    } else {
      lappend sources $word
    }
  }
}
close $channel

set read_options [list -top $top -language 1364-2005 -ignore_assertions]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach name $defines {
  lappend read_options -define $name
}

# SYNTH_PARAMETERS holds NAME=VALUE overrides of the top's parameters
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach setting $::env(SYNTH_PARAMETERS) {
    lappend read_options -parameter $setting
  }
}
# SYNTH_BLACKBOXES names modules kept as empty boxes, for a netlist of the
# logic between them
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    lappend read_options -blackbox $module
  }
}
read_rtl {*}$read_options $sources
read_sdc $sdc

# ===========================================================================
# Build and write
# ===========================================================================
# SYNTH_STAGES names a folder for the inner stages that guide eqcheck
set synthesize_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  file delete -force $::env(SYNTH_STAGES)
  lappend synthesize_options -stages $::env(SYNTH_STAGES)
}

# Paths are built longer than they are (SYNTH_LATE_DERATE, 1.05 unless
# set), as room for what layout adds beyond the estimate. The synthesis
# trades any spare time for area, so a larger derate is what keeps a margin
# at the estimate. The reports time the plain constraints.
set late_derate 1.05
if {[info exists ::env(SYNTH_LATE_DERATE)] && $::env(SYNTH_LATE_DERATE) ne ""} {
  set late_derate $::env(SYNTH_LATE_DERATE)
}
set_timing_derate -late $late_derate
synthesize {*}$synthesize_options
unset_timing_derate
write_netlist $netlist_file

# ===========================================================================
# Reports
# ===========================================================================
proc section {name title} {
  set channel [open $name a]
  puts $channel "\n==== $title ===="
  close $channel
}

report_design_area > $area_file
section $area_file "cells"
report_cell_usage >> $area_file

file delete -force $timing_file
section $timing_file "summary"
report_results >> $timing_file
report_wns -digits 1 >> $timing_file
report_tns -digits 1 >> $timing_file
section $timing_file "endpoints"
report_checks -path_count 20 -format end -digits 1 >> $timing_file
section $timing_file "worst paths"
report_checks -path_count 5 -digits 1 >> $timing_file

# Worst path of each kind, so paths between registers are not hidden
# behind port paths
set inputs    [all_inputs -no_clocks]
set outputs   [all_outputs]
set registers [all_registers]
foreach {kind from to} [list \
    reg2reg $registers $registers \
    in2reg  $inputs    $registers \
    reg2out $registers $outputs \
    in2out  $inputs    $outputs] {
  section $timing_file "worst $kind"
  if {[llength $from] == 0 || [llength $to] == 0} {
    set channel [open $timing_file a]
    puts $channel "no path is found"
    close $channel
    continue
  }
  report_checks -from $from -to $to -path_count 1 -digits 1 >> $timing_file
}

report_estimate -path_count 40 > $estimate_file

# ===========================================================================
# Checks
# ===========================================================================
proc file_text {name} {
  if {![file exists $name] || [file size $name] == 0} {
    return ""
  }
  set channel [open $name r]
  set text [read $channel]
  close $channel
  return $text
}

set missing {}
if {![regexp {module } [file_text $netlist_file]]} {
  lappend missing "netlist"
}

set area_text [file_text $area_file]
set area ""
if {![regexp -line {^area ([0-9.]+)$} $area_text -> area]} {
  lappend missing "area total"
}
if {![regexp {==== cells ====\n.*[0-9]+ +[0-9.]+ +cells} $area_text]} {
  lappend missing "cell usage"
}

# Every timing section holds a path or says that none is found
set timing_text [file_text $timing_file]
set ideal_slack ""
if {![regexp -line {^worst slack (-?[0-9.]+|none)$} $timing_text -> ideal_slack]} {
  lappend missing "worst slack"
}
set sections {}
foreach title {endpoints {worst paths} {worst reg2reg} {worst in2reg} {worst reg2out} {worst in2out}} {
  if {![regexp "==== $title ====\n(\[^=\]*)" $timing_text -> body]} {
    lappend missing "timing section $title"
    continue
  }
  if {![regexp {slack -?[0-9]} $body] && ![regexp {no path is found} $body]} {
    lappend missing "paths of timing section $title"
  }
  dict set sections $title $body
}
set group_slacks [dict create]
foreach kind {reg2reg in2reg reg2out in2out} {
  set value "none"
  if {[dict exists $sections "worst $kind"]} {
    regexp {slack (-?[0-9.]+)} [dict get $sections "worst $kind"] -> value
  }
  dict set group_slacks $kind $value
}
set reg2reg_slack [dict get $group_slacks reg2reg]

# The layout estimate counts wires, the clock tree and port buffers. A
# design of macros, registers and tie cells alone has no estimate, and the
# ideal-clock timing stands in for it.
set estimate_text [file_text $estimate_file]
set estimate_slack "none"
foreach {line value} [regexp -all -inline -line {^Path from .* slack (-?[0-9.]+)$} $estimate_text] {
  if {$estimate_slack eq "none" || $value < $estimate_slack} {
    set estimate_slack $value
  }
}
set cells [llength [get_cells *]]
set kept [dict create]
foreach cell [concat [all_registers -cells] \
                [get_cells -quiet -filter "is_macro == true" *] \
                [get_cells -quiet -filter "ref_name =~ TIE*" *]] {
  dict set kept [get_full_name $cell] 1
}
set logic_cells [expr {$cells - [dict size $kept]}]
if {$estimate_slack eq "none" && $logic_cells > 0} {
  lappend missing "estimate paths"
}
# Every path group fails the run on a negative slack, port paths included
set gate_slacks [dict values $group_slacks]
if {$ideal_slack ne ""} {
  lappend gate_slacks $ideal_slack
}
if {$estimate_slack ne "none"} {
  lappend gate_slacks $estimate_slack
}

set summary [open $summary_file w]
puts $summary "top             $top"
puts $summary "cells           $cells"
puts $summary "area            $area"
puts $summary "slack_estimate  $estimate_slack"
puts $summary "slack_reg2reg   $reg2reg_slack"
puts $summary "slack_ideal     $ideal_slack"
foreach kind {in2reg reg2out in2out} {
  puts $summary [format "slack_%-9s %s" $kind [dict get $group_slacks $kind]]
}
puts $summary "missing         [join $missing {, }]"
close $summary

set failed 0
foreach item $missing {
  puts stderr "synth.tcl: $top: missing $item"
  set failed 1
}
foreach slack $gate_slacks {
  if {$slack ne "none" && $slack < 0} {
    puts stderr "synth.tcl: $top: setup slack $slack ps is negative"
    set failed 1
  }
}
exit $failed
