module sacq_trk_loop_filter (
    fe_gclk,
    state,
    step,
    if_step,
    pll_pull_in,
    pll_track,
    fll_gain,
    dll_gain,
    track,
    ok,
    theta,
    phi,
    d,
    w,
    average,
    sum,
    alu_issue,
    alu_first,
    alu_shift,
    alu_a,
    alu_b,
    w_write,
    w_next,
    average_write,
    average_next,
    carrier,
    code
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  localparam [STEP_W-1:0] CODE_BASE = TRK_CODE_NOMINAL;
  localparam [B_W-1:0] AID_CONSTANT = AID_K[B_W-1:0];

  input wire fe_gclk;
  input wire [STATE_CODE_W-1:0] state;
  input wire [STEP_COUNT_W-1:0] step;
  input wire [STEP_W-1:0] if_step;
  input wire [2*GAIN_W-1:0] pll_pull_in;
  input wire [2*GAIN_W-1:0] pll_track;
  input wire [2*GAIN_W-1:0] fll_gain;
  input wire [2*GAIN_W-1:0] dll_gain;
  input wire track;
  input wire ok;
  input wire [ANGLE_W-1:0] theta;
  input wire [ANGLE_W-1:0] phi;
  input wire [ANGLE_W-1:0] d;
  input wire [FREQ_W-1:0] w;
  input wire [AVERAGE_W-1:0] average;
  input wire [SUM_W-1:0] sum;
  output reg alu_issue;
  output reg alu_first;
  output reg [SHIFT_W-1:0] alu_shift;
  output reg [A_W-1:0] alu_a;
  output reg [B_W-1:0] alu_b;
  output wire w_write;
  output wire [FREQ_W-1:0] w_next;
  output wire average_write;
  output wire [AVERAGE_W-1:0] average_next;
  output wire [STEP_W-1:0] carrier;
  output wire [STEP_W-1:0] code;

  // gains of the mode before the dump
  wire [GAIN_W-1:0] k1 = track ? pll_track[GAIN_W-1:0] : pll_pull_in[GAIN_W-1:0];
  wire [GAIN_W-1:0] k2 = track ? pll_track[2*GAIN_W-1:GAIN_W] : pll_pull_in[2*GAIN_W-1:GAIN_W];
  // a carrier already in phase in pull-in takes the track FLL gain
  wire [GAIN_W-1:0] kf = (track || ok) ? fll_gain[2*GAIN_W-1:GAIN_W] : fll_gain[GAIN_W-1:0];
  wire [GAIN_W-1:0] kd = track ? dll_gain[2*GAIN_W-1:GAIN_W] : dll_gain[GAIN_W-1:0];
  // K1 of pull-in less K1 of track, on a dump that finds the channel in track
  wire [  GAIN_W:0] k1_fall = {1'b0, pll_pull_in[GAIN_W-1:0]} - {1'b0, pll_track[GAIN_W-1:0]};
  wire [  GAIN_W:0] ks = track ? k1_fall : {(GAIN_W + 1) {1'b0}};

  wire [STEP_W-1:0] w_step = w[FREQ_W-1:FREQ_SHIFT];

  function [A_W-1:0] signed_a;
    input [ANGLE_W-1:0] value;
    begin
      signed_a = {{(A_W - ANGLE_W) {value[ANGLE_W-1]}}, value};
    end
  endfunction

  function [B_W-1:0] gain_b;
    input [GAIN_W-1:0] value;
    begin
      gain_b = {{(B_W - GAIN_W) {1'b0}}, value};
    end
  endfunction

  // products of the carrier and code filters
  always @(*) begin
    alu_issue = 1'b0;
    alu_first = 1'b1;
    alu_shift = {SHIFT_W{1'b0}};
    alu_a     = {A_W{1'b0}};
    alu_b     = {B_W{1'b0}};
    // KS A is issued while the CORDIC divides and the multiplier has nothing else to do. The
    // accumulator holds it until K2 theta is added, so W' costs no extra step.
    if (state == ST_DIVIDE && step == 5'd0) begin
      alu_issue = 1'b1;
      alu_shift = FLL_SHIFT[SHIFT_W-1:0];
      alu_a = {{(A_W - AVERAGE_W) {average[AVERAGE_W-1]}}, average};
      alu_b = {{(B_W - GAIN_W - 1) {ks[GAIN_W]}}, ks};
    end
    if (state == ST_PRODUCTS) begin
      case (step)
        5'd0: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_a = signed_a(theta);
          alu_b = gain_b(k2);
        end
        5'd1: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_shift = FLL_SHIFT[SHIFT_W-1:0];
          alu_a = signed_a(phi);
          alu_b = gain_b(kf);
        end
        5'd2: begin
          alu_issue = 1'b1;
          alu_a = signed_a(theta);
          alu_b = gain_b(k1);
        end
        5'd4: begin
          alu_issue = 1'b1;
          alu_a = {{(A_W - 16) {1'b0}}, w_step[15:0]};
          alu_b = AID_CONSTANT;
        end
        5'd5: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_shift = 5'd16;
          alu_a = {{(A_W - 16) {w_step[31]}}, w_step[31:16]};
          alu_b = AID_CONSTANT;
        end
        5'd6: begin
          alu_issue = 1'b1;
          alu_a = signed_a(d);
          alu_b = gain_b(kd);
        end
        default: begin
          alu_issue = 1'b0;
        end
      endcase
    end
  end

  // frequency, carrier and code steps
  wire [STEP_W-1:0] sum_high16 = sum[PROP_SHIFT+:STEP_W];
  wire [STEP_W-1:0] sum_high26 = sum[AID_SHIFT+:STEP_W];
  wire [STEP_W-1:0] carrier_next = if_step + w_step + sum_high16;
  reg  [STEP_W-1:0] carrier_reg;
  reg  [STEP_W-1:0] code_reg;

  assign w_write = (state == ST_PRODUCTS) && (step == 5'd3);
  assign w_next  = w + sum[FREQ_W-1:0];

  // average phase error of pull-in, cleared by every dump in track
  wire [ANGLE_W-1:0] average_wide = {{(ANGLE_W - AVERAGE_W) {average[AVERAGE_W-1]}}, average};
  wire [ANGLE_W-1:0] average_error = theta - average_wide;
  // the step is at most 2^11, so its sign is taken at the width of A
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] average_step = $signed(average_error) >>> AVERAGE_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  assign average_write = w_write;
  assign average_next  = track ? {AVERAGE_W{1'b0}} : average + average_step[AVERAGE_W-1:0];

  always @(posedge fe_gclk) begin
    if (state == ST_PRODUCTS) begin
      case (step)
        5'd4: carrier_reg <= carrier_next;
        5'd7: code_reg <= CODE_BASE + sum_high26;
        5'd8: code_reg <= code_reg + sum_high16;
        default: begin
        end
      endcase
    end
  end

  assign carrier = carrier_reg;
  assign code = code_reg;

endmodule
