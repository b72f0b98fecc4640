current_design sgn_lock_mon

# CLOCK (ps)
set proc_period 2715

create_clock -name clk -period $proc_period [get_ports i_clk]

# PORTS
# The reset net is unbuffered before placement, so only data pins are timed.
set data_inputs [get_ports {i_rep* i_cfg* i_prof* i_xc_* i_stall* i_loop_* i_snoop_* i_mode* i_act_ready i_peek_*}]
set_input_delay -clock clk -max [expr {0.30 * $proc_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $proc_period}] $data_inputs

set_output_delay -clock clk -max [expr {0.30 * $proc_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.05 * $proc_period}] [all_outputs]
