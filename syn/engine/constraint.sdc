current_design sgn_corr_engine

# CLOCK (ps)
set proc_period 2715

create_clock -name clk -period $proc_period [get_ports i_clk]

# PORTS
# The reset net is unbuffered before placement, so only data pins are timed.
set data_inputs [get_ports {i_eng_id* i_ra_* i_smp* i_cram_* i_code_rdata* i_dump_pop}]
set_input_delay -clock clk -max [expr {0.30 * $proc_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $proc_period}] $data_inputs

set_output_delay -clock clk -max [expr {0.30 * $proc_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.05 * $proc_period}] [all_outputs]
