# ---------------------------------------------------------------------------
# tmg.sdc : clock and port constraints, top and units
# ---------------------------------------------------------------------------
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries. The same file serves tmg_top and every unit built alone, so
# the ports are grouped by name.

# ===========================================================================
# Clock
# ===========================================================================
# 491.52 MHz
set clock_period 2034
set clock_edges  [list 0 [expr {$clock_period / 2}]]

# A unit without a clock port, such as the SECDED encoder, is timed against
# a virtual clock of the same name and period.
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clock_period -waveform $clock_edges [get_ports clk]
} else {
  create_clock -name clk -period $clock_period -waveform $clock_edges
}

# Port delays refer to a virtual clock of the same period with no latency,
# so every unit takes its neighbours' clock ports to see the edge when its
# own does. The check of the paths between units instead clocks the
# registers of all units at once, as a top tree built on the units' own
# tree delays would.
create_clock -name clk_port -period $clock_period -waveform $clock_edges

# Setup keeps 40 ps for the jitter of the clock source. Hold keeps 10 ps
# for skew that the clock tree report does not show.
set setup_uncertainty 40
set hold_uncertainty  10
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_port}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_port}]

# ===========================================================================
# Port delays
# ===========================================================================
#                         max    min
set input_budget(bus)   { 700     50 }
set input_budget(unit)  { 800     30 }
set input_budget(reset) { 300     50 }
set output_budget(bus)  { 700    -20 }
set output_budget(unit) {1194    -20 }

# bus    APB and AXI ports and irq, which meet the SoC interconnect. Its
#        register slices launch 700 ps before our edge (clock to output,
#        wire across the subsystem, repeaters), and a signal that leaves
#        us must arrive 700 ps before their edge for the same reasons.
# unit   Ports between units when a unit is built alone. The two maxima
#        add up to the period less the setup uncertainty (1,994 ps), so a
#        path from a register of one unit through its output and the next
#        unit's input to a register there fits one cycle when both layouts
#        pass. The receiving side gets the larger share because unit
#        inputs feed more logic than unit outputs, which mostly leave
#        registers. The input minimum is the hold that every unit output
#        is held to (output minimum of -20 ps plus the 10 ps hold
#        uncertainty).
# reset  rst_n comes from a reset synchronizer placed beside the block, so
#        only its clock to output and a short wire are spent outside.
# The bus and reset input minimum is the fastest clock to output of a
# launching register at the fast corner (50 ps). Every output minimum is
# the hold time of a receiving register (20 ps), with no wire delay
# credited.
#
# The wires between units are in no unit layout either, and the paths
# between units are timed again on the routed units' timing models
# (make pnr-top-check).

proc port_group {port} {
  set name [get_name $port]
  if {$name eq "rst_n"} {
    return reset
  }
  if {[string match s_apb_* $name] || [string match m_axi_* $name] || $name eq "irq"} {
    return bus
  }
  return unit
}

foreach port [all_inputs -no_clocks] {
  lassign $input_budget([port_group $port]) delay_max delay_min
  set_input_delay -clock clk_port -max $delay_max $port
  set_input_delay -clock clk_port -min $delay_min $port
}

foreach port [all_outputs] {
  lassign $output_budget([port_group $port]) delay_max delay_min
  set_output_delay -clock clk_port -max $delay_max $port
  set_output_delay -clock clk_port -min $delay_min $port
}

# ===========================================================================
# Paths through a unit
# ===========================================================================
# A combinational path from a unit input to a unit output (a ready that
# follows another client's valid in the store's arbiter, for example)
# cannot fit both shares above. Such a path gets 300 ps inside its own
# unit, and the whole path, from the launching unit's register to the
# capturing one, is timed by the check of the paths between units. The
# limit leaves out the port clock's latency, which only the launch would
# count, and with it the uncertainty, which is taken off by hand.
set feedthrough_budget 300

set unit_inputs  {}
set unit_outputs {}
foreach port [all_inputs -no_clocks] {
  if {[port_group $port] eq "unit"} {
    lappend unit_inputs $port
  }
}
foreach port [all_outputs] {
  if {[port_group $port] eq "unit"} {
    lappend unit_outputs $port
  }
}
if {[llength $unit_inputs] > 0 && [llength $unit_outputs] > 0} {
  set_max_delay -ignore_clock_latency \
    [expr {$clock_period - $setup_uncertainty + $feedthrough_budget}] \
    -from $unit_inputs -to $unit_outputs
}

# ===========================================================================
# Port drive and load
# ===========================================================================
# Inputs are driven by a buffer of four times the minimum drive, and each
# output carries about four gate inputs and a short wire.
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
