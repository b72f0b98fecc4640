foreach lib $::env(SGN_LIBS) {
  read_liberty $lib
}
if { [info exists ::env(SGN_ODB)] } {
  read_db $::env(SGN_ODB)
} else {
  read_verilog $::env(SGN_NETLIST)
  link_design $::env(SGN_TOP)
}
# The reset nets are unbuffered before placement, so only data pins are timed.
set ::sgn_data_pins_only 1
read_sdc $::env(SGN_SDC)

# Placed runs take wire parasitics from the cell positions, with the
# platform's layer values. There is no clock tree, so the clock stays ideal.
if { [info exists ::env(SGN_ODB)] } {
  source $::env(SGN_RC)
  estimate_parasitics -placement
}

# REGISTER TO REGISTER
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout} -digits 1 \
  -format end
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 3 -fields {fanout} -digits 1

# PORTS
report_checks -path_delay max -from [all_inputs] -group_path_count 3 -format end -digits 1
report_checks -path_delay max -from [all_inputs] -group_path_count 1 -fields {fanout} -digits 1
report_checks -path_delay max -to [all_outputs] -group_path_count 3 -format end -digits 1

# SUMMARY
report_tns -digits 1
report_wns -digits 1
report_worst_slack -max -digits 1
