module tb_detector_monitor (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic m_row_valid,
    input logic [4:0] m_row_index,
    input logic [tb_pkg::ROW_W-1:0] m_row_peak,
    input logic [10:0] m_row_lag,
    input logic [tb_pkg::ROW_W-1:0] m_row_second,
    input logic [10:0] m_row_second_lag,
    input logic [tb_pkg::ROW_SUM_W-1:0] m_row_sum,
    input logic m_row_sat
);

  int lane;

  initial begin
    lane = tb_check_pkg::path_index($sformatf("%m"), 0);
    $display("tb: %s monitor %m on lane %0d", "detector", lane);
  end

  always @(posedge clk) begin
    if (rst_n && !flush && m_row_valid)
      tb_pkg::row_result(lane, m_row_index, m_row_peak, m_row_lag, m_row_second, m_row_second_lag,
                         m_row_sum, m_row_sat, $time);
  end

  a_single :
  assert property (@(posedge clk) disable iff (!rst_n || flush) m_row_valid |=> !m_row_valid)
  else tb_check_pkg::fail($sformatf("lane %0d m_row_valid held for two cycles", lane));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_row_valid))
  else tb_check_pkg::fail($sformatf("lane %0d m_row_valid unknown", lane));

endmodule

bind sacq_detector tb_detector_monitor u_tb_detector_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .m_row_valid(m_row_valid),
    .m_row_index(m_row_index),
    .m_row_peak(m_row_peak),
    .m_row_lag(m_row_lag),
    .m_row_second(m_row_second),
    .m_row_second_lag(m_row_second_lag),
    .m_row_sum(m_row_sum),
    .m_row_sat(m_row_sat)
);
