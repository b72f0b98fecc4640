current_design sgn_tlp

# CLOCK (ps)
set proc_period 2715

create_clock -name clk -period $proc_period [get_ports i_clk]

# PORTS
# The reset net is unbuffered before placement, so only data pins are timed.
set data_inputs [get_ports {i_dq_* i_rec_pop i_corr_en* i_snoop_* i_upd_ready i_loop_* i_prof* i_aid_* i_edge*}]
set_input_delay -clock clk -max [expr {0.30 * $proc_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $proc_period}] $data_inputs

set_output_delay -clock clk -max [expr {0.30 * $proc_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.05 * $proc_period}] [all_outputs]
