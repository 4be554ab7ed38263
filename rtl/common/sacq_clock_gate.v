// The pins carry the names of a library clock-gate cell, so synthesis and
// its checks recognize the wrapper as a gate.
module sacq_clock_gate (
    input  wire CK,
    input  wire E,
    input  wire SE,
    output wire GCK
);

  reg enable_latch;

  // enable latch, transparent while the clock is low
  // This is the one latch the design intends.
  /* verilator lint_off LATCH */
  always @(CK or E or SE) begin
    if (!CK) begin
      enable_latch = E | SE;
    end
  end
  /* verilator lint_on LATCH */

  assign GCK = CK & enable_latch;

endmodule
