module miter_m51 (
    clk,
    state,
    step,
    cn0_cfg,
    ip,
    sum,
    s1,
    s2,
    cn0_count
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  localparam integer CN0_SUM_W = 32;
  localparam integer OUTPUT_W = 5 + SHIFT_W + A_W + B_W + CN0_S1_W + CN0_S2_W + COUNT_CN0_W + CN0_W;

  input wire clk;
  input wire [STATE_CODE_W-1:0] state;
  input wire [STEP_COUNT_W-1:0] step;
  input wire [TRK_DATA_W-1:0] cn0_cfg;
  input wire [ACC_W-1:0] ip;
  input wire [SUM_W-1:0] sum;
  input wire [CN0_S1_W-1:0] s1;
  input wire [CN0_S2_W-1:0] s2;
  input wire [COUNT_CN0_W-1:0] cn0_count;

  // original and mutant on the same inputs
  wire [OUTPUT_W-1:0] gold_out;
  wire [OUTPUT_W-1:0] gate_out;

  sacq_trk_loop_cn0_gold gold (
      .fe_gclk       (clk),
      .state         (state),
      .step          (step),
      .cn0_cfg       (cn0_cfg),
      .ip            (ip),
      .sum           (sum),
      .s1            (s1),
      .s2            (s2),
      .cn0_count     (cn0_count),
      .alu_issue     (gold_out[0]),
      .alu_first     (gold_out[1]),
      .estimate      (gold_out[2]),
      .sums_write    (gold_out[3]),
      .cn0_write     (gold_out[4]),
      .alu_shift     (gold_out[5+:SHIFT_W]),
      .alu_a         (gold_out[5+SHIFT_W+:A_W]),
      .alu_b         (gold_out[5+SHIFT_W+A_W+:B_W]),
      .s1_next       (gold_out[5+SHIFT_W+A_W+B_W+:CN0_S1_W]),
      .s2_next       (gold_out[5+SHIFT_W+A_W+B_W+CN0_S1_W+:CN0_S2_W]),
      .cn0_count_next(gold_out[5+SHIFT_W+A_W+B_W+CN0_S1_W+CN0_S2_W+:COUNT_CN0_W]),
      .cn0_next      (gold_out[OUTPUT_W-1-:CN0_W])
  );

  sacq_trk_loop_cn0_gate gate (
      .fe_gclk       (clk),
      .state         (state),
      .step          (step),
      .cn0_cfg       (cn0_cfg),
      .ip            (ip),
      .sum           (sum),
      .s1            (s1),
      .s2            (s2),
      .cn0_count     (cn0_count),
      .alu_issue     (gate_out[0]),
      .alu_first     (gate_out[1]),
      .estimate      (gate_out[2]),
      .sums_write    (gate_out[3]),
      .cn0_write     (gate_out[4]),
      .alu_shift     (gate_out[5+:SHIFT_W]),
      .alu_a         (gate_out[5+SHIFT_W+:A_W]),
      .alu_b         (gate_out[5+SHIFT_W+A_W+:B_W]),
      .s1_next       (gate_out[5+SHIFT_W+A_W+B_W+:CN0_S1_W]),
      .s2_next       (gate_out[5+SHIFT_W+A_W+B_W+CN0_S1_W+:CN0_S2_W]),
      .cn0_count_next(gate_out[5+SHIFT_W+A_W+B_W+CN0_S1_W+CN0_S2_W+:COUNT_CN0_W]),
      .cn0_next      (gate_out[OUTPUT_W-1-:CN0_W])
  );

  // Every register but the ratio is equal in both copies, and the ratio is
  // equal but for bit 0. The terms added to it are even and both uses shift
  // bit 0 out, so the outputs are equal.
  always @(*) begin
    assert (gold_out == gate_out);
    assert (gold.power_reg == gate.power_reg);
    assert (gold.num_reg == gate.num_reg);
    assert (gold.den_reg == gate.den_reg);
    assert (gold.exponent_num_reg == gate.exponent_num_reg);
    assert (gold.exponent_den_reg == gate.exponent_den_reg);
    assert (gold.mantissa_num_reg == gate.mantissa_num_reg);
    assert (gold.mantissa_den_reg == gate.mantissa_den_reg);
    assert (gold.ratio_reg[CN0_SUM_W-1:1] == gate.ratio_reg[CN0_SUM_W-1:1]);
  end

endmodule
