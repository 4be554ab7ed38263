module formal_fifo #(
    parameter WIDTH = 2,
    parameter DEPTH = 3
) (
    input wire             clk,
    input wire             rst_n,
    input wire             flush,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready
);

  localparam integer LEVEL_W = $clog2(DEPTH + 1);

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  reg started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [LEVEL_W-1:0] level;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (level)
  );

endmodule
