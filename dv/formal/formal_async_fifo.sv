module formal_async_fifo #(
    parameter WIDTH  = 2,
    parameter ADDR_W = 2
) (
    input wire             wr_clk,
    input wire             wr_rst_n,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             rd_clk,
    input wire             rd_enable,
    input wire             rd_rst_n,
    input wire             m_ready
);

  // The read pointers run on a gated copy of rd_clk. The gate is held open
  // in reset, as the clock-enable logic of the block does.
  wire rd_gclk;

  sacq_clock_gate u_gate (
      .CK (rd_clk),
      .E  (rd_enable),
      .SE (!rd_rst_n),
      .GCK(rd_gclk)
  );

  // Both sides start in reset and leave it only after each has seen a clock
  // edge in reset, then stay out of it.
  /* verilator lint_off PROCASSINIT */
  reg wr_reset_seen = 1'b0;
  reg rd_reset_seen = 1'b0;
  reg rd_gated_reset_seen = 1'b0;
  reg wr_running = 1'b0;
  reg rd_running = 1'b0;
  /* verilator lint_on PROCASSINIT */
  wire reset_done = wr_reset_seen && rd_reset_seen && rd_gated_reset_seen;

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_reset_seen <= 1'b1;
    end else begin
      wr_running <= 1'b1;
    end
  end

  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_reset_seen <= 1'b1;
    end else begin
      rd_running <= 1'b1;
    end
  end

  always @(posedge rd_gclk) begin
    if (!rd_rst_n) begin
      rd_gated_reset_seen <= 1'b1;
    end
  end

  always @(*) begin
    assume (!wr_rst_n || reset_done);
    assume (!rd_rst_n || reset_done);
    assume (!wr_running || wr_rst_n);
    assume (!rd_running || rd_rst_n);
  end

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire             s_ready;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;
  wire [ ADDR_W:0] rd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .s_valid (s_valid),
      .s_ready (s_ready),
      .s_data  (s_data),
      .rd_clk  (rd_clk),
      .rd_gclk (rd_gclk),
      .rd_rst_n(rd_rst_n),
      .m_valid (m_valid),
      .m_ready (m_ready),
      .m_data  (m_data),
      .rd_level(rd_level)
  );

endmodule
