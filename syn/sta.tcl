foreach lib $::env(SGN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SGN_NETLIST)
link_design sgn_top
# The reset nets are unbuffered before placement, so only data pins are timed.
set ::sgn_data_pins_only 1
read_sdc $::env(SGN_SDC)

# WORST PATHS
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 1 -format end
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1

# MACRO PINS
report_checks -path_delay max -to [get_pins -hierarchical */addr_in*] -group_path_count 1 \
  -fields {fanout} -digits 1
report_checks -path_delay max -from [get_pins -hierarchical */rd_out*] -group_path_count 1 \
  -fields {fanout} -digits 1

# CLOCK DOMAIN CROSSING
# Every path between the clocks must fall under the max delay of the
# constraints and end at the first stage of a FIFO synchronizer or at the
# conditioner's input flops.
set crossing_ends {
  {u_cdc_fifo.u_*sync.sync_r\[0\]*/D}
  {u_sample_cond.in_smp_r\[*\]*/D}
  {u_sample_cond.in_tag_r\[*\]*/D}
}
foreach {from to} {fe_clk clk clk fe_clk} {
  report_checks -path_delay max -from [get_clocks $from] -to [get_clocks $to] -group_path_count 1 \
    -fields {fanout} -digits 1
  # A search frees the paths of the one before, so only the count is kept.
  set bounded [llength [find_timing_paths -path_delay max -from [get_clocks $from] \
    -to [get_clocks $to] -group_path_count 1000 -endpoint_path_count 1 -unique_paths_to_endpoint \
    -path_group [list "path delay"]]]
  set paths [find_timing_paths -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
    -group_path_count 1000 -endpoint_path_count 1 -unique_paths_to_endpoint]
  set worst ""
  set stray 0
  foreach path $paths {
    set pin [get_full_name [get_property $path endpoint]]
    set slack [get_property $path slack]
    set known 0
    foreach pattern $crossing_ends {
      if { [string match $pattern $pin] } {
        set known 1
      }
    }
    if { !$known } {
      puts "crossing endpoint outside the FIFO $from $to $pin"
      incr stray
    }
    if { $worst == "" || $slack < $worst } {
      set worst $slack
    }
  }
  puts [format "crossing %s %s paths %d bounded %d stray %d worst %s" $from $to [llength $paths] \
    $bounded $stray [expr { $worst == "" ? "none" : [format %.1f $worst] }]]
}

# SUMMARY
# One line per clock with the worst setup slack of the paths it captures
# within its own domain.
foreach clock {clk fe_clk} {
  set paths [find_timing_paths -path_delay max -to [get_clocks $clock] -path_group $clock \
    -group_path_count 1]
  if { [llength $paths] == 0 } {
    puts "worst setup slack $clock none"
  } else {
    puts [format "worst setup slack %s %.1f" $clock [get_property [lindex $paths 0] slack]]
  }
}

# Synthesis leaves nets into macro pins unbuffered, because it cannot see
# their load, so the flip-flop data pins are also summarized on their own.
set flop_pins [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ DFF*"] \
  -filter "direction == input"]
set flop_slack ""
foreach path [find_timing_paths -path_delay max -to $flop_pins -group_path_count 1] {
  set slack [get_property $path slack]
  if { $flop_slack == "" || $slack < $flop_slack } {
    set flop_slack $slack
  }
}
puts [format "worst setup slack flip-flops %s" \
  [expr { $flop_slack == "" ? "none" : [format %.1f $flop_slack] }]]
report_tns -digits 1
report_wns -digits 1
