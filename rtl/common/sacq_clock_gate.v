module sacq_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  reg enable_latch;

  // enable latch, transparent while clk is low
  /* verilator lint_off LATCH */
  always @(clk or en or test_en) begin
    if (!clk) begin
      enable_latch = en | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & enable_latch;

endmodule
