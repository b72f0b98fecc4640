# SLACK PER CORNER
# The finish metrics hold one worst slack over every corner, so each corner
# is reported on its own for syn/signoff_check.py.
foreach scene $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts "signoff slack $scene $check none"
    } else {
      puts "signoff slack $scene $check [get_property [lindex $paths 0] slack]"
    }
  }
}

# UNTIMED LOGIC
# A register without a clock or an endpoint without a check has no slack, so
# it would not show in the figures above.
set clean [check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  -no_clock -multiple_clock -loops -generated_clocks]
puts "signoff check_setup [expr {$clean ? {clean} : {dirty}}]"
