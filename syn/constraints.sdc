# clocks
set clk_period 2777
set fe_clk_period 61095

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name fe_clk -period $fe_clk_period [get_ports fe_clk]

# Every signal between the two domains passes a two-stage synchronizer or the
# gray-coded pointers of the crossing FIFO, and a FIFO entry or a held bus is
# read only after the flag or pointer that covers it has been synchronized, so
# the clocks keep no phase relation and hold is not checked between them. The
# crossing paths are still bounded by one core period, which keeps the skew of
# the gray-coded bits and the held buses below one synchronizer stage.
set_max_delay -ignore_clock_latency -from [get_clocks fe_clk] -to [get_clocks clk] $clk_period
set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks fe_clk] $clk_period
set_false_path -hold -from [get_clocks fe_clk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks fe_clk]

# core ports
set clk_inputs [get_ports {
    abort
    s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr s_apb_pwdata s_apb_pstrb s_apb_pprot
    m_res_ready
}]
set clk_outputs [get_ports {
    irq
    s_apb_prdata s_apb_pready s_apb_pslverr
    m_res_valid m_res_prn m_res_seq m_res_code_phase m_res_doppler m_res_peak m_res_noise
    m_res_start_count
}]

set_input_delay -clock clk -max [expr {0.40 * $clk_period}] $clk_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $clk_inputs
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] $clk_outputs
set_output_delay -clock clk -min 0 $clk_outputs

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
