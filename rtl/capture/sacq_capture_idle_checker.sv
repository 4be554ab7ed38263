module sacq_capture_idle_checker (
    input wire clk,
    input wire core_enable,
    input wire core_rst_n,
    input wire take,
    input wire active,
    input wire position_clear,
    input wire out_valid,
    input wire write_ready,
    input wire fifo_read,
    input wire fe_clk,
    input wire fe_enable,
    input wire fe_rst_n,
    input wire take_sample,
    input wire word_valid
);

  // Each half's datapath clock stops while its enable is low, so every
  // register on that clock must hold at such an edge. A load flag stands
  // for the data it loads.

  // Outside a capture the position registers are held in reset, which
  // changes them unless they are already clear.
  a_idle_core_position :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      !core_enable |-> !take && (active || position_clear))
  else $error("capture position would change with the core datapath clock stopped");

  a_idle_core_write :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      !core_enable |-> !(out_valid && write_ready))
  else $error("bank write would be taken with the core datapath clock stopped");

  a_idle_core_fifo :
  assert property (@(posedge clk) disable iff (!core_rst_n) !core_enable |-> !fifo_read)
  else $error("fifo word would be read with the core datapath clock stopped");

  a_idle_fe_packing :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      !fe_enable |-> !take_sample && !word_valid)
  else $error("sample packing would change with the front-end datapath clock stopped");

endmodule

bind sacq_capture sacq_capture_idle_checker u_capture_idle_checker (
    .clk           (clk),
    .core_enable   (u_core_gate.E || u_core_gate.SE),
    .core_rst_n    (core_crossing_rst_n),
    .take          (u_core.take),
    .active        (u_core.active_reg),
    .position_clear(u_core.position_clear),
    .out_valid     (u_core.out_valid_reg),
    .write_ready   (m_wr_ready),
    .fifo_read     (u_core.read),
    .fe_clk        (fe_clk),
    .fe_enable     (u_fe_gate.E || u_fe_gate.SE),
    .fe_rst_n      (fe_crossing_rst_n),
    .take_sample   (u_fe.take_sample),
    .word_valid    (u_fe.word_valid_reg)
);
