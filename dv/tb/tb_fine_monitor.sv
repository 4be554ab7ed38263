module tb_fine_monitor (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic s_cmd_valid,
    input logic s_cmd_ready,
    input logic [5:0] s_cmd_slot,
    input logic [tb_pkg::M_W-1:0] s_cmd_m,
    input logic [tb_pkg::CODE_PHASE_SAMPLE_W-1:0] s_cmd_start,
    input logic [tb_pkg::DOPPLER_W-1:0] s_cmd_doppler,
    input logic [tb_pkg::NCO_W-1:0] s_cmd_if_step,
    input logic m_res_valid,
    input logic m_res_ready,
    input logic [tb_pkg::FINE_SUM_W-1:0] m_res_peak,
    input logic [tb_pkg::FINE_TAP_W-1:0] m_res_tap,
    input logic [1:0] m_res_row
);

  always @(posedge clk) begin
    if (rst_n && !flush && s_cmd_valid && s_cmd_ready)
      tb_pkg::fine_command(int'(s_cmd_slot), int'(s_cmd_m), int'(s_cmd_start), int'($signed(s_cmd_doppler)),
                           s_cmd_if_step, $time);
    if (rst_n && !flush && m_res_valid && m_res_ready)
      tb_pkg::fine_result(longint'(m_res_peak), int'(m_res_tap), int'(m_res_row), $time);
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_cmd_valid, s_cmd_ready, m_res_valid}))
  else tb_check_pkg::fail("fine bank s_cmd_valid, s_cmd_ready or m_res_valid unknown");

endmodule

bind sacq_fine tb_fine_monitor u_tb_fine_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .s_cmd_valid(s_cmd_valid),
    .s_cmd_ready(s_cmd_ready),
    .s_cmd_slot(s_cmd_slot),
    .s_cmd_m(s_cmd_m),
    .s_cmd_start(s_cmd_start),
    .s_cmd_doppler(s_cmd_doppler),
    .s_cmd_if_step(s_cmd_if_step),
    .m_res_valid(m_res_valid),
    .m_res_ready(m_res_ready),
    .m_res_peak(m_res_peak),
    .m_res_tap(m_res_tap),
    .m_res_row(m_res_row)
);
