module sacq_trk_loop_disc (
    fe_gclk,
    fe_rst_n,
    state,
    step,
    ie,
    qe,
    ip,
    qp,
    il,
    ql,
    fll_x,
    fll_y,
    block_x,
    block_y,
    cordic_done,
    cordic_angle,
    theta,
    d
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  input wire fe_gclk;
  input wire fe_rst_n;
  input wire [STATE_CODE_W-1:0] state;
  input wire [STEP_COUNT_W-1:0] step;
  input wire [ACC_W-1:0] ie;
  input wire [ACC_W-1:0] qe;
  input wire [ACC_W-1:0] ip;
  input wire [ACC_W-1:0] qp;
  input wire [ACC_W-1:0] il;
  input wire [ACC_W-1:0] ql;
  input wire [VALUE_W-1:0] fll_x;
  input wire [VALUE_W-1:0] fll_y;
  input wire [VALUE_W-1:0] block_x;
  input wire [VALUE_W-1:0] block_y;
  output wire cordic_done;
  output wire [ANGLE_W-1:0] cordic_angle;
  output wire [ANGLE_W-1:0] theta;
  output wire [ANGLE_W-1:0] d;

  wire [CORDIC_W-1:0] cordic_magnitude;
  wire [CORDIC_W-1:0] scaled0;
  wire [CORDIC_W-1:0] scaled1;
  wire [CORDIC_W-1:0] scaled2;
  wire [CORDIC_W-1:0] scaled3;

  // scaling inputs: the prompt pair, the frequency pair, the block pair or the four arms
  function [VALUE_W-1:0] widen;
    input [ACC_W-1:0] value;
    begin
      widen = {{(VALUE_W - ACC_W) {value[ACC_W-1]}}, value};
    end
  endfunction

  wire               ip_negative = ip[ACC_W-1];
  reg  [VALUE_W-1:0] scale_in0;
  reg  [VALUE_W-1:0] scale_in1;
  reg  [VALUE_W-1:0] scale_in2;
  reg  [VALUE_W-1:0] scale_in3;

  always @(*) begin
    scale_in0 = widen(ie);
    scale_in1 = widen(qe);
    scale_in2 = widen(il);
    scale_in3 = widen(ql);
    if (state == ST_PLL) begin
      scale_in0 = ip_negative ? -widen(ip) : widen(ip);
      scale_in1 = ip_negative ? -widen(qp) : widen(qp);
      scale_in2 = {VALUE_W{1'b0}};
      scale_in3 = {VALUE_W{1'b0}};
    end else if (state == ST_FLL) begin
      scale_in0 = fll_x;
      scale_in1 = fll_y;
      scale_in2 = {VALUE_W{1'b0}};
      scale_in3 = {VALUE_W{1'b0}};
    end else if (state == ST_BLOCK) begin
      scale_in0 = block_x;
      scale_in1 = block_y;
      scale_in2 = {VALUE_W{1'b0}};
      scale_in3 = {VALUE_W{1'b0}};
    end
  end

  sacq_trk_scale u_scale (
      .value0 (scale_in0),
      .value1 (scale_in1),
      .value2 (scale_in2),
      .value3 (scale_in3),
      .scaled0(scaled0),
      .scaled1(scaled1),
      .scaled2(scaled2),
      .scaled3(scaled3)
  );

  // CORDIC operands
  reg [CORDIC_W-1:0] late_x_reg;
  reg [CORDIC_W-1:0] late_y_reg;
  reg [CORDIC_W-1:0] early_reg;
  reg [CORDIC_W-1:0] late_reg;
  wire early_flip = scaled0[CORDIC_W-1];
  wire late_flip = scaled2[CORDIC_W-1];
  wire [CORDIC_W-1:0] envelope_sum = early_reg + late_reg;
  wire [CORDIC_W-1:0] envelope_difference = early_reg - late_reg;
  wire cordic_start = (step == {STEP_COUNT_W{1'b0}}) &&
      (state == ST_PLL || state == ST_FLL || state == ST_EARLY || state == ST_LATE ||
       state == ST_DIVIDE || state == ST_BLOCK);
  reg [CORDIC_W-1:0] cordic_x;
  reg [CORDIC_W-1:0] cordic_y;

  always @(*) begin
    cordic_x = scaled0;
    cordic_y = scaled1;
    if (state == ST_EARLY) begin
      cordic_x = early_flip ? -scaled0 : scaled0;
      cordic_y = early_flip ? -scaled1 : scaled1;
    end else if (state == ST_LATE) begin
      cordic_x = late_x_reg;
      cordic_y = late_y_reg;
    end else if (state == ST_DIVIDE) begin
      cordic_x = envelope_sum;
      cordic_y = envelope_difference;
    end
  end

  sacq_trk_cordic u_cordic (
      .fe_gclk  (fe_gclk),
      .fe_rst_n (fe_rst_n),
      .start    (cordic_start),
      .divide   (state == ST_DIVIDE),
      .x_in     (cordic_x),
      .y_in     (cordic_y),
      .done     (cordic_done),
      .magnitude(cordic_magnitude),
      .angle    (cordic_angle)
  );

  always @(posedge fe_gclk) begin
    if (cordic_start && state == ST_EARLY) begin
      late_x_reg <= late_flip ? -scaled2 : scaled2;
      late_y_reg <= late_flip ? -scaled3 : scaled3;
    end
  end

  // phase angle, arm envelopes and code discriminator
  reg [ANGLE_W-1:0] theta_reg;
  reg [ANGLE_W-1:0] d_reg;

  always @(posedge fe_gclk) begin
    if (cordic_done) begin
      case (state)
        ST_PLL:   theta_reg <= cordic_angle;
        // phi is held by the frequency discriminator and the block angle
        // goes straight into the lock filter
        ST_FLL, ST_BLOCK: begin
        end
        ST_EARLY: early_reg <= cordic_magnitude;
        ST_LATE:  late_reg <= cordic_magnitude;
        default:  d_reg <= cordic_angle;
      endcase
    end
  end

  assign theta = theta_reg;
  assign d = d_reg;

endmodule
