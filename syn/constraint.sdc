current_design sgn_top

# CLOCKS (ps)
set proc_period 2715
set fe_period 16292

create_clock -name clk -period $proc_period [get_ports i_clk]
create_clock -name fe_clk -period $fe_period [get_ports i_fe_clk]

# CLOCK DOMAIN CROSSING
# The clocks meet only in the sample FIFO, where the Gray pointers, the flush
# handshake and the write reset request enter their synchronizers and the
# storage read enters the conditioner's input flops. Every path between the
# clocks is bounded to one clk period without clock latency rather than cut,
# so the bits of a pointer arrive within one period of each other and a word
# settles before its pointer step has crossed both synchronizer stages.
set_max_delay -ignore_clock_latency -from [get_clocks fe_clk] -to [get_clocks clk] $proc_period
set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks fe_clk] $proc_period

# The clocks have no phase relation, so a hold check between them means nothing.
set_false_path -hold -from [get_clocks fe_clk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks fe_clk]

# SAMPLE INTERFACE
set fe_inputs [get_ports {i_fe_rst_n i_fe_l1_i* i_fe_l1_q* i_fe_l5_i* i_fe_l5_q*}]
set_input_delay -clock fe_clk -max [expr {0.30 * $fe_period}] $fe_inputs
set_input_delay -clock fe_clk -min [expr {0.05 * $fe_period}] $fe_inputs

# PROCESSING DOMAIN PORTS
set proc_inputs [get_ports {i_rst_n i_s_* i_m_*}]
set_input_delay -clock clk -max [expr {0.30 * $proc_period}] $proc_inputs
set_input_delay -clock clk -min [expr {0.05 * $proc_period}] $proc_inputs

set proc_outputs [all_outputs]
set_output_delay -clock clk -max [expr {0.30 * $proc_period}] $proc_outputs
set_output_delay -clock clk -min [expr {-0.05 * $proc_period}] $proc_outputs
