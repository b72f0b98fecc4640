current_design sgn_recovery_seq

# CLOCK (ps)
set proc_period 2715

create_clock -name clk -period $proc_period [get_ports i_clk]

# PORTS
# The reset net is unbuffered before placement, so only data pins are timed.
set data_inputs [get_ports {i_cfg* i_tmpl* i_lock* i_prof* i_acq_* i_aid_* i_host_clear* i_ch_state* i_act* i_stall_loss* i_peek* i_snoop_* i_sample_idx* i_arm* i_seq_ready i_ev_ready}]
set_input_delay -clock clk -max [expr {0.30 * $proc_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $proc_period}] $data_inputs

set_output_delay -clock clk -max [expr {0.30 * $proc_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.05 * $proc_period}] [all_outputs]
