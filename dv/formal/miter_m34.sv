module miter_m34 (
    input wire        clk,
    input wire        rst_n,
    input wire        start,
    input wire        divide,
    input wire [23:0] x_in,
    input wire [23:0] y_in
);

  localparam integer OUTPUT_W = 1 + 24 + 17;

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

  // original and mutant on the same inputs
  wire [OUTPUT_W-1:0] gold_out;
  wire [OUTPUT_W-1:0] gate_out;

  sacq_trk_cordic_gold gold (
      .fe_gclk  (clk),
      .fe_rst_n (rst_n),
      .start    (start),
      .divide   (divide),
      .x_in     (x_in),
      .y_in     (y_in),
      .done     (gold_out[OUTPUT_W-1]),
      .magnitude(gold_out[40:17]),
      .angle    (gold_out[16:0])
  );

  sacq_trk_cordic_gate gate (
      .fe_gclk  (clk),
      .fe_rst_n (rst_n),
      .start    (start),
      .divide   (divide),
      .x_in     (x_in),
      .y_in     (y_in),
      .done     (gate_out[OUTPUT_W-1]),
      .magnitude(gate_out[40:17]),
      .angle    (gate_out[16:0])
  );

  // Every register but the step counter is equal in both copies, and the
  // step counter is equal while a rotation runs. Every start loads it.
  always @(*) begin
    assert (gold_out == gate_out);
    assert (gold.run_reg == gate.run_reg);
    assert (gold.done_reg == gate.done_reg);
    assert (gold.divide_reg == gate.divide_reg);
    assert (gold.zero_reg == gate.zero_reg);
    assert (gold.x_reg == gate.x_reg);
    assert (gold.y_reg == gate.y_reg);
    assert (gold.z_reg == gate.z_reg);
    assert (!gold.run_reg || gold.step_reg == gate.step_reg);
  end

endmodule
