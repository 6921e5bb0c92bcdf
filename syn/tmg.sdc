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

# Setup keeps 40 ps for the jitter of the clock source. Hold keeps 10 ps
# for skew that the clock tree report does not show.
set_clock_uncertainty -setup 40 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# ===========================================================================
# Port delays
# ===========================================================================
#                         max    min
set input_budget(bus)   { 700     50 }
set input_budget(unit)  { 500     50 }
set input_budget(reset) { 300     50 }
set output_budget(bus)  { 700    -20 }
set output_budget(unit) { 500    -20 }

# bus    APB and AXI ports and irq, which meet the SoC interconnect. Its
#        register slices launch 700 ps before our edge (clock to output,
#        wire across the subsystem, repeaters), and a signal that leaves
#        us must arrive 700 ps before their edge for the same reasons.
# unit   Ports between units when a unit is built alone. The neighbour
#        spends 500 ps behind its register, so a path through two units
#        keeps 1,034 ps for logic, as much as it would have inside one.
# reset  rst_n comes from a reset synchronizer placed beside the block, so
#        only its clock to output and a short wire are spent outside.
# Every input minimum is the fastest clock to output of a launching
# register at the fast corner (50 ps). Every output minimum is the hold
# time of a receiving register (20 ps), with no wire delay credited.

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
  set_input_delay -clock clk -max $delay_max $port
  set_input_delay -clock clk -min $delay_min $port
}

foreach port [all_outputs] {
  lassign $output_budget([port_group $port]) delay_max delay_min
  set_output_delay -clock clk -max $delay_max $port
  set_output_delay -clock clk -min $delay_min $port
}

# ===========================================================================
# Port drive and load
# ===========================================================================
# Inputs are driven by a buffer of four times the minimum drive, and each
# output carries about four gate inputs and a short wire.
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
