module miter_m13 (
    clk,
    rst_n,
    flush,
    s_valid,
    s_first,
    s_last,
    s_re,
    s_im,
    s_sat
);

  `include "sacq_defs.vh"

  localparam integer SPAN = 2;
  localparam integer OUTPUT_W = 4 + 2 * DATA_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire s_valid;
  input wire s_first;
  input wire s_last;
  input wire [DATA_W-1:0] s_re;
  input wire [DATA_W-1:0] s_im;
  input wire s_sat;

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

  sacq_fft_twiddle_gold #(
      .SPAN(SPAN)
  ) gold (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_valid),
      .s_first(s_first),
      .s_last (s_last),
      .s_re   (s_re),
      .s_im   (s_im),
      .s_sat  (s_sat),
      .m_valid(gold_out[OUTPUT_W-1]),
      .m_first(gold_out[OUTPUT_W-2]),
      .m_last (gold_out[OUTPUT_W-3]),
      .m_re   (gold_out[2*DATA_W:DATA_W+1]),
      .m_im   (gold_out[DATA_W:1]),
      .m_sat  (gold_out[0])
  );

  sacq_fft_twiddle_gate #(
      .SPAN(SPAN)
  ) gate (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_valid),
      .s_first(s_first),
      .s_last (s_last),
      .s_re   (s_re),
      .s_im   (s_im),
      .s_sat  (s_sat),
      .m_valid(gate_out[OUTPUT_W-1]),
      .m_first(gate_out[OUTPUT_W-2]),
      .m_last (gate_out[OUTPUT_W-3]),
      .m_re   (gate_out[2*DATA_W:DATA_W+1]),
      .m_im   (gate_out[DATA_W:1]),
      .m_sat  (gate_out[0])
  );

  // Every register but the mutated one is equal in both copies, and the
  // last-sample flags are equal wherever their valid flag is set. These
  // lemmas make the equal outputs provable by induction.
  always @(*) begin
    assert (gold_out == gate_out);
    assert (gold.in_count_reg == gate.in_count_reg);
    assert (gold.valid_reg == gate.valid_reg);
    assert (gold.first_reg == gate.first_reg);
    assert (gold.upstream_sat_reg == gate.upstream_sat_reg);
    assert (gold.rom_index_reg == gate.rom_index_reg);
    assert (gold.swap_reg == gate.swap_reg);
    assert (gold.negate_re_reg == gate.negate_re_reg);
    assert (gold.negate_im_reg == gate.negate_im_reg);
    assert (gold.sample1_reg == gate.sample1_reg);
    assert (gold.magnitude_re_reg == gate.magnitude_re_reg);
    assert (gold.magnitude_im_reg == gate.magnitude_im_reg);
    assert (gold.sign_re_reg == gate.sign_re_reg);
    assert (gold.sign_im_reg == gate.sign_im_reg);
    assert (gold.sample2_reg == gate.sample2_reg);
    assert (gold.sample_sum_reg == gate.sample_sum_reg);
    assert (gold.sample_a_reg == gate.sample_a_reg);
    assert (gold.sample_b_reg == gate.sample_b_reg);
    assert (gold.twiddle_c_reg == gate.twiddle_c_reg);
    assert (gold.twiddle_sum_reg == gate.twiddle_sum_reg);
    assert (gold.twiddle_diff_reg == gate.twiddle_diff_reg);
    assert (gold.common_high_reg == gate.common_high_reg);
    assert (gold.re_high_reg == gate.re_high_reg);
    assert (gold.im_high_reg == gate.im_high_reg);
    assert (gold.common_low_reg == gate.common_low_reg);
    assert (gold.re_low_reg == gate.re_low_reg);
    assert (gold.im_low_reg == gate.im_low_reg);
    assert (gold.common_reg == gate.common_reg);
    assert (gold.re_product_reg == gate.re_product_reg);
    assert (gold.im_product_reg == gate.im_product_reg);
    assert (gold.sum_re_reg == gate.sum_re_reg);
    assert (gold.sum_im_reg == gate.sum_im_reg);
    assert (gold.sat_reg == gate.sat_reg);
    assert (gold.m_valid_reg == gate.m_valid_reg);
    assert (gold.m_first_reg == gate.m_first_reg);
    assert (gold.m_last_reg == gate.m_last_reg);
    assert (gold.m_sat_reg == gate.m_sat_reg);
    assert (gold.m_sample_reg == gate.m_sample_reg);
    assert ((gold.last_reg & gold.valid_reg) == (gate.last_reg & gate.valid_reg));
  end

endmodule
