# CLOCKS (ps)
# The block and every unit laid out alone share these constraints. A design
# gets the processing clock on i_clk or i_rd_clk and the sample clock on
# i_fe_clk or i_wr_clk, whichever ports it has.
set proc_period 2715
set fe_period 16292

set proc_clock_port [get_ports -quiet {i_clk i_rd_clk}]
set fe_clock_port [get_ports -quiet {i_fe_clk i_wr_clk}]
if { [llength $proc_clock_port] > 0 } {
  create_clock -name clk -period $proc_period $proc_clock_port
}
if { [llength $fe_clock_port] > 0 } {
  create_clock -name fe_clk -period $fe_period $fe_clock_port
}

# CLOCK DOMAIN CROSSING
# The clocks meet only in the sample FIFO, where the Gray pointers, the flush
# handshake and the write reset request enter their synchronizers and the
# storage read enters the conditioner's input flops. Every path between the
# clocks is bounded to one clk period without clock latency rather than cut,
# so the bits of a pointer arrive within one period of each other and a word
# settles before its pointer step has crossed both synchronizer stages.
if { [llength $proc_clock_port] > 0 && [llength $fe_clock_port] > 0 } {
  set_max_delay -ignore_clock_latency -from [get_clocks fe_clk] -to [get_clocks clk] $proc_period
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks fe_clk] $proc_period

  # The clocks have no phase relation, so a hold check between them means nothing.
  set_false_path -hold -from [get_clocks fe_clk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks fe_clk]
}

# PORT REFERENCE
# The ports are timed against the clock as it reaches the design's own
# registers, because every unit sits on the block's one balanced clock tree
# and the register across a port sees the same insertion delay. Timed against
# the clock port instead, every input would owe the full insertion delay to
# hold and every output would be granted it. The register is the first by
# name of each clock, so the choice is the same in every run.
proc sgn_reference_pin { clock } {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins -clock $clock] {
    lappend names [get_full_name $pin]
  }
  if { [llength $names] == 0 } {
    error "constraint.sdc: no register on clock $clock"
  }
  return [get_pins [lindex [lsort $names] 0]]
}

# PORTS
# Sample-side ports are the front-end buses and reset and, on a unit, the FIFO
# write side. Every other port belongs to the processing clock.
set fe_inputs {}
set fe_outputs {}
set proc_inputs {}
set proc_outputs {}
# Before placement the reset nets are unbuffered, so the synthesis timing
# scripts set sgn_data_pins_only and time the data pins alone.
set reset_ports {i_rst_n i_fe_rst_n i_rd_rst_n i_wr_rst_n}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if { [lsearch -exact {i_clk i_rd_clk i_fe_clk i_wr_clk} $name] >= 0 } {
    continue
  }
  if { [info exists ::sgn_data_pins_only] && [lsearch -exact $reset_ports $name] >= 0 } {
    continue
  }
  if { [llength $fe_clock_port] > 0 && ([string match i_fe_* $name] || [string match i_wr_* $name]) } {
    lappend fe_inputs $port
  } else {
    lappend proc_inputs $port
  }
}
foreach port [all_outputs] {
  if { [llength $fe_clock_port] > 0 && [string match o_wr_* [get_full_name $port]] } {
    lappend fe_outputs $port
  } else {
    lappend proc_outputs $port
  }
}

if { [llength $fe_inputs] + [llength $fe_outputs] > 0 } {
  set fe_reference [sgn_reference_pin fe_clk]
}
if { [llength $proc_inputs] + [llength $proc_outputs] > 0 } {
  set proc_reference [sgn_reference_pin clk]
}

# A unit input that another unit drives is credited exactly the hold to which
# that output is held, and an input from a pin of the block gets the same
# minimum delay. The hold a receiving flop needs does not grow with the clock
# period, so both clocks take their minimum delays from the processing period.
set min_input_delay [expr {0.05 * $proc_period}]
set min_output_delay [expr {-0.05 * $proc_period}]

if { [llength $fe_inputs] > 0 } {
  set_input_delay -clock fe_clk -reference_pin $fe_reference -max [expr {0.30 * $fe_period}] $fe_inputs
  set_input_delay -clock fe_clk -reference_pin $fe_reference -min $min_input_delay $fe_inputs
}
if { [llength $fe_outputs] > 0 } {
  set_output_delay -clock fe_clk -reference_pin $fe_reference -max [expr {0.30 * $fe_period}] $fe_outputs
  set_output_delay -clock fe_clk -reference_pin $fe_reference -min $min_output_delay $fe_outputs
}
if { [llength $proc_inputs] > 0 } {
  set_input_delay -clock clk -reference_pin $proc_reference -max [expr {0.30 * $proc_period}] $proc_inputs
  set_input_delay -clock clk -reference_pin $proc_reference -min $min_input_delay $proc_inputs
}
if { [llength $proc_outputs] > 0 } {
  set_output_delay -clock clk -reference_pin $proc_reference -max [expr {0.30 * $proc_period}] $proc_outputs
  set_output_delay -clock clk -reference_pin $proc_reference -min $min_output_delay $proc_outputs
}
