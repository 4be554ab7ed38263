# clocks
set clk_period 2777
set fe_clk_period 61095

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name fe_clk -period $fe_clk_period [get_ports fe_clk]

# Every signal between the two domains passes a two-stage synchronizer, and a
# held bus is read only after the request or acknowledge that covers it has
# been synchronized, so the clocks keep no phase relation and hold is not
# checked between them. The crossing paths are still bounded by one bus period,
# which keeps the skew of the held buses below one synchronizer stage.
set_max_delay -ignore_clock_latency -from [get_clocks fe_clk] -to [get_clocks clk] $clk_period
set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks fe_clk] $clk_period
set_false_path -hold -from [get_clocks fe_clk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks fe_clk]

# bus ports
set clk_inputs [get_ports {
    s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr s_apb_pwdata s_apb_pstrb s_apb_pprot
    s_hit_valid s_hit_prn s_hit_seq s_hit_code_phase s_hit_doppler s_hit_peak s_hit_noise
    s_hit_start_count
}]
set clk_outputs [get_ports {
    s_apb_prdata s_apb_pready s_apb_pslverr
    s_hit_ready
}]

set_input_delay -clock clk -max [expr {0.40 * $clk_period}] $clk_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $clk_inputs
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] $clk_outputs
set_output_delay -clock clk -min 0 $clk_outputs

# the interrupt is a register on fe_clk
set_output_delay -clock fe_clk -max [expr {0.40 * $fe_clk_period}] [get_ports irq]
set_output_delay -clock fe_clk -min 0 [get_ports irq]

# front-end port
set_input_delay -clock fe_clk -max [expr {0.40 * $fe_clk_period}] [get_ports fe_sample]
set_input_delay -clock fe_clk -min [expr {0.05 * $fe_clk_period}] [get_ports fe_sample]

# Both resets are asserted asynchronously and released through a reset
# synchronizer in their own domain, and test_en only changes with the clocks
# stopped. They get delays like the other ports, but their paths are not timed.
set_input_delay -clock clk -max [expr {0.40 * $clk_period}] [get_ports {rst_n test_en}]
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] [get_ports {rst_n test_en}]
set_input_delay -clock fe_clk -max [expr {0.40 * $fe_clk_period}] [get_ports fe_rst_n]
set_input_delay -clock fe_clk -min [expr {0.05 * $fe_clk_period}] [get_ports fe_rst_n]
set_false_path -from [get_ports {rst_n fe_rst_n test_en}]
