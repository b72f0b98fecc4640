current_design sgn_acq

# CLOCK (ps)
set proc_period 2715

create_clock -name clk -period $proc_period [get_ports i_clk]

# PORTS
# The reset net is unbuffered before placement, so only data pins are timed.
set data_inputs [get_ports {i_word_* i_cfg* i_aid_* i_push* i_ch_state* i_req* i_clear_* i_cram_* i_arm_ready i_rec_pop}]
set_input_delay -clock clk -max [expr {0.30 * $proc_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $proc_period}] $data_inputs

set_output_delay -clock clk -max [expr {0.30 * $proc_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.05 * $proc_period}] [all_outputs]
