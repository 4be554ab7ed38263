module miter_m22 #(
    parameter A_W = 28,
    parameter B_W = 39
) (
    input wire           clk,
    input wire           rst_n,
    input wire           clear,
    input wire           start,
    input wire [A_W-1:0] a,
    input wire [B_W-1:0] b
);

  localparam integer OUTPUT_W = 2 + A_W + B_W;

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

  sacq_serial_multiplier_gold #(
      .A_W(A_W),
      .B_W(B_W)
  ) gold (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (start),
      .a      (a),
      .b      (b),
      .busy   (gold_out[OUTPUT_W-1]),
      .done   (gold_out[OUTPUT_W-2]),
      .product(gold_out[A_W+B_W-1:0])
  );

  sacq_serial_multiplier_gate #(
      .A_W(A_W),
      .B_W(B_W)
  ) gate (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (start),
      .a      (a),
      .b      (b),
      .busy   (gate_out[OUTPUT_W-1]),
      .done   (gate_out[OUTPUT_W-2]),
      .product(gate_out[A_W+B_W-1:0])
  );

  // Every register but the mutated one is equal in both copies, and the
  // column counter is equal while the walk issues. These lemmas make the
  // equal outputs provable by induction.
  always @(*) begin
    assert (gold_out == gate_out);
    assert (gold.a_reg == gate.a_reg);
    assert (gold.b_reg == gate.b_reg);
    assert (gold.issue_reg == gate.issue_reg);
    assert (gold.index_reg == gate.index_reg);
    assert (gold.select_valid_reg == gate.select_valid_reg);
    assert (gold.select_last_reg == gate.select_last_reg);
    assert (gold.select_end_reg == gate.select_end_reg);
    assert (gold.select_column_reg == gate.select_column_reg);
    assert (gold.select_a_reg == gate.select_a_reg);
    assert (gold.select_b_reg == gate.select_b_reg);
    assert (gold.partial_valid_reg == gate.partial_valid_reg);
    assert (gold.partial_last_reg == gate.partial_last_reg);
    assert (gold.partial_end_reg == gate.partial_end_reg);
    assert (gold.partial_column_reg == gate.partial_column_reg);
    assert (gold.partial_reg == gate.partial_reg);
    assert (gold.column_sum_reg == gate.column_sum_reg);
    assert (gold.product_reg == gate.product_reg);
    assert (gold.finish_reg == gate.finish_reg);
    assert (gold.done_reg == gate.done_reg);
    assert (!gold.issue_reg || gold.column_reg == gate.column_reg);
  end

endmodule
