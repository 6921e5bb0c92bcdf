# ---------------------------------------------------------------------------
# top_check.tcl : paths between routed units on their timing models
# ---------------------------------------------------------------------------
# Reads the logic between the units of tmg_top with every unit as the timing
# model of its routed layout, and times it at both corners against the
# constraints of the top. The models carry each unit's clock tree, so the
# clock is ideal up to the units' clock ports. Settings come from the
# environment:
#   CHECK_NETLIST  netlist of tmg_top with the units as empty boxes
#   CHECK_SDC      constraints of the top
#   CHECK_WC_LIBS  cell and unit model libraries of WC
#   CHECK_BC_LIBS  the same of BC
#   CHECK_UNITS    instance and unit pairs that must be models
#   CHECK_DIR      folder of the reports and check.txt

set out_dir $::env(CHECK_DIR)
file mkdir $out_dir
set figures_file $out_dir/check.txt
set report_file  $out_dir/paths.rpt
file delete -force $figures_file $report_file

# ===========================================================================
# Libraries and design
# ===========================================================================
define_corners WC BC
foreach library $::env(CHECK_WC_LIBS) {
  read_liberty -corner WC $library
}
foreach library $::env(CHECK_BC_LIBS) {
  read_liberty -corner BC $library
}
# A cell of a library takes no parameters, so the overrides that the
# netlist keeps on the units' instances are dropped.
set channel [open $::env(CHECK_NETLIST) r]
set netlist [read $channel]
close $channel
regsub -all -line {^(\s*\w+)\s+#\(.*\)\s+(\w+\s*\()\s*$} $netlist {\1 \2} netlist
set channel [open $out_dir/glue.v w]
puts -nonewline $channel $netlist
close $channel
read_verilog $out_dir/glue.v
link_design tmg_top
read_sdc $::env(CHECK_SDC)

# ===========================================================================
# Every unit a model
# ===========================================================================
set missing {}
foreach {instance unit} $::env(CHECK_UNITS) {
  set cell [get_cells -quiet $instance]
  if {[llength $cell] == 0} {
    lappend missing "instance $instance"
    continue
  }
  # An instance whose cell no library holds is linked as an empty box
  if {[get_property $cell ref_name] ne $unit} {
    lappend missing "model of $instance ($unit)"
  }
  foreach corner {WC BC} {
    if {[llength [get_lib_cells -quiet ${unit}_$corner/$unit]] == 0} {
      lappend missing "$corner model of $instance ($unit)"
    }
  }
}

# ===========================================================================
# Paths
# ===========================================================================
# Paths that start or end inside the glue alone are kept too, because the
# top is timed nowhere else.
set channel [open $report_file w]
close $channel
foreach corner {WC BC} {
  foreach {side name} {max setup min hold} {
    set slack [worst_slack -$side -corner $corner]
    lappend figures [format "%s_slack_%s %.2f" $name $corner $slack]
    set channel [open $report_file a]
    puts $channel "\n==== $name $corner ===="
    close $channel
    report_checks -path_delay $side -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -fields {input_pin net} -digits 2 >> $report_file
    set channel [open $report_file a]
    puts $channel "\n==== $name $corner endpoints ===="
    close $channel
    report_checks -path_delay $side -corner $corner -group_path_count 40 \
      -endpoint_path_count 1 -format end -digits 2 >> $report_file
  }
}

# An endpoint without a check passes unseen, so every one that a path
# reaches is counted. Endpoints that no path reaches are held by a tie
# cell or by a model pin without arcs, and are only listed.
check_setup -verbose -unconstrained_endpoints > $out_dir/unconstrained.rpt
set channel [open $out_dir/unconstrained.rpt r]
set unconstrained_text [read $channel]
close $channel
set untimed {}
set constant {}
foreach line [split $unconstrained_text "\n"] {
  set name [string trim $line]
  if {$name eq "" || [string match "Warning*" $name]} {
    continue
  }
  set pin [get_pins -quiet $name]
  if {[llength $pin] == 0} {
    set pin [get_ports -quiet $name]
  }
  if {[llength $pin] == 0} {
    lappend missing "endpoint $name"
    continue
  }
  if {[llength [find_timing_paths -to $pin -unconstrained -group_path_count 1]] > 0} {
    lappend untimed $name
  } else {
    lappend constant $name
  }
}
set channel [open $out_dir/untimed.rpt w]
puts $channel "==== reached by a path, untimed ===="
puts $channel [join $untimed "\n"]
puts $channel "==== reached by no path ===="
puts $channel [join $constant "\n"]
close $channel
lappend figures "untimed_endpoints [llength $untimed]"
lappend figures "unreached_endpoints [llength $constant]"

set channel [open $figures_file w]
puts $channel [join $figures "\n"]
puts $channel "missing [join $missing {, }]"
close $channel
