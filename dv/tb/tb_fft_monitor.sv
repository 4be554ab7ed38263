module tb_fft_monitor (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic m_valid,
    input logic m_first,
    input logic m_last,
    input logic [10:0] m_index,
    input logic [15:0] m_re,
    input logic [15:0] m_im,
    input logic [tb_pkg::TAG_W-1:0] m_tag,
    input logic m_inverse,
    input logic m_sat
);

  int lane;

  initial begin
    lane = tb_check_pkg::path_index($sformatf("%m"), 0);
    $display("tb: %s monitor %m on lane %0d", "transform", lane);
  end

  always @(posedge clk) begin
    if (!rst_n || flush) tb_pkg::fft_flush(lane);
    else if (m_valid)
      tb_pkg::fft_sample(lane, m_first, m_last, m_index, m_re, m_im, m_tag, m_inverse, m_sat,
                         $time);
    else tb_pkg::fft_idle(lane, $time);
  end

  // frame markers
  a_first_index :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_first |-> m_index == 11'd0)
  else tb_check_pkg::fail($sformatf("lane %0d m_first with m_index %0d", lane, m_index));

  a_last_index :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_last |-> m_index == 11'd2047)
  else tb_check_pkg::fail($sformatf("lane %0d m_last with m_index %0d", lane, m_index));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_valid))
  else tb_check_pkg::fail($sformatf("lane %0d m_valid unknown", lane));

endmodule

// the two output sets seen as one, the set telling the direction
bind sacq_fft tb_fft_monitor u_tb_fft_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .m_valid(m_forward_valid || m_inverse_valid),
    .m_first(m_inverse_valid ? m_inverse_first : m_forward_first),
    .m_last(m_inverse_valid ? m_inverse_last : m_forward_last),
    .m_index(m_inverse_valid ? m_inverse_index : m_forward_index),
    .m_re(m_inverse_valid ? m_inverse_re : m_forward_re),
    .m_im(m_inverse_valid ? m_inverse_im : m_forward_im),
    .m_tag(m_inverse_valid ? m_inverse_tag : m_forward_tag),
    .m_inverse(m_inverse_valid),
    .m_sat(m_inverse_valid ? m_inverse_sat : m_forward_sat)
);
